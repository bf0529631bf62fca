// Protocol assertions on the ports of the classifier top.
module chn_acl_top_port_checker #(
    parameter int unsigned ROWS_PER_WAY = 128,
    parameter int unsigned RESULT_W = 64,
    parameter int unsigned CSR_DATA_W = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_hdr_tready,
    input logic                  m_res_tvalid,
    input logic                  m_res_tready,
    input logic [  RESULT_W-1:0] m_res_tdata,
    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [           1:0] s_axil_bresp,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,
    input logic [CSR_DATA_W-1:0] s_axil_rdata,
    input logic [           1:0] s_axil_rresp
);

  localparam int unsigned OPEN_W = 4;
  localparam int unsigned RELEASE_W = $clog2(ROWS_PER_WAY + 1);

  // CYCLES SINCE RESET RELEASE
  logic [RELEASE_W-1:0] released_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_cycles <= '0;
    end else if (released_cycles < RELEASE_W'(ROWS_PER_WAY)) begin
      released_cycles <= released_cycles + 1'b1;
    end
  end

  // OPEN REQUESTS
  logic [OPEN_W-1:0] write_address_open;
  logic [OPEN_W-1:0] write_data_open;
  logic [OPEN_W-1:0] read_open;
  logic              write_address_take;
  logic              write_data_take;
  logic              write_response_take;
  logic              read_address_take;
  logic              read_data_take;

  assign write_address_take = s_axil_awvalid && s_axil_awready;
  assign write_data_take = s_axil_wvalid && s_axil_wready;
  assign write_response_take = s_axil_bvalid && s_axil_bready;
  assign read_address_take = s_axil_arvalid && s_axil_arready;
  assign read_data_take = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_open <= '0;
      write_data_open <= '0;
      read_open <= '0;
    end else begin
      write_address_open <= write_address_open + OPEN_W'(write_address_take) -
          OPEN_W'(write_response_take);
      write_data_open <= write_data_open + OPEN_W'(write_data_take) - OPEN_W'(write_response_take);
      read_open <= read_open + OPEN_W'(read_address_take) - OPEN_W'(read_data_take);
    end
  end

  // RESET
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_hdr_tready && !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready)
  else
    $error("a ready output is high in reset (s_hdr_tready %b, awready %b, wready %b, arready %b)",
           s_hdr_tready, s_axil_awready, s_axil_wready, s_axil_arready);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_res_tvalid && !s_axil_bvalid && !s_axil_rvalid)
  else
    $error("a valid output is high in reset (m_res_tvalid %b, bvalid %b, rvalid %b)", m_res_tvalid,
           s_axil_bvalid, s_axil_rvalid);

  a_header_ready_low_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   released_cycles < RELEASE_W'(ROWS_PER_WAY) |-> !s_hdr_tready)
  else $error("s_hdr_tready high before the table initialization can have ended");

  // RESULT STREAM
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_res_tvalid && !m_res_tready |=> m_res_tvalid && $stable(m_res_tdata))
  else $error("result dropped or changed while stalled");

  // AXI4-LITE RESPONSES
  a_write_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("write response dropped or changed while stalled");

  a_read_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) &&
                   $stable(s_axil_rresp))
  else $error("read response dropped or changed while stalled");

  a_write_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> write_address_open != 0 && write_data_open != 0)
  else $error("write response without an accepted address and data");

  a_read_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_open != 0)
  else $error("read response without an accepted address");

endmodule

bind chn_acl_top chn_acl_top_port_checker #(
    .ROWS_PER_WAY(ROWS_PER_WAY)
) u_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_hdr_tready(s_hdr_tready),
    .m_res_tvalid(m_res_tvalid),
    .m_res_tready(m_res_tready),
    .m_res_tdata(m_res_tdata),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp)
);
