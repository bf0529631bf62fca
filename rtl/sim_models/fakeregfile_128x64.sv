// Behavioural model of the ASAP7 fakeregfile_128x64 1R1W register file macro.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned ROWS = 128;
  localparam int unsigned BITS = 64;

  // Contents are left uninitialized on purpose, so a read before the first
  // write returns X in a four-state simulator.
  logic [BITS-1:0] storage[ROWS];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // Read data is defined only after an edge with ren_in high, otherwise it
  // goes to X. A read of the row written at the same edge (clocks tied)
  // returns X in the written bits, since the macro does not specify it.
  always_ff @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= 'x;
    end else if (wen_in && (waddr_in == raddr_in)) begin
      rdata_out <= (storage[raddr_in] & ~wmask_in) | ({BITS{1'bx}} & wmask_in);
    end else begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
