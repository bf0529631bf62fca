// One two-way cuckoo tuple table: row read, slot compare and engine writes.
module chn_tuple_table
  import chn_acl_pkg::*;
#(
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT,
    parameter int unsigned TABLE_INDEX  = 0
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // lookup or probe; the exception class travels on the top's delay line
    /* verilator lint_off UNUSEDSIGNAL */
    input  chn_meta_t                                     hash_tbl_meta_s16,
    /* verilator lint_on UNUSEDSIGNAL */
    input  chn_key_t                                      hash_tbl_key_s16,
    input  logic           [     NUM_WAYS-1:0][ROW_W-1:0] hash_tbl_row_s16,
    input  logic                                          hash_tbl_readback_way_s16,
    input  logic           [              1:0]            hash_tbl_readback_slot_s16,
    // engine writes
    input  chn_tbl_wr_t                                   eng_tbl_wr,
    input  logic           [SLOTS_PER_ROW-1:0]            eng_tbl_sync_bits,
    // results
    output chn_hit_t                                      tbl_rsv_hit_s20,
    output chn_probe_rsp_t                                tbl_eng_rsp_s20,
    output logic                                          tbl_init_done
);

  localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY);

  typedef logic [NUM_WAYS-1:0][ROW_BITS-1:0] way_rows_t;

  // metadata bits used by the table
  typedef struct packed {
    logic valid;
    logic probe;
    logic gen;
  } stage_meta_t;

  // ---------------------------------------------------------------------------
  // INITIALIZATION
  // ---------------------------------------------------------------------------
  logic                init_done_q;
  logic [ROW_BITS-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == ROW_BITS'(ROWS_PER_WAY - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign tbl_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // WRITE PORTS
  // ---------------------------------------------------------------------------
  logic                       entry_write;
  logic                       sync_write;
  logic        [NUM_WAYS-1:0] ram_wr_en;
  logic        [ROW_BITS-1:0] ram_wr_addr;
  chn_bucket_t [NUM_WAYS-1:0] ram_wr_data;
  chn_bucket_t [NUM_WAYS-1:0] ram_wr_mask;

  assign entry_write = eng_tbl_wr.en && !eng_tbl_wr.sync
      && (eng_tbl_wr.table_id == TABLE_W'(TABLE_INDEX));
  assign sync_write = eng_tbl_wr.en && eng_tbl_wr.sync;
  assign ram_wr_addr = init_done_q ? eng_tbl_wr.row[ROW_BITS-1:0] : init_row_q;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      ram_wr_en[way] = !init_done_q || sync_write || (entry_write && (eng_tbl_wr.way == way[0]));
      for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
        ram_wr_data[way][slot] = eng_tbl_wr.entry;
        ram_wr_mask[way][slot] = '0;

        // One generation bit per slot on sync
        if (sync_write) begin
          ram_wr_data[way][slot].valid = {NUM_GENS{eng_tbl_sync_bits[way*SLOTS_PER_BUCKET+slot]}};
          ram_wr_mask[way][slot].valid = eng_tbl_wr.valid_en;
        end else if (eng_tbl_wr.slot == slot[1:0]) begin
          ram_wr_mask[way][slot].key   = {KEY_W{eng_tbl_wr.entry_en}};
          ram_wr_mask[way][slot].prio  = {PRIO_W{eng_tbl_wr.entry_en}};
          ram_wr_mask[way][slot].rule  = {RULE_W{eng_tbl_wr.entry_en}};
          ram_wr_mask[way][slot].valid = eng_tbl_wr.valid_en;
        end

        // Whole rows cleared during init
        if (!init_done_q) begin
          ram_wr_data[way][slot] = '0;
          ram_wr_mask[way][slot] = '1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S17 ADDRESS REGISTER
  // ---------------------------------------------------------------------------
  stage_meta_t       meta_s17;
  chn_key_t          key_s17;
  way_rows_t         row_s17;
  logic              readback_way_s17;
  logic        [1:0] readback_slot_s17;
  logic              load_s17;

  assign load_s17 = hash_tbl_meta_s16.valid || hash_tbl_meta_s16.probe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s17 <= '0;
    end else begin
      meta_s17 <= '{
          valid: hash_tbl_meta_s16.valid,
          probe: hash_tbl_meta_s16.probe,
          gen: hash_tbl_meta_s16.gen
      };
    end
  end

  always_ff @(posedge clk) begin
    if (load_s17) begin
      key_s17 <= hash_tbl_key_s16;
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        row_s17[way] <= hash_tbl_row_s16[way][ROW_BITS-1:0];
      end
      readback_way_s17  <= hash_tbl_readback_way_s16;
      readback_slot_s17 <= hash_tbl_readback_slot_s16;
    end
  end

  // ---------------------------------------------------------------------------
  // RAMS
  // ---------------------------------------------------------------------------
  logic                       ram_rd_en;
  chn_bucket_t [NUM_WAYS-1:0] bucket_s18;

  assign ram_rd_en = meta_s17.valid || meta_s17.probe;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    chn_ram_1r1w #(
        .WIDTH(RAM_ROW_W),
        .DEPTH(ROWS_PER_WAY)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en),
        .rd_addr(row_s17[way]),
        .rd_data(bucket_s18[way]),
        .wr_en  (ram_wr_en[way]),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data[way]),
        .wr_mask(ram_wr_mask[way])
    );
  end

  // ---------------------------------------------------------------------------
  // S18 AND S19 DATA REGISTERS
  // ---------------------------------------------------------------------------
  stage_meta_t                meta_s18;
  chn_key_t                   key_s18;
  way_rows_t                  row_s18;
  logic                       readback_way_s18;
  logic        [         1:0] readback_slot_s18;
  stage_meta_t                meta_s19;
  chn_key_t                   key_s19;
  way_rows_t                  row_s19;
  logic                       readback_way_s19;
  logic        [         1:0] readback_slot_s19;
  chn_bucket_t [NUM_WAYS-1:0] bucket_s19;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s18 <= '0;
      meta_s19 <= '0;
    end else begin
      meta_s18 <= meta_s17;
      meta_s19 <= meta_s18;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_s17.valid || meta_s17.probe) begin
      key_s18           <= key_s17;
      row_s18           <= row_s17;
      readback_way_s18  <= readback_way_s17;
      readback_slot_s18 <= readback_slot_s17;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_s18.valid || meta_s18.probe) begin
      key_s19           <= key_s18;
      row_s19           <= row_s18;
      readback_way_s19  <= readback_way_s18;
      readback_slot_s19 <= readback_slot_s18;
      bucket_s19        <= bucket_s18;
    end
  end

  // ---------------------------------------------------------------------------
  // S19 COMPARE AND SELECT
  // ---------------------------------------------------------------------------
  // Two identical copies of an entry can hit together while the engine moves
  // it, so the select is an AND-OR mux that tolerates more than one hit.
  logic       [SLOTS_PER_ROW-1:0] key_equal_s19;
  logic       [SLOTS_PER_ROW-1:0] slot_hit_s19;
  logic       [SLOTS_PER_ROW-1:0] select_s19;
  chn_entry_t                     selected_entry_s19;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
        key_equal_s19[way*SLOTS_PER_BUCKET+slot] = (bucket_s19[way][slot].key == key_s19);
        slot_hit_s19[way*SLOTS_PER_BUCKET+slot] = meta_s19.valid
            && key_equal_s19[way*SLOTS_PER_BUCKET+slot]
            && bucket_s19[way][slot].valid[meta_s19.gen];
      end
    end
  end

  always_comb begin
    if (meta_s19.probe) begin
      select_s19 = SLOTS_PER_ROW'(1) << {readback_way_s19, readback_slot_s19};
    end else begin
      select_s19 = slot_hit_s19;
    end
    selected_entry_s19 = '0;
    for (int unsigned index = 0; index < SLOTS_PER_ROW; index++) begin
      selected_entry_s19 |= bucket_s19[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET]
          & {ENTRY_W{select_s19[index]}};
    end
  end

  // ---------------------------------------------------------------------------
  // S20 RESULT REGISTERS
  // ---------------------------------------------------------------------------
  logic                                                               hit_s20;
  chn_entry_t                                                         entry_s20;
  logic       [SLOTS_PER_ROW-1:0]                                     key_equal_s20;
  logic       [     NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0][NUM_GENS-1:0] valid_s20;
  way_rows_t                                                          row_s20;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s20 <= 1'b0;
    end else begin
      hit_s20 <= |slot_hit_s19;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_s19.valid || meta_s19.probe) begin
      entry_s20     <= selected_entry_s19;
      key_equal_s20 <= key_equal_s19;
      row_s20       <= row_s19;
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
          valid_s20[way][slot] <= bucket_s19[way][slot].valid;
        end
      end
    end
  end

  // A probe leaves hit low and shows its readback entry's priority and rule.
  assign tbl_rsv_hit_s20.hit  = hit_s20;
  assign tbl_rsv_hit_s20.prio = entry_s20.prio;
  assign tbl_rsv_hit_s20.rule = entry_s20.rule;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      tbl_eng_rsp_s20.row[way] = ROW_W'(row_s20[way]);
    end
  end

  assign tbl_eng_rsp_s20.valid     = valid_s20;
  assign tbl_eng_rsp_s20.key_equal = key_equal_s20;
  assign tbl_eng_rsp_s20.readback  = entry_s20;

endmodule
