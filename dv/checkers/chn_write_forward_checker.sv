// Write copy of the forwarding unit and same-row reads, bound into chn_acl_top.
/* verilator lint_off UNUSEDSIGNAL */
module chn_write_forward_checker
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES   = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input chn_meta_t                                                  hash_tbl_meta_s19,
    input logic        [NUM_TABLES-1:0][     NUM_WAYS-1:0][ROW_W-1:0] hash_tbl_row_s19,
    input chn_tbl_wr_t                                                eng_tbl_wr,
    input logic        [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0]            eng_tbl_sync_bits,
    input chn_entry_t                                                 fwd_tbl_entry_s20,
    input logic        [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0]            fwd_tbl_sync_bits_s20
);

  // Header lookups since time zero that read a row at the edge that an engine
  // write lands in it. Resets do not clear the count.
  longint unsigned lookup_collisions;

  initial lookup_collisions = 0;

  // ---------------------------------------------------------------------------
  // WRITTEN ROWS
  // ---------------------------------------------------------------------------
  logic [NUM_TABLES-1:0][NUM_WAYS-1:0] written_s19;  // way read at the row written this cycle

  // The tables register the bus before their RAMs, so a write lands one edge
  // after the bus shows it.
  chn_tbl_wr_t landing_wr;
  logic [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] landing_sync_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landing_wr <= '0;
      landing_sync_bits <= '0;
    end else begin
      landing_wr <= eng_tbl_wr;
      landing_sync_bits <= eng_tbl_sync_bits;
    end
  end

  always_comb begin
    written_s19 = '0;
    if (landing_wr.en) begin
      for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
        for (int unsigned way = 0; way < NUM_WAYS; way++) begin
          if (hash_tbl_row_s19[table_index][way] == landing_wr.row) begin
            written_s19[table_index][way] = landing_wr.sync
                || (32'(landing_wr.table_id) == table_index && 32'(landing_wr.way) == way);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && hash_tbl_meta_s19.valid && written_s19 != '0) begin
      lookup_collisions <= lookup_collisions + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The tables merge the copy only under their own row-match flags, which
  // their checkers compare with the reads of written rows.
  a_copy_of_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      landing_wr.en
  ) |-> fwd_tbl_entry_s20 == $past(
      landing_wr.entry
  ) && fwd_tbl_sync_bits_s20 == $past(
      landing_sync_bits
  ))
  else $error("forwarded write differs from the write that landed in the cycle before");

  a_rows_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_tbl_wr.en |-> 32'(eng_tbl_wr.row) < ROWS_PER_WAY)
  else $error("table write to row %0d past the table", eng_tbl_wr.row);

  c_lookup_collision :
  cover property (@(posedge clk) disable iff (!rst_n) hash_tbl_meta_s19.valid && written_s19 != '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind chn_acl_top chn_write_forward_checker #(
    .NUM_TABLES  (NUM_TABLES),
    .ROWS_PER_WAY(ROWS_PER_WAY)
) u_write_forward_checker (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .hash_tbl_meta_s19    (hash_tbl_meta_s19),
    .hash_tbl_row_s19     (hash_tbl_row_s19),
    .eng_tbl_wr           (eng_tbl_wr),
    .eng_tbl_sync_bits    (eng_tbl_sync_bits),
    .fwd_tbl_entry_s20    (fwd_tbl_entry_s20),
    .fwd_tbl_sync_bits_s20(fwd_tbl_sync_bits_s20)
);
