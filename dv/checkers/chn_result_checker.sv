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
    input logic        [           2*NUM_EXC-1:0] csr_res_exc_action,
    input logic                                   m_res_tvalid,
    input logic                                   m_res_tready,
    input logic        [            RESULT_W-1:0] m_res_tdata,
    input logic                                   res_adm_credit_return,
    input logic                                   result_valid_s27,
    input chn_result_t                            result_s27,
    input logic                                   queue_push,
    input logic                                   queue_pop,
    input logic                                   queue_empty,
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

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty);

  a_queue_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_empty |-> m_res_tvalid);

  // ---------------------------------------------------------------------------
  // RESULT ORDER
  // ---------------------------------------------------------------------------
  // Every result formed at s27 leaves exactly once, in the order formed.
  localparam int unsigned HELD_W = $clog2(CREDIT_LIMIT + 1);
  localparam int unsigned SLOT_W = $clog2(CREDIT_LIMIT);

  logic [CREDIT_LIMIT-1:0][RESULT_W-1:0] formed_q;
  logic [      SLOT_W-1:0]               formed_head_q;
  logic [      SLOT_W-1:0]               formed_tail_q;
  logic [      HELD_W-1:0]               formed_count_q;
  logic                                  result_taken;

  assign result_taken = m_res_tvalid && m_res_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formed_head_q  <= '0;
      formed_tail_q  <= '0;
      formed_count_q <= '0;
    end else begin
      if (result_valid_s27) begin
        formed_tail_q <= (32'(formed_tail_q) == CREDIT_LIMIT - 1) ? '0 : formed_tail_q + 1'b1;
      end
      if (result_taken) begin
        formed_head_q <= (32'(formed_head_q) == CREDIT_LIMIT - 1) ? '0 : formed_head_q + 1'b1;
      end
      formed_count_q <= formed_count_q + HELD_W'(result_valid_s27) - HELD_W'(result_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid_s27) begin
      formed_q[formed_tail_q] <= result_s27;
    end
  end

  a_result_formed :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid |-> formed_count_q != '0);

  a_result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_taken |-> m_res_tdata == formed_q[formed_head_q]);

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(formed_count_q) == 32'(queue_level) + 32'(m_res_tvalid));

  // ---------------------------------------------------------------------------
  // EXPECTED RESULT WORD
  // ---------------------------------------------------------------------------
  // Built at s26 by the field positions of the Result word section and queued
  // until its handshake.
  localparam int unsigned EXPECTED_SLOTS = 32;
  localparam int unsigned EXPECTED_PTR_W = $clog2(EXPECTED_SLOTS);

  if (EXPECTED_SLOTS <= CREDIT_LIMIT) begin : g_bad_slots
    $error("expected-word queue shallower than the credit limit");
  end

  function automatic logic [RESULT_W-1:0] expected_word(chn_meta_t meta, chn_winner_t winner,
                                                        logic [2*NUM_EXC-1:0] exc_action);
    logic [         1:0] action;
    logic [RESULT_W-1:0] word;
    action = (meta.exc_class == EXC_NONE) ? 2'd0 : exc_action[2*meta.exc_class+:2];
    word = '0;
    word[41:40] = action;
    word[39:37] = meta.exc_class;
    word[36] = meta.gen;
    if (action == 2'd0 && winner.hit) begin
      word[35] = 1'b1;
      word[34:30] = winner.source;
      word[29:14] = winner.prio;
      word[13:0] = winner.rule;
    end
    return word;
  endfunction

  logic [EXPECTED_SLOTS-1:0][RESULT_W-1:0] expected_q;
  logic [EXPECTED_PTR_W-1:0]               expected_head_q;
  logic [EXPECTED_PTR_W-1:0]               expected_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_head_q <= '0;
      expected_tail_q <= '0;
    end else begin
      if (rsv_res_meta_s26.valid) begin
        expected_tail_q <= expected_tail_q + 1'b1;
      end
      if (result_taken) begin
        expected_head_q <= expected_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsv_res_meta_s26.valid) begin
      expected_q[expected_tail_q] <=
          expected_word(rsv_res_meta_s26, rsv_res_winner_s26, csr_res_exc_action);
    end
  end

  a_result_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_taken |-> m_res_tdata == expected_q[expected_head_q])
  else $error("result word %h, expected %h", m_res_tdata, expected_q[expected_head_q]);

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
