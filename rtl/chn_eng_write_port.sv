// Engine write registers for the tables and the overflow.
module chn_eng_write_port
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          gen,
    // entry writes, presented in the next cycle
    input  chn_tbl_wr_t                                                   tbl_wr,
    input  chn_ovf_wr_t                                                   ovf_wr,
    // sync write built from a row probe response
    input  logic                                                          sync_load,
    input  logic        [     ROW_W-1:0]                                  sync_row,
    input  logic        [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0][NUM_GENS-1:0] sync_valid_s21,
    // to the tables and the overflow
    output chn_tbl_wr_t                                                   eng_tbl_wr,
    output logic        [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0]               eng_tbl_sync_bits,
    output chn_ovf_wr_t                                                   eng_ovf_wr
);

  logic                                                      tbl_en_q;
  logic                                                      ovf_en_q;
  chn_tbl_wr_t                                               tbl_wr_q;  // en field unused
  chn_ovf_wr_t                                               ovf_wr_q;  // en field unused
  logic        [          NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] sync_bits_q;
  logic        [MAX_OVERFLOW_ENTRIES-1:0]                    ovf_load_q;

  // ENABLES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_en_q   <= 1'b0;
      ovf_en_q   <= 1'b0;
      ovf_load_q <= '0;
    end else begin
      tbl_en_q <= tbl_wr.en || sync_load;
      ovf_en_q <= ovf_wr.en;
      ovf_load_q <= (ovf_wr.en && !ovf_wr.sync && ovf_wr.entry_en)
          ? MAX_OVERFLOW_ENTRIES'(1) << ovf_wr.index : '0;
    end
  end

  // PAYLOAD
  // A sync write copies the active bit of every slot into the shadow bit.
  always_ff @(posedge clk) begin
    if (sync_load) begin
      tbl_wr_q <= '0;
      tbl_wr_q.sync <= 1'b1;
      tbl_wr_q.row <= sync_row;
      tbl_wr_q.valid_en[!gen] <= 1'b1;
      for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_ROW; slot++) begin
          sync_bits_q[table_index][slot] <= sync_valid_s21[table_index][slot][gen];
        end
      end
    end else if (tbl_wr.en) begin
      tbl_wr_q <= tbl_wr;
    end
    // The mask and the entry load are decoded here, so that the write reaches
    // every overflow entry straight from flops.
    if (ovf_wr.en) begin
      ovf_wr_q      <= ovf_wr;
      ovf_wr_q.mask <= chn_desc_mask(ovf_wr.desc);
    end
  end

  always_comb begin
    eng_tbl_wr = tbl_wr_q;
    eng_tbl_wr.en = tbl_en_q;
    eng_ovf_wr = ovf_wr_q;
    eng_ovf_wr.en = ovf_en_q;
    eng_ovf_wr.entry_load = ovf_load_q;
  end

  assign eng_tbl_sync_bits = sync_bits_q;

endmodule
