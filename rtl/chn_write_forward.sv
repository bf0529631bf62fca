// Registered copy of the engine's table write for reads of the row it lands in.
module chn_write_forward
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // engine write bus; the tables decode everything but the entry themselves
    /* verilator lint_off UNUSEDSIGNAL */
    input  chn_tbl_wr_t                                     eng_tbl_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] eng_tbl_sync_bits,
    // to the tables
    output chn_entry_t                                      fwd_tbl_entry_s20,
    output logic        [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] fwd_tbl_sync_bits_s20
);

  // ---------------------------------------------------------------------------
  // LANDING WRITE
  // ---------------------------------------------------------------------------
  // Each table registers the write before its RAMs, so a read at s19 meets
  // the write that was on the bus one cycle earlier.
  logic                                           write_en_q;
  chn_entry_t                                     write_entry_q;
  logic       [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] write_sync_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_en_q <= 1'b0;
    end else begin
      write_en_q <= eng_tbl_wr.en;
    end
  end

  always_ff @(posedge clk) begin
    if (eng_tbl_wr.en) begin
      write_entry_q     <= eng_tbl_wr.entry;
      write_sync_bits_q <= eng_tbl_sync_bits;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE COPY
  // ---------------------------------------------------------------------------
  // Every landing write is copied, and a table uses the copy only under its
  // own row-match flags, which are set at the same edge. The tables decode
  // the merge masks from their own write registers.
  always_ff @(posedge clk) begin
    if (write_en_q) begin
      fwd_tbl_entry_s20     <= write_entry_q;
      fwd_tbl_sync_bits_s20 <= write_sync_bits_q;
    end
  end

endmodule
