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
  localparam int unsigned GROUP_BITS = ROW_BITS / 2;
  localparam int unsigned GROUP_SIZE = 1 << GROUP_BITS;
  localparam int unsigned NUM_GROUPS = ROWS_PER_WAY / GROUP_SIZE;
  localparam int unsigned GROUP_INDEX_W = $clog2(NUM_GROUPS);
  localparam int unsigned MEMBER_INDEX_W = (GROUP_BITS > 0) ? GROUP_BITS : 1;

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
  // Every entry write marks its row and a sync write clears it. A group bit
  // is set while any row of its group is dirty.
  logic [ROWS_PER_WAY-1:0]                 dirty_q;
  logic [ROWS_PER_WAY-1:0]                 dirty_d;
  logic [  NUM_GROUPS-1:0]                 group_dirty_q;
  logic [  NUM_GROUPS-1:0][GROUP_SIZE-1:0] dirty_groups;

  always_comb begin
    dirty_d = dirty_q;
    dirty_d[write_row] = !write_sync;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
      group_dirty_q <= '0;
    end else if (write_en) begin
      dirty_q <= dirty_d;
      for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
        group_dirty_q[group] <= |dirty_d[group*GROUP_SIZE+:GROUP_SIZE];
      end
    end
  end

  assign dirty_rows   = dirty_q;
  assign dirty_groups = dirty_q;

  // ---------------------------------------------------------------------------
  // SEARCH
  // ---------------------------------------------------------------------------
  // The lowest dirty group is registered, then the lowest row within it. The
  // result is current once the bitmap has been still for both stages.
  logic                      wrote_q;
  logic                      group_new_q;
  logic                      group_found_q;
  logic [ GROUP_INDEX_W-1:0] group_q;
  logic                      row_found_q;
  logic [         ROW_W-1:0] row_q;
  logic [MEMBER_INDEX_W-1:0] member;

  assign member = MEMBER_INDEX_W'(first_set(FIND_W'(dirty_groups[group_q])));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrote_q <= 1'b0;
      group_new_q <= 1'b0;
      group_found_q <= 1'b0;
      group_q <= '0;
      row_found_q <= 1'b0;
      row_q <= '0;
    end else begin
      wrote_q <= write_en;
      group_new_q <= wrote_q;
      if (wrote_q) begin
        group_found_q <= |group_dirty_q;
        group_q <= GROUP_INDEX_W'(first_set(FIND_W'(group_dirty_q)));
      end
      if (wrote_q || group_new_q) begin
        row_found_q <= group_found_q;
        row_q <= (ROW_W'(group_q) << GROUP_BITS) | ROW_W'(member);
      end
    end
  end

  assign search_ready = !write_en && !wrote_q && !group_new_q;
  assign search_found = row_found_q;
  assign search_row   = row_q;

endmodule
