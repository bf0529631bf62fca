// Probe handshake and slot invariants of the mask and hash unit, bound into chn_mask_hash.
module chn_mask_hash_checker
  import chn_acl_pkg::*;
  import chn_h3_pkg::H3_COLUMN;
#(
    parameter int unsigned NUM_TABLES   = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 ext_meta_valid_s16,
    input logic                                                 ext_meta_probe_s16,
    input chn_key_t                                             ext_key_s16,
    input logic                                                 eng_hash_probe_valid,
    input logic                                                 hash_eng_probe_ready,
    input chn_probe_t                                           eng_hash_probe,
    input logic                                                 meta_valid_s17,
    input logic                                                 meta_probe_s17,
    input logic                                                 tbl_meta_valid_s19,
    input logic                                                 tbl_meta_probe_s19,
    input logic       [NUM_TABLES-1:0][NUM_WAYS-1:0][ROW_W-1:0] hash_tbl_row_s19,
    input chn_key_t                                             hash_tbl_key_s19,
    input chn_key_t                                             key_s17,
    input chn_desc_t  [NUM_TABLES-1:0]                          table_desc_q,
    input chn_key_t   [NUM_TABLES-1:0]                          table_mask_q
);

  localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY);

  logic probe_accept_s16;

  assign probe_accept_s16 = eng_hash_probe_valid && hash_eng_probe_ready;

  // ---------------------------------------------------------------------------
  // SLOT CONTENTS
  // ---------------------------------------------------------------------------
  a_extractor_sends_no_probe :
  assert property (@(posedge clk) disable iff (!rst_n) !ext_meta_probe_s16)
  else $error("probe flag set on the extractor slot");

  a_header_probe_exclusive_s17 :
  assert property (@(posedge clk) disable iff (!rst_n) !(meta_valid_s17 && meta_probe_s17))
  else $error("header and probe in the same slot at s17");

  a_header_probe_exclusive_s19 :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_meta_valid_s19 && tbl_meta_probe_s19))
  else $error("header and probe in the same slot at s19");

  // ---------------------------------------------------------------------------
  // PROBE HANDSHAKE
  // ---------------------------------------------------------------------------
  a_probe_ready_without_header :
  assert property (@(posedge clk) disable iff (!rst_n) hash_eng_probe_ready == !ext_meta_valid_s16)
  else $error("probe ready does not follow the header slot");

  a_probe_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_hash_probe_valid && !hash_eng_probe_ready
      |=> eng_hash_probe_valid && $stable(
      eng_hash_probe
  ))
  else $error("probe dropped or changed before it was accepted");

  a_probe_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) probe_accept_s16 |=> meta_probe_s17)
  else $error("accepted probe missing at s17");

  a_probe_not_invented :
  assert property (@(posedge clk) disable iff (!rst_n) !probe_accept_s16 |=> !meta_probe_s17)
  else $error("probe at s17 that was never accepted");

  a_probe_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_hash_probe_valid && eng_hash_probe.row_mode |-> 32'(eng_hash_probe.row) < ROWS_PER_WAY)
  else $error("row probe of row %0d past the table", eng_hash_probe.row);

  // ---------------------------------------------------------------------------
  // KEY
  // ---------------------------------------------------------------------------
  // The tables mask and register the key of s19 themselves, so it must be the
  // unmasked key that its slot took in s16.
  chn_key_t slot_key_s16;

  assign slot_key_s16 = ext_meta_valid_s16 ? ext_key_s16 : eng_hash_probe.key;

  a_key_of_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_meta_valid_s19 || tbl_meta_probe_s19 |-> hash_tbl_key_s19 == $past(
      slot_key_s16, 3
  ))
  else $error("key at s19 differs from the key its slot took at s16");

  // ---------------------------------------------------------------------------
  // ROWS
  // ---------------------------------------------------------------------------
  // Each row bit is the parity of the whole masked key under its H3 column.
  function automatic logic [ROW_W-1:0] h3_row(chn_key_t masked_key, logic [TABLE_W-1:0] table_index,
                                              logic way);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int unsigned row_bit = 0; row_bit < ROW_BITS; row_bit++) begin
      row[row_bit] = ^(masked_key & H3_COLUMN[table_index][way][row_bit]);
    end
    return row;
  endfunction

  logic                                                           row_mode_s17;
  logic [     ROW_W-1:0]                                          probe_row_s17;
  logic [NUM_TABLES-1:0][  NUM_WAYS-1:0][   ROW_W-1:0]            expected_row_s17;
  logic [           1:0][NUM_TABLES-1:0][NUM_WAYS-1:0][ROW_W-1:0] expected_row_q;  // s18, s19

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_mode_s17 <= 1'b0;
    end else begin
      row_mode_s17 <= probe_accept_s16 && eng_hash_probe.row_mode;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_accept_s16) begin
      probe_row_s17 <= eng_hash_probe.row;
    end
  end

  always_comb begin
    chn_key_t masked_key;
    masked_key = '0;
    expected_row_s17 = '0;
    if (meta_valid_s17 || meta_probe_s17) begin
      for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
        masked_key = key_s17 & table_mask_q[table_index];
        for (int unsigned way = 0; way < NUM_WAYS; way++) begin
          expected_row_s17[table_index][way] = row_mode_s17 ? probe_row_s17 :
              h3_row(masked_key, TABLE_W'(table_index), 1'(way));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_row_q <= {expected_row_q[0], expected_row_s17};
  end

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_table
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      a_row_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          tbl_meta_valid_s19 || tbl_meta_probe_s19
          |-> 32'(hash_tbl_row_s19[table_index][way]) < ROWS_PER_WAY)
      else
        $error(
            "table %0d way %0d: row %0d past the table",
            table_index,
            way,
            hash_tbl_row_s19[table_index][way]
        );

      a_row_of_key :
      assert property (@(posedge clk) disable iff (!rst_n)
          tbl_meta_valid_s19 || tbl_meta_probe_s19
          |-> hash_tbl_row_s19[table_index][way] == expected_row_q[1][table_index][way])
      else
        $error(
            "table %0d way %0d: row %0d, expected %0d",
            table_index,
            way,
            hash_tbl_row_s19[table_index][way],
            expected_row_q[1][table_index][way]
        );
    end

    // A mask register can only go wrong by changing, so the check runs on a
    // change of either register and after reset.
    a_mask_of_desc :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        table_desc_q[table_index]
    ) || $changed(
        table_mask_q[table_index]
    ) || $past(
        !rst_n
    ) |-> table_mask_q[table_index] == chn_desc_mask(
        table_desc_q[table_index]
    ))
    else $error("table %0d: mask register differs from its descriptor's mask", table_index);
  end

endmodule

bind chn_mask_hash chn_mask_hash_checker #(
    .NUM_TABLES  (NUM_TABLES),
    .ROWS_PER_WAY(ROWS_PER_WAY)
) u_mask_hash_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ext_meta_valid_s16  (ext_hash_meta_s16.valid),
    .ext_meta_probe_s16  (ext_hash_meta_s16.probe),
    .ext_key_s16         (ext_hash_key_s16),
    .eng_hash_probe_valid(eng_hash_probe_valid),
    .hash_eng_probe_ready(hash_eng_probe_ready),
    .eng_hash_probe      (eng_hash_probe),
    .meta_valid_s17      (meta_s17.valid),
    .meta_probe_s17      (meta_s17.probe),
    .tbl_meta_valid_s19  (hash_tbl_meta_s19.valid),
    .tbl_meta_probe_s19  (hash_tbl_meta_s19.probe),
    .hash_tbl_row_s19    (hash_tbl_row_s19),
    .hash_tbl_key_s19    (hash_tbl_key_s19),
    .key_s17             (key_s17),
    .table_desc_q        (desc_q),
    .table_mask_q        (mask_q)
);
