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
    input  chn_meta_t                                     hash_tbl_meta_s19,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [     NUM_WAYS-1:0][ROW_W-1:0] hash_tbl_row_s19,
    input  logic                                          hash_tbl_readback_way_s19,
    input  logic           [              1:0]            hash_tbl_readback_slot_s19,
    input  chn_key_t                                      hash_tbl_key_s19,            // unmasked
    input  chn_key_t                                      hash_tbl_mask,
    // engine writes
    input  chn_tbl_wr_t                                   eng_tbl_wr,
    input  logic           [SLOTS_PER_ROW-1:0]            eng_tbl_sync_bits,
    // write forwarding
    input  chn_entry_t                                    fwd_tbl_entry_s20,
    input  logic           [SLOTS_PER_ROW-1:0]            fwd_tbl_sync_bits_s20,
    // results
    output chn_hit_t                                      tbl_rsv_hit_s21,
    output chn_probe_rsp_t                                tbl_eng_rsp_s21,
    output logic                                          tbl_init_done
);

  localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY);

  typedef logic [NUM_WAYS-1:0][ROW_BITS-1:0] way_rows_t;

  typedef struct packed {
    chn_bucket_t data;
    chn_bucket_t mask;
  } bucket_write_t;

  // Data and bit mask that a write command puts into one way's bucket
  function automatic bucket_write_t bucket_write(chn_tbl_fwd_t command,
                                                 logic [SLOTS_PER_BUCKET-1:0] sync_bits);
    bucket_write_t write;
    for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
      write.data[slot] = command.entry;
      write.mask[slot] = '0;
      if (command.sync) begin
        write.data[slot].valid = {NUM_GENS{sync_bits[slot]}};
        write.mask[slot].valid = command.valid_en;
      end else if (command.slot == slot[1:0]) begin
        write.mask[slot].key   = {KEY_W{command.entry_en}};
        write.mask[slot].prio  = {PRIO_W{command.entry_en}};
        write.mask[slot].rule  = {RULE_W{command.entry_en}};
        write.mask[slot].valid = command.valid_en;
      end
    end
    return write;
  endfunction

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
  // WRITE REGISTER
  // ---------------------------------------------------------------------------
  // The write command crosses the block, so it is registered here and lands
  // one edge after the engine's bus shows it. Reads are matched against the
  // same delayed write. The engine never writes before init is done, so the
  // reset value of the data register is what the init sequence writes.
  logic                             entry_write;
  logic                             sync_write;
  logic                             write_load;
  logic         [     NUM_WAYS-1:0] write_en_q;
  logic         [     ROW_BITS-1:0] write_row_q;
  chn_tbl_fwd_t                     write_q;
  logic         [SLOTS_PER_ROW-1:0] write_sync_bits_q;

  assign entry_write = eng_tbl_wr.en && !eng_tbl_wr.sync
      && (eng_tbl_wr.table_id == TABLE_W'(TABLE_INDEX));
  assign sync_write = eng_tbl_wr.en && eng_tbl_wr.sync;
  assign write_load = entry_write || sync_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_en_q <= '0;
    end else begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        write_en_q[way] <= sync_write || (entry_write && (eng_tbl_wr.way == way[0]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      write_row_q <= eng_tbl_wr.row[ROW_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q           <= '0;
      write_sync_bits_q <= '0;
    end else if (write_load) begin
      write_q           <= chn_tbl_fwd(eng_tbl_wr);
      write_sync_bits_q <= eng_tbl_sync_bits;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE MASK REGISTERS
  // ---------------------------------------------------------------------------
  // Every macro column has its own registers for the slot enables of the bits
  // it holds, so no enable net reaches beyond one macro's mask pins. They
  // carry keep because synthesis would merge the copies back into one. Init
  // writes whole rows, so the enables are set while init runs.
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned COLUMNS = (RAM_ROW_W + MACRO_W - 1) / MACRO_W;

  logic                                                    init_next;
  logic [NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0]               entry_en_next;
  logic [NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0][NUM_GENS-1:0] valid_en_next;
  logic [NUM_WAYS-1:0][       RAM_ROW_W-1:0]               ram_wr_mask;

  assign init_next = !init_done_q && (init_row_q != ROW_BITS'(ROWS_PER_WAY - 1));

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
        logic slot_write;

        slot_write = entry_write && (eng_tbl_wr.way == way[0]) && (eng_tbl_wr.slot == slot[1:0]);
        entry_en_next[way][slot] = init_next || (slot_write && eng_tbl_wr.entry_en);
        valid_en_next[way][slot] = {NUM_GENS{init_next}}
            | ({NUM_GENS{sync_write || slot_write}} & eng_tbl_wr.valid_en);
      end
    end
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_mask_way
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      localparam int unsigned LOW_BIT = column * MACRO_W;
      localparam int unsigned HIGH_BIT =
          (LOW_BIT + MACRO_W < RAM_ROW_W) ? LOW_BIT + MACRO_W - 1 : RAM_ROW_W - 1;

      for (genvar slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin : g_slot
        localparam int unsigned VALID_LOW = slot * ENTRY_W;
        localparam int unsigned VALID_HIGH = VALID_LOW + NUM_GENS - 1;
        localparam int unsigned ENTRY_LOW = VALID_HIGH + 1;
        localparam int unsigned ENTRY_HIGH = VALID_LOW + ENTRY_W - 1;

        // Key, priority and rule bits of the slot
        if (ENTRY_LOW <= HIGH_BIT && ENTRY_HIGH >= LOW_BIT) begin : g_entry
          localparam int unsigned FIRST = (ENTRY_LOW > LOW_BIT) ? ENTRY_LOW : LOW_BIT;
          localparam int unsigned LAST = (ENTRY_HIGH < HIGH_BIT) ? ENTRY_HIGH : HIGH_BIT;
          logic entry_en_q;

          (* keep *)
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              entry_en_q <= 1'b1;
            end else begin
              entry_en_q <= entry_en_next[way][slot];
            end
          end

          assign ram_wr_mask[way][LAST:FIRST] = {(LAST - FIRST + 1) {entry_en_q}};
        end

        // Generation bits of the slot
        if (VALID_LOW <= HIGH_BIT && VALID_HIGH >= LOW_BIT) begin : g_valid
          localparam int unsigned FIRST = (VALID_LOW > LOW_BIT) ? VALID_LOW : LOW_BIT;
          localparam int unsigned LAST = (VALID_HIGH < HIGH_BIT) ? VALID_HIGH : HIGH_BIT;
          logic [NUM_GENS-1:0] valid_en_q;

          (* keep *)
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              valid_en_q <= '1;
            end else begin
              valid_en_q <= valid_en_next[way][slot];
            end
          end

          assign ram_wr_mask[way][LAST:FIRST] = valid_en_q[LAST-VALID_LOW:FIRST-VALID_LOW];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE PORTS
  // ---------------------------------------------------------------------------
  logic        [NUM_WAYS-1:0] ram_wr_en;
  logic        [ROW_BITS-1:0] ram_wr_addr;
  chn_bucket_t [NUM_WAYS-1:0] ram_wr_data;

  assign ram_wr_addr = init_done_q ? write_row_q : init_row_q;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      ram_wr_en[way] = !init_done_q || write_en_q[way];
      ram_wr_data[way] =
          bucket_write(write_q, write_sync_bits_q[way*SLOTS_PER_BUCKET+:SLOTS_PER_BUCKET]).data;
    end
  end

  // ---------------------------------------------------------------------------
  // RAMS
  // ---------------------------------------------------------------------------
  // The hash unit's row register drives the read address directly.
  logic                       ram_rd_en;
  chn_bucket_t [NUM_WAYS-1:0] ram_bucket_s20;

  assign ram_rd_en = hash_tbl_meta_s19.valid || hash_tbl_meta_s19.probe;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    chn_ram_1r1w #(
        .WIDTH(RAM_ROW_W),
        .DEPTH(ROWS_PER_WAY)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en),
        .rd_addr(hash_tbl_row_s19[way][ROW_BITS-1:0]),
        .rd_data(ram_bucket_s20[way]),
        .wr_en  (ram_wr_en[way]),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data[way]),
        .wr_mask(ram_wr_mask[way])
    );
  end

  // ---------------------------------------------------------------------------
  // S19 ROW MATCH
  // ---------------------------------------------------------------------------
  // A sync write reaches the same row of every way, an entry write one way.
  logic [NUM_WAYS-1:0] forward_s19;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      forward_s19[way] = ram_rd_en && write_en_q[way]
          && (hash_tbl_row_s19[way][ROW_BITS-1:0] == write_row_q);
    end
  end

  // ---------------------------------------------------------------------------
  // S19 KEY MASK AND FORWARD COMPARE
  // ---------------------------------------------------------------------------
  // The shared key and the forward unit's write copy cross the block, so
  // neither may reach the s20 compare. The key is masked here, and everything
  // the compare and the hit take from a forwarded write is derived from this
  // table's own write register, which holds exactly that write in s19.
  chn_key_t                     key_s19;
  logic                         forward_key_equal_s19;
  logic     [SLOTS_PER_ROW-1:0] key_replaced_s19;
  logic     [SLOTS_PER_ROW-1:0] valid_replaced_s19;  // the header's generation bit
  logic     [SLOTS_PER_ROW-1:0] forward_valid_s19;

  assign key_s19 = hash_tbl_key_s19 & hash_tbl_mask;
  assign forward_key_equal_s19 = (write_q.entry.key == key_s19);

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      bucket_write_t forward;

      forward = bucket_write(write_q, write_sync_bits_q[way*SLOTS_PER_BUCKET+:SLOTS_PER_BUCKET]);
      for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
        key_replaced_s19[way*SLOTS_PER_BUCKET+slot] = forward_s19[way] && !write_q.sync
            && (write_q.slot == slot[1:0]) && write_q.entry_en;
        valid_replaced_s19[way*SLOTS_PER_BUCKET+slot] =
            forward_s19[way] && forward.mask[slot].valid[hash_tbl_meta_s19.gen];
        forward_valid_s19[way*SLOTS_PER_BUCKET+slot] =
            forward.data[slot].valid[hash_tbl_meta_s19.gen];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S20 KEY AND FORWARD REGISTERS
  // ---------------------------------------------------------------------------
  // The masked key is registered once for each way, because the macros of the
  // two ways are placed in separate bands of the die and a single register
  // per bit would drive the compares of both. Keep holds the copies apart.
  chn_key_t [     NUM_WAYS-1:0] key_s20;
  logic                         forward_key_equal_s20;
  logic     [SLOTS_PER_ROW-1:0] key_replaced_s20;
  logic     [SLOTS_PER_ROW-1:0] valid_replaced_s20;
  logic     [SLOTS_PER_ROW-1:0] forward_valid_s20;
  logic                         forward_sync_s20;
  logic     [              1:0] forward_slot_s20;
  logic                         forward_entry_en_s20;
  logic     [     NUM_GENS-1:0] forward_valid_en_s20;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_key_way
    chn_key_t key_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (ram_rd_en) begin
        key_q <= key_s19;
      end
    end

    assign key_s20[way] = key_q;
  end

  always_ff @(posedge clk) begin
    if (ram_rd_en) begin
      forward_key_equal_s20 <= forward_key_equal_s19;
      forward_valid_s20     <= forward_valid_s19;
    end
  end

  // write fields for the merge masks
  always_ff @(posedge clk) begin
    if (forward_s19 != '0) begin
      forward_sync_s20     <= write_q.sync;
      forward_slot_s20     <= write_q.slot;
      forward_entry_en_s20 <= write_q.entry_en;
      forward_valid_en_s20 <= write_q.valid_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_replaced_s20   <= '0;
      valid_replaced_s20 <= '0;
    end else begin
      key_replaced_s20   <= key_replaced_s19;
      valid_replaced_s20 <= valid_replaced_s19;
    end
  end

  // ---------------------------------------------------------------------------
  // FORWARD FLAG REGISTERS
  // ---------------------------------------------------------------------------
  // The row-match flag of a way is registered once for every macro column,
  // and each copy selects the merge of that column's bits only, so no flag
  // net fans out across the way. Keep holds the copies apart in synthesis.
  logic [NUM_WAYS-1:0][RAM_ROW_W-1:0] forward_bits_s20;  // flag of each bit's column

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_forward_way
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      localparam int unsigned LOW_BIT = column * MACRO_W;
      localparam int unsigned HIGH_BIT =
          (LOW_BIT + MACRO_W < RAM_ROW_W) ? LOW_BIT + MACRO_W - 1 : RAM_ROW_W - 1;
      logic forward_q;

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          forward_q <= 1'b0;
        end else begin
          forward_q <= forward_s19[way];
        end
      end

      assign forward_bits_s20[way][HIGH_BIT:LOW_BIT] = {(HIGH_BIT - LOW_BIT + 1) {forward_q}};
    end
  end

  // ---------------------------------------------------------------------------
  // S20 SLOT REGISTERS
  // ---------------------------------------------------------------------------
  logic                          meta_valid_s20;
  logic                          meta_probe_s20;
  logic                          meta_gen_s20;
  logic      [SLOTS_PER_ROW-1:0] readback_select_s20;  // one-hot readback slot
  way_rows_t                     row_s20;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_s20 <= 1'b0;
      meta_probe_s20 <= 1'b0;
    end else begin
      meta_valid_s20 <= hash_tbl_meta_s19.valid;
      meta_probe_s20 <= hash_tbl_meta_s19.probe;
    end
  end

  always_ff @(posedge clk) begin
    if (hash_tbl_meta_s19.valid) begin
      meta_gen_s20 <= hash_tbl_meta_s19.gen;
    end
  end

  always_ff @(posedge clk) begin
    if (hash_tbl_meta_s19.probe) begin
      readback_select_s20 <= SLOTS_PER_ROW'(1)
          << {hash_tbl_readback_way_s19, hash_tbl_readback_slot_s19};
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        row_s20[way] <= hash_tbl_row_s19[way][ROW_BITS-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S20 WRITE MERGE
  // ---------------------------------------------------------------------------
  // The merged row feeds the select data and the probe response only. Its
  // masks are decoded from the table's own copy of the write fields, since
  // the forward unit's fields would reach every merge mux from across the
  // block. Only the entry data and the sync bits come from that unit.
  chn_tbl_fwd_t                forward_write_s20;
  chn_bucket_t  [NUM_WAYS-1:0] bucket_s20;

  assign forward_write_s20 = '{
          sync: forward_sync_s20,
          slot: forward_slot_s20,
          entry_en: forward_entry_en_s20,
          valid_en: forward_valid_en_s20,
          entry: fwd_tbl_entry_s20
      };

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      bucket_write_t forward;
      chn_bucket_t   merge;

      forward = bucket_write(forward_write_s20,
                             fwd_tbl_sync_bits_s20[way*SLOTS_PER_BUCKET+:SLOTS_PER_BUCKET]);
      merge = forward.mask & forward_bits_s20[way];
      bucket_s20[way] = (ram_bucket_s20[way] & ~merge) | (forward.data & merge);
    end
  end

  // ---------------------------------------------------------------------------
  // S20 COMPARE AND SELECT
  // ---------------------------------------------------------------------------
  // A slot whose key, or whose bit of the header's generation, the forwarded
  // write replaces takes the result registered in s19, so the compare and the
  // hit start at the macro output or at a register of this table.
  //
  // Two identical copies of an entry can hit together while the engine moves
  // it, so the select is an AND-OR mux that tolerates more than one hit.
  logic [SLOTS_PER_ROW-1:0] key_equal_s20;
  logic [SLOTS_PER_ROW-1:0] slot_valid_s20;
  logic [SLOTS_PER_ROW-1:0] slot_hit_s20;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
        key_equal_s20[way*SLOTS_PER_BUCKET+slot] = key_replaced_s20[way*SLOTS_PER_BUCKET+slot]
            ? forward_key_equal_s20 : (ram_bucket_s20[way][slot].key == key_s20[way]);
        slot_valid_s20[way*SLOTS_PER_BUCKET+slot] = valid_replaced_s20[way*SLOTS_PER_BUCKET+slot]
            ? forward_valid_s20[way*SLOTS_PER_BUCKET+slot]
            : ram_bucket_s20[way][slot].valid[meta_gen_s20];
        slot_hit_s20[way*SLOTS_PER_BUCKET+slot] = meta_valid_s20
            && key_equal_s20[way*SLOTS_PER_BUCKET+slot] && slot_valid_s20[way*SLOTS_PER_BUCKET+slot];
      end
    end
  end

  // A lookup takes only the priority and rule of the hitting slots, and only
  // a probe returns a whole entry. The hit vector therefore selects those two
  // fields, and the full entry is selected by the probe's registered slot.
  logic       [SLOTS_PER_ROW-1:0] select_s20;
  logic       [       PRIO_W-1:0] selected_prio_s20;
  logic       [       RULE_W-1:0] selected_rule_s20;
  chn_entry_t                     readback_s20;

  always_comb begin
    if (meta_probe_s20) begin
      select_s20 = readback_select_s20;
    end else begin
      select_s20 = slot_hit_s20;
    end
    selected_prio_s20 = '0;
    selected_rule_s20 = '0;
    readback_s20 = '0;
    for (int unsigned index = 0; index < SLOTS_PER_ROW; index++) begin
      selected_prio_s20 |= bucket_s20[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET].prio
          & {PRIO_W{select_s20[index]}};
      selected_rule_s20 |= bucket_s20[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET].rule
          & {RULE_W{select_s20[index]}};
      readback_s20 |= bucket_s20[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET]
          & {ENTRY_W{readback_select_s20[index]}};
    end
  end

  // ---------------------------------------------------------------------------
  // S21 RESULT REGISTERS
  // ---------------------------------------------------------------------------
  logic                                                               hit_s21;
  logic       [       PRIO_W-1:0]                                     prio_s21;
  logic       [       RULE_W-1:0]                                     rule_s21;
  chn_entry_t                                                         readback_s21;
  logic       [SLOTS_PER_ROW-1:0]                                     key_equal_s21;
  logic       [     NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0][NUM_GENS-1:0] valid_s21;
  way_rows_t                                                          row_s21;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s21 <= 1'b0;
    end else begin
      hit_s21 <= |slot_hit_s20;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_valid_s20 || meta_probe_s20) begin
      prio_s21 <= selected_prio_s20;
      rule_s21 <= selected_rule_s20;
    end
  end

  // The engine captures a probe's response in the probe's s21 cycle only.
  always_ff @(posedge clk) begin
    if (meta_probe_s20) begin
      readback_s21  <= readback_s20;
      key_equal_s21 <= key_equal_s20;
      row_s21       <= row_s20;
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
          valid_s21[way][slot] <= bucket_s20[way][slot].valid;
        end
      end
    end
  end

  // A probe leaves hit low and shows its readback entry's priority and rule.
  assign tbl_rsv_hit_s21.hit  = hit_s21;
  assign tbl_rsv_hit_s21.prio = prio_s21;
  assign tbl_rsv_hit_s21.rule = rule_s21;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      tbl_eng_rsp_s21.row[way] = ROW_W'(row_s21[way]);
    end
  end

  assign tbl_eng_rsp_s21.valid     = valid_s21;
  assign tbl_eng_rsp_s21.key_equal = key_equal_s21;
  assign tbl_eng_rsp_s21.readback  = readback_s21;

endmodule
