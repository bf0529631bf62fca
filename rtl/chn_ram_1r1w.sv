// One-read one-write RAM with per-bit write mask.
module chn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ WIDTH-1:0] wr_mask
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

  // A read of the row written at the same edge returns undefined data in the
  // written bits of a macro. The tables forward such writes themselves.

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] storage_q [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        storage_q[wr_addr] <= (storage_q[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= storage_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int unsigned PAD_W = COLUMNS * MACRO_W;

    logic [MACRO_ADDR_W-1:0]            rd_row;
    logic [MACRO_ADDR_W-1:0]            wr_row;
    logic [       BANKS-1:0]            rd_bank_en;
    logic [       BANKS-1:0]            wr_bank_en;
    logic [       BANKS-1:0]            rd_bank_q;  // one-hot bank of the last read
    logic [       PAD_W-1:0]            wr_data_pad;
    logic [       PAD_W-1:0]            wr_mask_pad;
    logic [       BANKS-1:0][PAD_W-1:0] bank_rd_data;
    logic [       PAD_W-1:0]            selected_rd_data;

    // Address split
    // Depths below 128 use the low rows of the macro, deeper arrays stack
    // macros with the upper address bits as bank number.
    if (BANKS == 1) begin : g_one_bank
      assign rd_row = MACRO_ADDR_W'(rd_addr);
      assign wr_row = MACRO_ADDR_W'(wr_addr);
      assign rd_bank_en = rd_en;
      assign wr_bank_en = wr_en;
    end else begin : g_banks
      assign rd_row = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row = wr_addr[MACRO_ADDR_W-1:0];
      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_en
        assign rd_bank_en[bank] = rd_en && (rd_addr[ADDR_W-1:MACRO_ADDR_W] == bank);
        assign wr_bank_en[bank] = wr_en && (wr_addr[ADDR_W-1:MACRO_ADDR_W] == bank);
      end
    end

    assign wr_data_pad = PAD_W'(wr_data);
    assign wr_mask_pad = PAD_W'(wr_mask);

    // Macro array
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_bank_en[bank]),
            .raddr_in (rd_row),
            .rdata_out(bank_rd_data[bank][column*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (wr_bank_en[bank]),
            .waddr_in (wr_row),
            .wdata_in (wr_data_pad[column*MACRO_W+:MACRO_W]),
            .wmask_in (wr_mask_pad[column*MACRO_W+:MACRO_W])
        );
      end
    end

    // Read bank select
    // Banks not read in the last cycle hold undefined data, so they are
    // masked out rather than relied upon.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_bank_q <= rd_bank_en;
      end
    end

    always_comb begin
      selected_rd_data = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        selected_rd_data |= bank_rd_data[bank] & {PAD_W{rd_bank_q[bank]}};
      end
    end

    assign rd_data = selected_rd_data[WIDTH-1:0];
  end

endmodule
