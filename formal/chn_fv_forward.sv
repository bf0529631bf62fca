// Formal harness of the write forwarding unit with one tuple table and its RAMs.
// The reset is asserted by an assumption as well as flopped, and only the hit
// bit and the probe fields of the tracked slot are checked at the outputs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module chn_fv_forward
  import chn_acl_pkg::*;
#(
    parameter  int unsigned NUM_TABLES   = 4,
    parameter  int unsigned ROWS_PER_WAY = 32,
    parameter  int unsigned TABLE_INDEX  = 1,
    localparam int unsigned ROW_BITS     = $clog2(ROWS_PER_WAY)
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    // lookups and probes
    input chn_meta_t                                                  hash_tbl_meta_s19,
    input logic        [NUM_TABLES-1:0][     NUM_WAYS-1:0][ROW_W-1:0] hash_tbl_row_s19,
    input logic                                                       hash_tbl_readback_way_s19,
    input logic        [           1:0]                               hash_tbl_readback_slot_s19,
    input chn_key_t                                                   hash_tbl_key_s19,
    input chn_key_t                                                   hash_tbl_mask,
    // engine write bus
    input chn_tbl_wr_t                                                eng_tbl_wr,
    input logic        [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0]            eng_tbl_sync_bits,
    // tracked slot, held for the whole run
    input logic                                                       track_way,
    input logic        [  ROW_BITS-1:0]                               track_row,
    input logic        [           1:0]                               track_slot
);

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned COLUMNS = (RAM_ROW_W + MACRO_W - 1) / MACRO_W;

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  chn_entry_t                                         fwd_tbl_entry_s20;
  logic           [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] fwd_tbl_sync_bits_s20;
  chn_hit_t                                           tbl_rsv_hit_s21;
  chn_probe_rsp_t                                     tbl_eng_rsp_s21;
  logic                                               tbl_init_done;

  chn_write_forward #(
      .NUM_TABLES(NUM_TABLES)
  ) u_write_forward (
      .clk                  (clk),
      .rst_n                (rst_n),
      .eng_tbl_wr           (eng_tbl_wr),
      .eng_tbl_sync_bits    (eng_tbl_sync_bits),
      .fwd_tbl_entry_s20    (fwd_tbl_entry_s20),
      .fwd_tbl_sync_bits_s20(fwd_tbl_sync_bits_s20)
  );

  chn_tuple_table #(
      .ROWS_PER_WAY(ROWS_PER_WAY),
      .TABLE_INDEX (TABLE_INDEX)
  ) u_tuple_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .hash_tbl_meta_s19         (hash_tbl_meta_s19),
      .hash_tbl_row_s19          (hash_tbl_row_s19[TABLE_INDEX]),
      .hash_tbl_readback_way_s19 (hash_tbl_readback_way_s19),
      .hash_tbl_readback_slot_s19(hash_tbl_readback_slot_s19),
      .hash_tbl_key_s19          (hash_tbl_key_s19),
      .hash_tbl_mask             (hash_tbl_mask),
      .eng_tbl_wr                (eng_tbl_wr),
      .eng_tbl_sync_bits         (eng_tbl_sync_bits[TABLE_INDEX]),
      .fwd_tbl_entry_s20         (fwd_tbl_entry_s20),
      .fwd_tbl_sync_bits_s20     (fwd_tbl_sync_bits_s20[TABLE_INDEX]),
      .tbl_rsv_hit_s21           (tbl_rsv_hit_s21),
      .tbl_eng_rsp_s21           (tbl_eng_rsp_s21),
      .tbl_init_done             (tbl_init_done)
  );

  // ---------------------------------------------------------------------------
  // INPUT RULES
  // ---------------------------------------------------------------------------
  // The first-cycle flag is the one harness flop that starts from an initial
  // value, because the solver needs a known first state to apply the reset.
  /* verilator lint_off PROCASSINIT */
  logic                started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                track_way_q;
  logic [ROW_BITS-1:0] track_row_q;
  logic [         1:0] track_slot_q;

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    track_way_q  <= track_way;
    track_row_q  <= track_row;
    track_slot_q <= track_slot;
  end

  always @(posedge clk) begin
    // Reset: the block starts from reset
    if (!started_q) begin
      assume (!rst_n);
    end

    // tracked location, fixed for the run
    if (started_q) begin
      assume (track_way == track_way_q && track_row == track_row_q && track_slot == track_slot_q);
    end

    // Reset: commands wait until the initialization ends, so the engine
    // neither writes nor probes before it
    assume (!eng_tbl_wr.en || tbl_init_done);
    assume (!hash_tbl_meta_s19.probe || tbl_init_done);

    // Header and result streams: no header is accepted before the
    // initialization has ended
    assume (!hash_tbl_meta_s19.valid || tbl_init_done);

    // Header and result streams: an engine table read takes a pipeline slot
    // that carries no header
    assume (!(hash_tbl_meta_s19.valid && hash_tbl_meta_s19.probe));
  end

  // ---------------------------------------------------------------------------
  // SHADOW OF THE TRACKED SLOT
  // ---------------------------------------------------------------------------
  // Same-row read and write: every write is made one edge after the engine
  // presents it. An entry write changes one slot of one way, and a sync write
  // the named generation bits at its row in every table and way.
  chn_tbl_wr_t                     landing_wr_q;
  logic        [SLOTS_PER_ROW-1:0] landing_sync_bits_q;
  chn_entry_t                      shadow_q;
  chn_entry_t                      shadow_d;
  logic                            write_row;
  logic                            write_addressed;  // this edge's write reaches the tracked slot

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landing_wr_q.en <= 1'b0;
    end else begin
      landing_wr_q.en <= eng_tbl_wr.en;
    end
  end

  always_ff @(posedge clk) begin
    landing_wr_q.sync     <= eng_tbl_wr.sync;
    landing_wr_q.table_id <= eng_tbl_wr.table_id;
    landing_wr_q.way      <= eng_tbl_wr.way;
    landing_wr_q.row      <= eng_tbl_wr.row;
    landing_wr_q.slot     <= eng_tbl_wr.slot;
    landing_wr_q.entry_en <= eng_tbl_wr.entry_en;
    landing_wr_q.valid_en <= eng_tbl_wr.valid_en;
    landing_wr_q.entry    <= eng_tbl_wr.entry;
    landing_sync_bits_q   <= eng_tbl_sync_bits[TABLE_INDEX];
  end

  assign write_row = landing_wr_q.en && (landing_wr_q.row[ROW_BITS-1:0] == track_row);

  always_comb begin
    shadow_d = shadow_q;
    write_addressed = 1'b0;
    if (write_row && landing_wr_q.sync) begin
      write_addressed = 1'b1;
      for (int unsigned gen = 0; gen < NUM_GENS; gen++) begin
        if (landing_wr_q.valid_en[gen]) begin
          shadow_d.valid[gen] = landing_sync_bits_q[{track_way, track_slot}];
        end
      end
    end else if (write_row && (32'(landing_wr_q.table_id) == TABLE_INDEX)
                 && (landing_wr_q.way == track_way) && (landing_wr_q.slot == track_slot)) begin
      write_addressed = 1'b1;
      if (landing_wr_q.entry_en) begin
        shadow_d.key  = landing_wr_q.entry.key;
        shadow_d.prio = landing_wr_q.entry.prio;
        shadow_d.rule = landing_wr_q.entry.rule;
      end
      for (int unsigned gen = 0; gen < NUM_GENS; gen++) begin
        if (landing_wr_q.valid_en[gen]) begin
          shadow_d.valid[gen] = landing_wr_q.entry.valid[gen];
        end
      end
    end
  end

  // Reset: the initialization leaves every row zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else begin
      shadow_q <= shadow_d;
    end
  end

  // ---------------------------------------------------------------------------
  // READS OF THE TRACKED ROW
  // ---------------------------------------------------------------------------
  logic       read_s19;
  logic       track_read_s19;
  logic       track_read_s20;
  logic       header_s20;
  logic       gen_s20;
  logic       probe_s20;
  logic       readback_s20;  // probe that reads back the tracked slot
  logic       addressed_s20;
  logic       probe_s21;
  logic       header_s21;
  logic       readback_s21;
  logic       addressed_s21;
  logic       hit_expected_s21;
  logic       key_equal_expected_s21;
  chn_entry_t old_s20;  // tracked slot before the read cycle's write
  chn_entry_t old_s21;
  chn_entry_t new_s21;
  chn_key_t   key_s20;

  assign read_s19 = hash_tbl_meta_s19.valid || hash_tbl_meta_s19.probe;
  assign track_read_s19 = read_s19
      && (hash_tbl_row_s19[TABLE_INDEX][track_way][ROW_BITS-1:0] == track_row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_read_s20 <= 1'b0;
      header_s20     <= 1'b0;
      probe_s20      <= 1'b0;
      readback_s20   <= 1'b0;
      addressed_s20  <= 1'b0;
      probe_s21      <= 1'b0;
      header_s21     <= 1'b0;
      readback_s21   <= 1'b0;
      addressed_s21  <= 1'b0;
    end else begin
      track_read_s20 <= track_read_s19;
      header_s20 <= track_read_s19 && hash_tbl_meta_s19.valid;
      probe_s20 <= track_read_s19 && hash_tbl_meta_s19.probe;
      readback_s20   <= track_read_s19 && hash_tbl_meta_s19.probe
          && (hash_tbl_readback_way_s19 == track_way) && (hash_tbl_readback_slot_s19 == track_slot);
      addressed_s20 <= write_addressed;
      probe_s21 <= probe_s20;
      header_s21 <= header_s20;
      readback_s21 <= readback_s20;
      addressed_s21 <= addressed_s20;
    end
  end

  always_ff @(posedge clk) begin
    gen_s20 <= hash_tbl_meta_s19.gen;
    key_s20 <= hash_tbl_key_s19 & hash_tbl_mask;
    old_s20 <= shadow_q;
    old_s21 <= old_s20;
    new_s21 <= shadow_q;
    hit_expected_s21 <= shadow_q.valid[gen_s20] && (shadow_q.key == key_s20);
    key_equal_expected_s21 <= shadow_q.key == key_s20;
  end

  // ---------------------------------------------------------------------------
  // RAM CONTENTS AT THE TRACKED ROW
  // ---------------------------------------------------------------------------
  logic        [NUM_WAYS-1:0][COLUMNS*MACRO_W-1:0] memory_row;
  chn_bucket_t                                     memory_bucket;
  chn_entry_t                                      memory_entry;
  chn_entry_t                                      read_entry_s20;
  logic                                            rows_cleared;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      assign memory_row[way][column*MACRO_W+:MACRO_W] =
          u_tuple_table.g_way[way].u_ram.g_macros.g_bank[0].g_column[column].u_macro.storage[
          MACRO_ADDR_W'(track_row)];
    end
  end

  assign memory_bucket  = memory_row[track_way][RAM_ROW_W-1:0];
  assign memory_entry   = memory_bucket[track_slot];
  assign read_entry_s20 = u_tuple_table.bucket_s20[track_way][track_slot];

  // the initialization has written the tracked row since the last reset
  assign rows_cleared   = tbl_init_done || (u_tuple_table.init_row_q > track_row);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // The RAM holds the shadow once the initialization has passed the row,
      // and the shadow stays zero until the initialization ends.
      if (rows_cleared) begin
        assert (memory_entry == shadow_q);
      end
      if (!tbl_init_done) begin
        assert (shadow_q == '0);
      end

      // Helper invariant: while the initialization runs, the table's write
      // registers hold zero data and every mask enable is set.
      if (!tbl_init_done) begin
        assert (u_tuple_table.write_q == '0 && u_tuple_table.write_sync_bits_q == '0);
        assert (u_tuple_table.ram_wr_mask == '1);
      end

      // Helper invariant: a write landing in the table is the forward unit's
      // copy too, so the table's own forward compare of s19 sees the write
      // that the merge of s20 takes from the copy.
      if (u_tuple_table.write_en_q != '0) begin
        assert (u_write_forward.write_en_q);
        assert (u_tuple_table.write_q.entry == u_write_forward.write_entry_q);
        assert (u_tuple_table.write_sync_bits_q == u_write_forward.write_sync_bits_q[TABLE_INDEX]);
      end

      // A read returns the row with its own cycle's write applied, so after
      // a same-cycle write it returns the new entry.
      if (track_read_s20) begin
        assert (read_entry_s20 == shadow_q);
        assert (read_entry_s20 == old_s20 || read_entry_s20 == shadow_q);
      end

      // A write elsewhere leaves the tracked slot's read unchanged.
      if (track_read_s20 && !addressed_s20) begin
        assert (read_entry_s20 == old_s20);
      end

      // The same at the ports: a probe's readback entry, generation bits and
      // key compare, and a header's hit.
      if (readback_s21) begin
        assert (tbl_eng_rsp_s21.readback == new_s21);
        assert (tbl_eng_rsp_s21.readback == old_s21 || tbl_eng_rsp_s21.readback == new_s21);
      end
      if (readback_s21 && !addressed_s21) begin
        assert (tbl_eng_rsp_s21.readback == old_s21);
      end
      if (probe_s21) begin
        assert (tbl_eng_rsp_s21.valid[track_way][track_slot] == new_s21.valid);
        assert (tbl_eng_rsp_s21.key_equal[track_way][track_slot] == key_equal_expected_s21);
      end
      if (header_s21 && hit_expected_s21) begin
        assert (tbl_rsv_hit_s21.hit);
      end

      // The tracked slot hits exactly when its entry after the write matches.
      if (header_s20) begin
        assert (u_tuple_table.slot_hit_s20[{track_way, track_slot}]
            == (shadow_q.valid[gen_s20] && (shadow_q.key == key_s20)));
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */
