// Assertions bound into the result unit.
// Disable terms sample the reset on the clock, and only some struct fields are checked.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module chn_result_checker
  import chn_acl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input chn_meta_t                              rsv_res_meta_s26,
    input chn_winner_t                            rsv_res_winner_s26,
    input logic                                   m_res_tvalid,
    input logic                                   m_res_tready,
    input logic        [            RESULT_W-1:0] m_res_tdata,
    input logic                                   res_adm_credit_return,
    input logic                                   queue_push,
    input logic                                   queue_full,
    input logic        [$clog2(CREDIT_LIMIT)-1:0] queue_level
);

  chn_result_t result;

  assign result = m_res_tdata;

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  a_header_or_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rsv_res_meta_s26.valid && rsv_res_meta_s26.probe));

  a_winner_miss_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_res_meta_s26.valid && !rsv_res_winner_s26.hit
      |-> rsv_res_winner_s26.prio == '0 && rsv_res_winner_s26.rule == '0
          && rsv_res_winner_s26.source == '0);

  // ---------------------------------------------------------------------------
  // RESULT QUEUE
  // ---------------------------------------------------------------------------
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push && queue_full));

  a_queue_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_level) + 32'(m_res_tvalid) <= CREDIT_LIMIT);

  // ---------------------------------------------------------------------------
  // RESULT STREAM
  // ---------------------------------------------------------------------------
  a_tvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m_res_tvalid);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_tvalid && !m_res_tready |=> m_res_tvalid);

  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid && !m_res_tready |=> $stable(
      m_res_tdata
  ));

  a_credit_per_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_adm_credit_return == (m_res_tvalid && m_res_tready));

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid |-> result.reserved == '0);

  a_result_miss_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_tvalid && !result.hit
      |-> result.source == '0 && result.prio == '0 && result.rule == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind chn_result chn_result_checker u_checker (.*);
