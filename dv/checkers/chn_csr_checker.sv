// Assertions bound into the command and status unit.
module chn_csr_checker
  import chn_acl_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    s_axil_awready,
    input logic                                    s_axil_wready,
    input logic                                    s_axil_bvalid,
    input logic                                    s_axil_bready,
    input logic     [                         1:0] s_axil_bresp,
    input logic                                    s_axil_arready,
    input logic                                    s_axil_rvalid,
    input logic                                    s_axil_rready,
    input logic     [              CSR_DATA_W-1:0] s_axil_rdata,
    input logic     [                         1:0] s_axil_rresp,
    input logic                                    csr_eng_cmd_valid,
    input logic                                    eng_csr_cmd_ready,
    input logic                                    eng_csr_sts_valid,
    input logic                                    csr_eng_sts_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input chn_sts_t                                eng_csr_sts,        // code only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    irq,
    input logic                                    write_push,
    input logic                                    cmd_push,
    input logic                                    cmd_pop,
    input logic                                    cmd_empty,
    input logic                                    cmd_full,
    input logic     [$clog2(CMD_FIFO_DEPTH+1)-1:0] cmd_level,
    input logic                                    sts_push,
    input logic                                    sts_pop,
    input logic                                    sts_empty,
    input logic                                    sts_full,
    input logic     [$clog2(STS_FIFO_DEPTH+1)-1:0] sts_level,
    input logic     [                 NUM_IRQ-1:0] irq_pending,
    input logic     [                 NUM_IRQ-1:0] irq_enable_q
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned CMD_LEVEL_W = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int unsigned STS_LEVEL_W = $clog2(STS_FIFO_DEPTH + 1);

  logic                   history_valid_q;  // one cycle out of reset
  logic [CMD_LEVEL_W-1:0] cmd_level_expected_q;
  logic [STS_LEVEL_W-1:0] sts_level_expected_q;
  logic                   write_resp_held_q;  // bvalid without bready last cycle
  logic [            1:0] write_resp_prev_q;
  logic                   read_resp_held_q;  // rvalid without rready last cycle
  logic [ CSR_DATA_W-1:0] read_data_prev_q;
  logic [            1:0] read_resp_prev_q;

  // ---------------------------------------------------------------------------
  // PREVIOUS CYCLE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= 1'b0;
      cmd_level_expected_q <= '0;
      sts_level_expected_q <= '0;
      write_resp_held_q <= 1'b0;
      read_resp_held_q <= 1'b0;
    end else begin
      history_valid_q <= 1'b1;
      cmd_level_expected_q <= cmd_level + CMD_LEVEL_W'(cmd_push) - CMD_LEVEL_W'(cmd_pop);
      sts_level_expected_q <= sts_level + STS_LEVEL_W'(sts_push) - STS_LEVEL_W'(sts_pop);
      write_resp_held_q <= s_axil_bvalid && !s_axil_bready;
      read_resp_held_q <= s_axil_rvalid && !s_axil_rready;
    end
  end

  always_ff @(posedge clk) begin
    write_resp_prev_q <= s_axil_bresp;
    read_data_prev_q  <= s_axil_rdata;
    read_resp_prev_q  <= s_axil_rresp;
  end

  // ---------------------------------------------------------------------------
  // AXI4-LITE HANDSHAKES
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_resp_held_q |-> s_axil_bvalid && s_axil_bresp == write_resp_prev_q);

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_resp_held_q |-> s_axil_rvalid && s_axil_rdata == read_data_prev_q
          && s_axil_rresp == read_resp_prev_q);

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR);

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  a_push_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push && cmd_full |=> s_axil_bvalid && s_axil_bresp == RESP_SLVERR);

  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push && !cmd_full |=> s_axil_bvalid && s_axil_bresp == RESP_OKAY);

  // ---------------------------------------------------------------------------
  // COMMAND FIFO
  // ---------------------------------------------------------------------------
  a_cmd_level :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cmd_level) <= CMD_FIFO_DEPTH);

  a_cmd_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> !cmd_full);

  a_cmd_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |-> !cmd_empty);

  a_cmd_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_valid_q |-> cmd_level == cmd_level_expected_q);

  a_cmd_valid :
  assert property (@(posedge clk) disable iff (!rst_n) csr_eng_cmd_valid == !cmd_empty);

  a_cmd_pop_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pop == (csr_eng_cmd_valid && eng_csr_cmd_ready));

  // ---------------------------------------------------------------------------
  // STATUS FIFO
  // ---------------------------------------------------------------------------
  a_sts_level :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sts_level) <= STS_FIFO_DEPTH);

  a_sts_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) sts_push |-> !sts_full);

  a_sts_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sts_pop |-> !sts_empty);

  a_sts_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_valid_q |-> sts_level == sts_level_expected_q);

  a_sts_ready :
  assert property (@(posedge clk) disable iff (!rst_n) csr_eng_sts_ready == !sts_full);

  a_sts_push_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push == (eng_csr_sts_valid && csr_eng_sts_ready));

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  a_status_available :
  assert property (@(posedge clk) disable iff (!rst_n) irq_pending[IRQ_STATUS] == !sts_empty);

  a_full_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push && eng_csr_sts.code == STS_FULL |=> irq_pending[IRQ_FULL]);

  a_invalid_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push && eng_csr_sts.code == STS_INVALID |=> irq_pending[IRQ_INVALID]);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_pending & irq_enable_q));

  c_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_push && cmd_full);

  c_pop_meets_push :
  cover property (@(posedge clk) disable iff (!rst_n) sts_pop && sts_push);

endmodule

bind chn_csr chn_csr_checker u_checker (.*);
