interface chn_tb_if
  import chn_tb_defs_pkg::*;
(
    input logic clk
);

  logic rst_n;
  longint unsigned cycle = 0;  // posedges since time zero

  // HEADER STREAM
  logic                  s_hdr_tvalid;
  logic                  s_hdr_tready;
  logic [HDR_DATA_W-1:0] s_hdr_tdata;
  logic [HDR_USER_W-1:0] s_hdr_tuser;

  // RESULT STREAM
  logic                  m_res_tvalid;
  logic                  m_res_tready;
  logic [  RESULT_W-1:0] m_res_tdata;

  // CONTROL
  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [CSR_ADDR_W-1:0] s_axil_awaddr;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [CSR_DATA_W-1:0] s_axil_wdata;
  logic [           3:0] s_axil_wstrb;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [CSR_ADDR_W-1:0] s_axil_araddr;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;
  logic [CSR_DATA_W-1:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  irq;

endinterface
