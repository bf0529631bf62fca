interface chn_ext_if (
    input logic clk
);

  localparam int unsigned DATA_WIDTH = 1024;
  localparam int unsigned USER_WIDTH = 26;
  localparam int unsigned META_WIDTH = 6;
  localparam int unsigned KEY_WIDTH = 308;

  logic                  rst_n;
  logic                  valid;
  logic                  gen;
  logic [DATA_WIDTH-1:0] data;
  logic [USER_WIDTH-1:0] user;  // {in_port, pkt_len}
  logic [META_WIDTH-1:0] meta;  // {valid, probe, gen, exc_class}
  logic [KEY_WIDTH-1:0]  key;

endinterface
