// Invariants of one tuple table, bound into chn_tuple_table.
module chn_tuple_table_checker
  import chn_acl_pkg::*;
#(
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT,
    parameter int unsigned TABLE_INDEX  = 0
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              meta_valid_s19,
    input logic                                              meta_probe_s19,
    input logic           [     NUM_WAYS-1:0][    ROW_W-1:0] row_s19,
    input logic                                              readback_way_s19,
    input logic           [              1:0]                readback_slot_s19,
    input chn_key_t                                          key_s19,
    input chn_key_t                                          mask,
    input chn_tbl_wr_t                                       eng_tbl_wr,
    input logic           [SLOTS_PER_ROW-1:0]                eng_tbl_sync_bits,
    input logic                                              tbl_init_done,
    input logic                                              meta_valid_s20,
    input logic                                              meta_probe_s20,
    input logic           [SLOTS_PER_ROW-1:0]                key_equal_s20,
    input logic           [SLOTS_PER_ROW-1:0]                slot_hit_s20,
    input logic           [     NUM_WAYS-1:0][RAM_ROW_W-1:0] forward_bits_s20,
    input chn_bucket_t    [     NUM_WAYS-1:0]                bucket_s20,
    input logic           [       PRIO_W-1:0]                selected_prio_s20,
    input logic           [       RULE_W-1:0]                selected_rule_s20,
    input logic                                              meta_gen_s20,
    input chn_key_t       [     NUM_WAYS-1:0]                key_s20,
    // only the probe's slot fields are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input chn_probe_rsp_t                                    tbl_eng_rsp_s21,
    /* verilator lint_on UNUSEDSIGNAL */
    input chn_hit_t                                          tbl_rsv_hit_s21
);

  localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY);

  // ---------------------------------------------------------------------------
  // SLOT CONTENTS
  // ---------------------------------------------------------------------------
  logic [SLOTS_PER_ROW-1:0] same_as_selected_s20;
  logic                     sync_write;

  assign sync_write = eng_tbl_wr.en && eng_tbl_wr.sync;

  // Two hitting copies may differ in their generation bits during a move, so
  // only priority and rule are compared with the mux output. Their keys both
  // equal the header's.
  always_comb begin
    for (int unsigned index = 0; index < SLOTS_PER_ROW; index++) begin
      same_as_selected_s20[index] =
          bucket_s20[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET].prio == selected_prio_s20
          && bucket_s20[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET].rule == selected_rule_s20;
    end
  end

  // ---------------------------------------------------------------------------
  // LOOKUP KEY
  // ---------------------------------------------------------------------------
  // The key that a read of s19 must be compared with in s20
  chn_key_t expected_key_s20;

  always_ff @(posedge clk) begin
    expected_key_s20 <= key_s19 & mask;
  end

  // ---------------------------------------------------------------------------
  // SHADOW ROWS
  // ---------------------------------------------------------------------------
  // The shadow follows the engine's writes field by field, starting from the
  // zero rows that the initialization leaves. A read must return the row as
  // it is after the writes of its own read cycle, so the row read in s19 is
  // compared with the shadow in s20.
  chn_bucket_t shadow[NUM_WAYS][ROWS_PER_WAY];
  logic [NUM_WAYS-1:0][ROW_BITS-1:0] read_row_s20;
  logic [NUM_WAYS-1:0] written_s20;  // the read row was written in s19
  logic [NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0] slot_written_s20;
  chn_bucket_t [NUM_WAYS-1:0] old_s20;  // the read row before the writes of s19
  logic [ROW_BITS-1:0] write_row;

  // The table registers the bus before its RAMs, so a write lands one edge
  // after the bus shows it.
  chn_tbl_wr_t landing_wr;
  logic [SLOTS_PER_ROW-1:0] landing_sync_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landing_wr <= '0;
      landing_sync_bits <= '0;
    end else begin
      landing_wr <= eng_tbl_wr;
      landing_sync_bits <= eng_tbl_sync_bits;
    end
  end

  assign write_row = landing_wr.row[ROW_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        for (int unsigned row = 0; row < ROWS_PER_WAY; row++) begin
          shadow[way][row] <= '0;
        end
      end
    end else if (landing_wr.en) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
          for (int unsigned gen = 0; gen < NUM_GENS; gen++) begin
            if (landing_wr.sync && landing_wr.valid_en[gen]) begin
              shadow[way][write_row][slot].valid[gen] <=
                  landing_sync_bits[way*SLOTS_PER_BUCKET+slot];
            end
          end
        end
      end
      if (!landing_wr.sync && 32'(landing_wr.table_id) == TABLE_INDEX) begin
        if (landing_wr.entry_en) begin
          shadow[landing_wr.way][write_row][landing_wr.slot].key  <= landing_wr.entry.key;
          shadow[landing_wr.way][write_row][landing_wr.slot].prio <= landing_wr.entry.prio;
          shadow[landing_wr.way][write_row][landing_wr.slot].rule <= landing_wr.entry.rule;
        end
        for (int unsigned gen = 0; gen < NUM_GENS; gen++) begin
          if (landing_wr.valid_en[gen]) begin
            shadow[landing_wr.way][write_row][landing_wr.slot].valid[gen] <=
                landing_wr.entry.valid[gen];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      read_row_s20[way] <= row_s19[way][ROW_BITS-1:0];
      old_s20[way] <= shadow[way][row_s19[way][ROW_BITS-1:0]];
      for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
        slot_written_s20[way][slot] <= landing_wr.en && row_s19[way][ROW_BITS-1:0] == write_row
            && (landing_wr.sync
                || (32'(landing_wr.table_id) == TABLE_INDEX && 32'(landing_wr.way) == way
                    && 32'(landing_wr.slot) == slot));
      end
      written_s20[way] <= landing_wr.en && row_s19[way][ROW_BITS-1:0] == write_row
          && (landing_wr.sync
              || (32'(landing_wr.table_id) == TABLE_INDEX && 32'(landing_wr.way) == way));
    end
  end

  // A slot holds a rule while either of its generation bits is set.
  logic table_empty;

  always_comb begin
    table_empty = 1'b1;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      for (int unsigned row = 0; row < ROWS_PER_WAY; row++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
          if (shadow[way][row][slot].valid != '0) begin
            table_empty = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The masked key of s19 and the key register of s20 rely on a stable mask.
  // A set tuple is accepted only while the table holds no rule in either
  // generation, so the mask changes only then. The rules spilled from the
  // table count as well, and the update engine checker covers those.
  a_mask_changes_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) mask != $past(mask) |-> table_empty)
  else $error("table %0d: mask changed while the table holds a rule", TABLE_INDEX);

  // Every read, and in particular one of a row written in its read cycle,
  // returns the row after that cycle's write.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    a_read_returns_new_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        meta_valid_s20 || meta_probe_s20 |-> bucket_s20[way] == shadow[way][read_row_s20[way]])
    else
      $error(
          "table %0d way %0d: row %0d read%s differs from the row after the write",
          TABLE_INDEX,
          way,
          read_row_s20[way],
          written_s20[way] ? " in its write cycle" : ""
      );
  end

  // Each slot of a read is exactly its entry before or after the cycle's
  // write, never a mix of the two, and a slot that no write of the read cycle
  // addressed keeps its entry.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_old_new
    for (genvar slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin : g_slot
      a_read_old_or_new :
      assert property (@(posedge clk) disable iff (!rst_n)
          meta_valid_s20 || meta_probe_s20
          |-> bucket_s20[way][slot] == old_s20[way][slot]
              || bucket_s20[way][slot] == shadow[way][read_row_s20[way]][slot])
      else $error("table %0d way %0d slot %0d: read mixes two entries", TABLE_INDEX, way, slot);

      a_read_other_write_unchanged :
      assert property (@(posedge clk) disable iff (!rst_n)
          (meta_valid_s20 || meta_probe_s20) && !slot_written_s20[way][slot]
          |-> bucket_s20[way][slot] == old_s20[way][slot])
      else
        $error(
            "table %0d way %0d slot %0d: a write elsewhere changed the read", TABLE_INDEX, way, slot
        );
    end
  end

  // Every column's copy of a way's row-match flag is set exactly for a read
  // of the row that a write reaching that way lands in.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_forward
    a_forward_flags_are_written_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        forward_bits_s20[way] == {RAM_ROW_W{(meta_valid_s20 || meta_probe_s20) && written_s20[way]}})
    else
      $error(
          "table %0d way %0d: forward flags %h for a read%s",
          TABLE_INDEX,
          way,
          forward_bits_s20[way],
          written_s20[way] ? " of the written row" : " of another row"
      );
  end

  // Both ways' copies of the masked key register hold the key of the read.
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_key
    a_key_is_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        meta_valid_s20 || meta_probe_s20 |-> key_s20[way] == expected_key_s20)
    else
      $error(
          "table %0d way %0d: masked key register differs from the key of the read",
          TABLE_INDEX,
          way
      );
  end

  // The probe response and the header hit carry the read of s20. A probe
  // shows its readback entry's priority and rule on the hit port as well.
  logic             readback_way_s20;
  logic       [1:0] readback_slot_s20;
  chn_entry_t       readback_s20;

  always_ff @(posedge clk) begin
    if (meta_probe_s19) begin
      readback_way_s20  <= readback_way_s19;
      readback_slot_s20 <= readback_slot_s19;
    end
  end

  assign readback_s20 = bucket_s20[readback_way_s20][readback_slot_s20];

  a_probe_readback_is_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_probe_s20 |=> tbl_eng_rsp_s21.readback == $past(
      readback_s20
  ))
  else $error("table %0d: probe readback differs from the row read", TABLE_INDEX);

  a_probe_hit_port_is_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_probe_s20 |=> !tbl_rsv_hit_s21.hit
      && tbl_rsv_hit_s21.prio == $past(
      readback_s20.prio
  ) && tbl_rsv_hit_s21.rule == $past(
      readback_s20.rule
  ))
  else $error("table %0d: probe hit port differs from its readback entry", TABLE_INDEX);

  a_header_hit_port_is_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_valid_s20 |=> tbl_rsv_hit_s21.hit == $past(
      slot_hit_s20 != '0
  ) && tbl_rsv_hit_s21.prio == $past(
      selected_prio_s20
  ) && tbl_rsv_hit_s21.rule == $past(
      selected_rule_s20
  ))
  else $error("table %0d: header hit port differs from the selected slots", TABLE_INDEX);

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_probe_valid
    for (genvar slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin : g_slot
      a_probe_valid_is_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          meta_probe_s20 |=> tbl_eng_rsp_s21.valid[way][slot] == $past(
          bucket_s20[way][slot].valid
      ))
      else $error("table %0d: probe generation bits differ from the row read", TABLE_INDEX);

      a_probe_key_compare_is_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          meta_probe_s20 |=> tbl_eng_rsp_s21.key_equal[way][slot] == $past(
          bucket_s20[way][slot].key == expected_key_s20
      ))
      else $error("table %0d: probe key compare differs from the row read", TABLE_INDEX);

      // The compare takes the forwarded key from the table's own write
      // register, the merged row from the forward unit's copy.
      a_key_compare_is_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          meta_valid_s20 || meta_probe_s20
          |-> key_equal_s20[way*SLOTS_PER_BUCKET+slot]
              == (bucket_s20[way][slot].key == expected_key_s20))
      else
        $error(
            "table %0d way %0d slot %0d: key compare differs from the row read%s",
            TABLE_INDEX,
            way,
            slot,
            written_s20[way] ? " in its write cycle" : ""
        );

      a_slot_hit_is_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          meta_valid_s20
          |-> slot_hit_s20[way*SLOTS_PER_BUCKET+slot]
              == (bucket_s20[way][slot].key == expected_key_s20
                  && bucket_s20[way][slot].valid[meta_gen_s20]))
      else $error("table %0d: slot hit differs from the compare of the row read", TABLE_INDEX);

      a_header_hits_new_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          meta_valid_s20 && shadow[way][read_row_s20[way]][slot].key == expected_key_s20
          && shadow[way][read_row_s20[way]][slot].valid[meta_gen_s20]
          |=> tbl_rsv_hit_s21.hit)
      else $error("table %0d: header missed an entry of the row after the write", TABLE_INDEX);
    end
  end

  // Every hitting slot equals the AND-OR mux output, which holds only when
  // the hitting slots agree.
  for (genvar index = 0; index < SLOTS_PER_ROW; index++) begin : g_slot
    a_hit_select_one_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_hit_s20[index] |-> same_as_selected_s20[index])
    else $error("table %0d: slot %0d hit differs from another hit", TABLE_INDEX, index);
  end

  a_hit_only_for_headers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_hit_s20 != '0) |-> meta_valid_s20 && !meta_probe_s20)
  else $error("table %0d: slot hit outside a header slot", TABLE_INDEX);

  a_miss_selects_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_valid_s20 && (slot_hit_s20 == '0) |-> selected_prio_s20 == '0
      && selected_rule_s20 == '0)
  else $error("table %0d: a header miss selects an entry", TABLE_INDEX);

  a_header_probe_exclusive_s19 :
  assert property (@(posedge clk) disable iff (!rst_n) !(meta_valid_s19 && meta_probe_s19))
  else $error("table %0d: header and probe in the same slot at s19", TABLE_INDEX);

  a_header_probe_exclusive_s20 :
  assert property (@(posedge clk) disable iff (!rst_n) !(meta_valid_s20 && meta_probe_s20))
  else $error("table %0d: header and probe in the same slot at s20", TABLE_INDEX);

  a_write_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) eng_tbl_wr.en |-> tbl_init_done)
  else $error("table %0d: engine write before initialization finished", TABLE_INDEX);

  a_lookup_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_valid_s19 || meta_probe_s19 |-> tbl_init_done)
  else $error("table %0d: lookup before initialization finished", TABLE_INDEX);

  a_init_done_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_init_done |=> tbl_init_done)
  else $error("table %0d: tbl_init_done fell", TABLE_INDEX);

  a_sync_one_generation :
  assert property (@(posedge clk) disable iff (!rst_n) sync_write |-> $onehot(eng_tbl_wr.valid_en))
  else $error("table %0d: sync write names %b generation bits", TABLE_INDEX, eng_tbl_wr.valid_en);

  a_write_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_tbl_wr.en |-> 32'(eng_tbl_wr.row) < ROWS_PER_WAY)
  else $error("table %0d: write to row %0d past the table", TABLE_INDEX, eng_tbl_wr.row);

endmodule

bind chn_tuple_table chn_tuple_table_checker #(
    .ROWS_PER_WAY(ROWS_PER_WAY),
    .TABLE_INDEX (TABLE_INDEX)
) u_tuple_table_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .meta_valid_s19   (hash_tbl_meta_s19.valid),
    .meta_probe_s19   (hash_tbl_meta_s19.probe),
    .row_s19          (hash_tbl_row_s19),
    .readback_way_s19 (hash_tbl_readback_way_s19),
    .readback_slot_s19(hash_tbl_readback_slot_s19),
    .key_s19          (hash_tbl_key_s19),
    .mask             (hash_tbl_mask),
    .eng_tbl_wr       (eng_tbl_wr),
    .eng_tbl_sync_bits(eng_tbl_sync_bits),
    .tbl_init_done    (tbl_init_done),
    .meta_valid_s20   (meta_valid_s20),
    .meta_probe_s20   (meta_probe_s20),
    .key_equal_s20    (key_equal_s20),
    .slot_hit_s20     (slot_hit_s20),
    .forward_bits_s20 (forward_bits_s20),
    .bucket_s20       (bucket_s20),
    .selected_prio_s20(selected_prio_s20),
    .selected_rule_s20(selected_rule_s20),
    .meta_gen_s20     (meta_gen_s20),
    .key_s20          (key_s20),
    .tbl_eng_rsp_s21  (tbl_eng_rsp_s21),
    .tbl_rsv_hit_s21  (tbl_rsv_hit_s21)
);
