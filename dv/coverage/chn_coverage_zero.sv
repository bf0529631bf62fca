// Toggle counts of the coverage-toggle build start at the first release of the top's reset.
module chn_coverage_zero (
    input logic clk,
    input logic rst_n
);

  import "DPI-C" function void chn_coverage_zero_counts();

  logic reset_seen = 1'b0;
  logic counts_zeroed = 1'b0;

  // The release is taken from an edge event and not from wait (rst_n), because a wait on rst_n
  // here kept the top's asynchronous reset from reaching the units in this build. The reset
  // must first be seen low at a clock edge, since the testbench's rst_n = 1 at time zero can
  // look like a rise.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(posedge rst_n) begin
    if (reset_seen && !counts_zeroed) begin
      chn_coverage_zero_counts();
      counts_zeroed <= 1'b1;
    end
  end

endmodule

bind chn_acl_top chn_coverage_zero u_coverage_zero (
    .clk  (clk),
    .rst_n(rst_n)
);
