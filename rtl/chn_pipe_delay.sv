// Fixed delay line for pipeline side information.
module chn_pipe_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] data_in,
    output logic [WIDTH-1:0] data_out
);

  logic [DEPTH-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= data_in;
      for (int unsigned stage = 1; stage < DEPTH; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign data_out = stage_q[DEPTH-1];

endmodule
