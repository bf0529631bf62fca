// Invariants of one tuple table, bound into chn_tuple_table.
module chn_tuple_table_checker
  import chn_acl_pkg::*;
#(
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT,
    parameter int unsigned TABLE_INDEX  = 0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            meta_valid_s16,
    input logic                            meta_probe_s16,
    input logic                            eng_wr_en,
    input logic                            eng_wr_sync,
    input logic        [     NUM_GENS-1:0] eng_wr_valid_en,
    input logic        [        ROW_W-1:0] eng_wr_row,
    input logic                            tbl_init_done,
    input logic                            meta_valid_s19,
    input logic                            meta_probe_s19,
    input logic        [SLOTS_PER_ROW-1:0] slot_hit_s19,
    input chn_bucket_t [     NUM_WAYS-1:0] bucket_s19,
    input chn_entry_t                      selected_entry_s19
);

  // ---------------------------------------------------------------------------
  // SLOT CONTENTS
  // ---------------------------------------------------------------------------
  logic [SLOTS_PER_ROW-1:0] same_as_selected_s19;
  logic                     sync_write;

  assign sync_write = eng_wr_en && eng_wr_sync;

  // Two hitting copies may differ in their generation bits during a move, so
  // only key, priority and rule are compared with the mux output.
  always_comb begin
    for (int unsigned index = 0; index < SLOTS_PER_ROW; index++) begin
      same_as_selected_s19[index] =
          bucket_s19[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET].key == selected_entry_s19.key
          && bucket_s19[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET].prio
             == selected_entry_s19.prio
          && bucket_s19[index/SLOTS_PER_BUCKET][index%SLOTS_PER_BUCKET].rule
             == selected_entry_s19.rule;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Every hitting slot equals the AND-OR mux output, which holds only when
  // the hitting slots agree.
  for (genvar index = 0; index < SLOTS_PER_ROW; index++) begin : g_slot
    a_hit_select_one_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_hit_s19[index] |-> same_as_selected_s19[index])
    else $error("table %0d: slot %0d hit differs from another hit", TABLE_INDEX, index);
  end

  a_hit_only_for_headers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_hit_s19 != '0) |-> meta_valid_s19 && !meta_probe_s19)
  else $error("table %0d: slot hit outside a header slot", TABLE_INDEX);

  a_miss_selects_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_valid_s19 && (slot_hit_s19 == '0) |-> selected_entry_s19 == '0)
  else $error("table %0d: a header miss selects an entry", TABLE_INDEX);

  a_header_probe_exclusive_s16 :
  assert property (@(posedge clk) disable iff (!rst_n) !(meta_valid_s16 && meta_probe_s16))
  else $error("table %0d: header and probe in the same slot at s16", TABLE_INDEX);

  a_header_probe_exclusive_s19 :
  assert property (@(posedge clk) disable iff (!rst_n) !(meta_valid_s19 && meta_probe_s19))
  else $error("table %0d: header and probe in the same slot at s19", TABLE_INDEX);

  a_write_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) eng_wr_en |-> tbl_init_done)
  else $error("table %0d: engine write before initialization finished", TABLE_INDEX);

  a_lookup_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_valid_s16 || meta_probe_s16 |-> tbl_init_done)
  else $error("table %0d: lookup before initialization finished", TABLE_INDEX);

  a_init_done_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_init_done |=> tbl_init_done)
  else $error("table %0d: tbl_init_done fell", TABLE_INDEX);

  a_sync_one_generation :
  assert property (@(posedge clk) disable iff (!rst_n) sync_write |-> $onehot(eng_wr_valid_en))
  else $error("table %0d: sync write names %b generation bits", TABLE_INDEX, eng_wr_valid_en);

  a_write_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) eng_wr_en |-> 32'(eng_wr_row) < ROWS_PER_WAY)
  else $error("table %0d: write to row %0d past the table", TABLE_INDEX, eng_wr_row);

endmodule

bind chn_tuple_table chn_tuple_table_checker #(
    .ROWS_PER_WAY(ROWS_PER_WAY),
    .TABLE_INDEX (TABLE_INDEX)
) u_tuple_table_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .meta_valid_s16    (hash_tbl_meta_s16.valid),
    .meta_probe_s16    (hash_tbl_meta_s16.probe),
    .eng_wr_en         (eng_tbl_wr.en),
    .eng_wr_sync       (eng_tbl_wr.sync),
    .eng_wr_valid_en   (eng_tbl_wr.valid_en),
    .eng_wr_row        (eng_tbl_wr.row),
    .tbl_init_done     (tbl_init_done),
    .meta_valid_s19    (meta_s19.valid),
    .meta_probe_s19    (meta_s19.probe),
    .slot_hit_s19      (slot_hit_s19),
    .bucket_s19        (bucket_s19),
    .selected_entry_s19(selected_entry_s19)
);
