// Generation flip, commit drain and the dirty-row search of the commit sync.
module chn_eng_commit
  import chn_acl_pkg::*;
  import chn_eng_pkg::*;
#(
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT,
    localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // generation and drain
    input  logic                    gen_flip,
    input  logic                    drain,
    output logic                    gen,
    output logic                    drain_done,
    // table writes as they leave the engine
    input  logic                    write_en,
    input  logic                    write_sync,
    input  logic [    ROW_BITS-1:0] write_row,
    output logic [ROWS_PER_WAY-1:0] dirty_rows,
    // lowest dirty row
    output logic                    search_ready,
    output logic                    search_found,
    output logic [       ROW_W-1:0] search_row
);

  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // ---------------------------------------------------------------------------
  // GENERATION AND DRAIN
  // ---------------------------------------------------------------------------
  logic               gen_q;
  logic [DRAIN_W-1:0] drain_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= 1'b0;
      drain_count_q <= '0;
    end else begin
      if (gen_flip) begin
        gen_q <= !gen_q;
      end
      if (drain) begin
        drain_count_q <= drain_count_q + 1'b1;
      end else begin
        drain_count_q <= '0;
      end
    end
  end

  assign gen = gen_q;
  assign drain_done = drain_count_q == DRAIN_W'(DRAIN_CYCLES - 1);

  // ---------------------------------------------------------------------------
  // DIRTY ROWS
  // ---------------------------------------------------------------------------
  // Every entry write marks its row, and a sync write clears it.
  logic [ROWS_PER_WAY-1:0] dirty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else if (write_en) begin
      dirty_q[write_row] <= !write_sync;
    end
  end

  assign dirty_rows   = dirty_q;
  assign search_ready = !write_en;
  assign search_found = |dirty_q;
  assign search_row   = ROW_W'(first_set(FIND_W'(dirty_q)));

endmodule
