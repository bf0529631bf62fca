// Synchronous FIFO with registered level, first word presented while not empty.
module chn_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic               full,
    output logic [LEVEL_W-1:0] level
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [  DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [  PTR_W-1:0]            write_ptr_q;
  logic [  PTR_W-1:0]            read_ptr_q;
  logic [LEVEL_W-1:0]            level_q;
  logic                          push_taken;
  logic                          pop_taken;

  assign push_taken = push && !full;
  assign pop_taken  = pop && !empty;

  // POINTERS AND LEVEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (push_taken) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_taken) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_taken != pop_taken) begin
        level_q <= push_taken ? level_q + 1'b1 : level_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push_taken) begin
      storage_q[write_ptr_q] <= push_data;
    end
  end

  assign pop_data = storage_q[read_ptr_q];
  assign empty = (level_q == '0);
  assign full = (level_q == LEVEL_W'(DEPTH));
  assign level = level_q;

endmodule
