// Result formatting, in-order result queue and the result stream master.
module chn_result
  import chn_acl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // probe flag
    input  chn_meta_t                   rsv_res_meta_s26,
    /* verilator lint_on UNUSEDSIGNAL */
    input  chn_winner_t                 rsv_res_winner_s26,
    input  logic        [2*NUM_EXC-1:0] csr_res_exc_action,
    output logic                        m_res_tvalid,
    input  logic                        m_res_tready,
    output logic        [ RESULT_W-1:0] m_res_tdata,
    output logic                        res_adm_credit_return
);

  // The output register is the last queue entry, so the FIFO holds one less.
  localparam int unsigned QUEUE_DEPTH = CREDIT_LIMIT - 1;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ACTION_INDEX_W = $clog2(ACTION_W * NUM_EXC);

  // ---------------------------------------------------------------------------
  // EXCEPTION OVERRIDE AND FORMAT
  // ---------------------------------------------------------------------------
  logic        [ACTION_INDEX_W-1:0] action_index_s26;
  chn_action_e                      action_s26;
  chn_result_t                      result_s26;
  chn_result_t                      result_s27;
  logic                             result_valid_s27;

  assign action_index_s26 = ACTION_INDEX_W'(ACTION_W * rsv_res_meta_s26.exc_class);

  always_comb begin
    action_s26 = ACT_CLASSIFY;
    if (rsv_res_meta_s26.exc_class != EXC_NONE) begin
      action_s26 = chn_action_e'(csr_res_exc_action[action_index_s26+:ACTION_W]);
    end

    result_s26 = '0;
    result_s26.action = action_s26;
    result_s26.exc_class = rsv_res_meta_s26.exc_class;
    result_s26.gen = rsv_res_meta_s26.gen;
    if (action_s26 == ACT_CLASSIFY) begin
      result_s26.hit = rsv_res_winner_s26.hit;
      result_s26.source = rsv_res_winner_s26.source;
      result_s26.prio = rsv_res_winner_s26.prio;
      result_s26.rule = rsv_res_winner_s26.rule;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s27 <= 1'b0;
    end else begin
      result_valid_s27 <= rsv_res_meta_s26.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsv_res_meta_s26.valid) begin
      result_s27 <= result_s26;
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT QUEUE
  // ---------------------------------------------------------------------------
  // A result goes straight to the output register when the FIFO is empty and
  // the register is free, so an idle queue costs no cycle.
  logic                     output_free;
  logic                     queue_push;
  logic                     queue_pop;
  logic                     queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic                     queue_full;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     RESULT_W-1:0] queue_data;

  assign output_free = !m_res_tvalid || m_res_tready;
  assign queue_pop   = output_free && !queue_empty;
  assign queue_push  = result_valid_s27 && !(output_free && queue_empty);

  chn_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(result_s27),
      .pop      (queue_pop),
      .pop_data (queue_data),
      .empty    (queue_empty),
      .full     (queue_full),
      .level    (queue_level)
  );

  // ---------------------------------------------------------------------------
  // STREAM OUTPUT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_res_tvalid <= 1'b0;
    end else if (output_free) begin
      m_res_tvalid <= !queue_empty || result_valid_s27;
    end
  end

  always_ff @(posedge clk) begin
    if (output_free && (!queue_empty || result_valid_s27)) begin
      m_res_tdata <= queue_empty ? result_s27 : queue_data;
    end
  end

  assign res_adm_credit_return = m_res_tvalid && m_res_tready;

endmodule
