// Assertions bound into every FIFO.
module chn_fifo_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
    parameter bit NO_FULL_PUSH = 1'b0,  // a push while full is an error, not a drop
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] pop_data,
    input logic               empty,
    input logic               full,
    input logic [LEVEL_W-1:0] level,
    input logic [  PTR_W-1:0] write_ptr_q,
    input logic [  PTR_W-1:0] read_ptr_q
);

  // ---------------------------------------------------------------------------
  // SHADOW QUEUE
  // ---------------------------------------------------------------------------
  // A push is taken below DEPTH words and a pop above zero.
  logic [  DEPTH-1:0][WIDTH-1:0] model_word_q;
  logic [  PTR_W-1:0]            model_head_q;
  logic [  PTR_W-1:0]            model_tail_q;
  logic [LEVEL_W-1:0]            model_level_q;
  logic                          model_push;
  logic                          model_pop;
  logic [    PTR_W:0]            write_sum;
  logic [  PTR_W-1:0]            write_expected;

  assign model_push = push && model_level_q != LEVEL_W'(DEPTH);
  assign model_pop  = pop && model_level_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_level_q <= '0;
    end else begin
      if (model_push) begin
        model_tail_q <= (32'(model_tail_q) == DEPTH - 1) ? '0 : model_tail_q + 1'b1;
      end
      if (model_pop) begin
        model_head_q <= (32'(model_head_q) == DEPTH - 1) ? '0 : model_head_q + 1'b1;
      end
      model_level_q <= model_level_q + LEVEL_W'(model_push) - LEVEL_W'(model_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (model_push) begin
      model_word_q[model_tail_q] <= push_data;
    end
  end

  assign write_sum = (PTR_W + 1)'(read_ptr_q) + (PTR_W + 1)'(level);
  assign write_expected = PTR_W'((32'(write_sum) >= DEPTH) ? 32'(write_sum) - DEPTH
      : 32'(write_sum));

  default clocking cb @(posedge clk);
  endclocking

  // The disable reads the asynchronous reset as data, which lint reports on
  // the reset net.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // LEVEL AND FLAGS
  // ---------------------------------------------------------------------------
  a_level :
  assert property (level == model_level_q);

  a_level_range :
  assert property (32'(level) <= DEPTH);

  a_full :
  assert property (full == (model_level_q == LEVEL_W'(DEPTH)));

  a_empty :
  assert property (empty == (model_level_q == '0));

  // ---------------------------------------------------------------------------
  // ORDER
  // ---------------------------------------------------------------------------
  a_order :
  assert property (model_pop |-> pop_data == model_word_q[model_head_q]);

  a_read_ptr_range :
  assert property (32'(read_ptr_q) < DEPTH);

  a_write_ptr :
  assert property (write_ptr_q == write_expected);

  if (NO_FULL_PUSH) begin : g_no_full_push
    a_no_full_push :
    assert property (!(push && full))
    else $error("push while full, word %h lost", push_data);
  end

  c_full_pop_push :
  cover property (full && pop && push);

endmodule

// The command FIFO refuses a push while full with SLVERR, so only the result
// and status FIFOs forbid it. The binds go to the parents because the
// parameter differs between instances.
bind chn_result chn_fifo_checker #(
    .WIDTH       (RESULT_W),
    .DEPTH       (QUEUE_DEPTH),
    .NO_FULL_PUSH(1'b1)
) u_queue_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (u_queue.push),
    .push_data  (u_queue.push_data),
    .pop        (u_queue.pop),
    .pop_data   (u_queue.pop_data),
    .empty      (u_queue.empty),
    .full       (u_queue.full),
    .level      (u_queue.level),
    .write_ptr_q(u_queue.write_ptr_q),
    .read_ptr_q (u_queue.read_ptr_q)
);

bind chn_csr chn_fifo_checker #(
    .WIDTH       (STS_W),
    .DEPTH       (STS_FIFO_DEPTH),
    .NO_FULL_PUSH(1'b1)
) u_sts_fifo_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (u_sts_fifo.push),
    .push_data  (u_sts_fifo.push_data),
    .pop        (u_sts_fifo.pop),
    .pop_data   (u_sts_fifo.pop_data),
    .empty      (u_sts_fifo.empty),
    .full       (u_sts_fifo.full),
    .level      (u_sts_fifo.level),
    .write_ptr_q(u_sts_fifo.write_ptr_q),
    .read_ptr_q (u_sts_fifo.read_ptr_q)
);

bind chn_csr chn_fifo_checker #(
    .WIDTH       (CMD_W),
    .DEPTH       (CMD_FIFO_DEPTH),
    .NO_FULL_PUSH(1'b0)
) u_cmd_fifo_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (u_cmd_fifo.push),
    .push_data  (u_cmd_fifo.push_data),
    .pop        (u_cmd_fifo.pop),
    .pop_data   (u_cmd_fifo.pop_data),
    .empty      (u_cmd_fifo.empty),
    .full       (u_cmd_fifo.full),
    .level      (u_cmd_fifo.level),
    .write_ptr_q(u_cmd_fifo.write_ptr_q),
    .read_ptr_q (u_cmd_fifo.read_ptr_q)
);
