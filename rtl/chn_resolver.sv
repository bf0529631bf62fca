// Priority resolver: one winner from the table hits and the overflow hit.
module chn_resolver
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  chn_meta_t                    meta_s21,
    input  chn_hit_t    [NUM_TABLES-1:0] tbl_rsv_hit_s21,
    input  chn_hit_t                     ovf_rsv_hit_s21,
    output chn_meta_t                    rsv_res_meta_s26,
    output chn_winner_t                  rsv_res_winner_s26
);

  // One compare level a stage. Unused leaves are constant misses and are
  // removed by synthesis, so every table count uses the same tree.
  localparam int unsigned LEVELS = RESOLVE_LAT;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned SOURCES = NUM_TABLES + 1;

  if (NUM_TABLES < 1 || NUM_TABLES > MAX_TABLES || SOURCES > LEAVES) begin : g_bad_tables
    $error("NUM_TABLES out of range");
  end

  // ---------------------------------------------------------------------------
  // METADATA
  // ---------------------------------------------------------------------------
  chn_meta_t [LEVELS-1:0] meta_q;  // s22 .. s26
  logic      [LEVELS-1:0] slot_header;  // s21 .. s25

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else begin
      meta_q[0] <= meta_s21;
      for (int unsigned stage = 1; stage < LEVELS; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Probe slots leave the winner flops alone, because the result unit drops
  // their winner.
  assign slot_header[0] = meta_s21.valid;

  for (genvar stage = 1; stage < LEVELS; stage++) begin : g_header
    assign slot_header[stage] = meta_q[stage-1].valid;
  end

  assign rsv_res_meta_s26 = meta_q[LEVELS-1];

  // ---------------------------------------------------------------------------
  // LEAVES
  // ---------------------------------------------------------------------------
  // Tables sit in source order and the overflow after them, so a full tie
  // goes to the lower table and the overflow loses to any table.
  chn_winner_t [LEAVES-1:0] leaf_s21;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < NUM_TABLES) begin : g_table
      logic hit;

      assign hit = meta_s21.valid && tbl_rsv_hit_s21[leaf].hit;
      assign leaf_s21[leaf].hit = hit;
      assign leaf_s21[leaf].prio = hit ? tbl_rsv_hit_s21[leaf].prio : '0;
      assign leaf_s21[leaf].rule = hit ? tbl_rsv_hit_s21[leaf].rule : '0;
      assign leaf_s21[leaf].source = hit ? MATCH_SRC_W'(leaf) : '0;
    end else if (leaf == NUM_TABLES) begin : g_overflow
      logic hit;

      assign hit = meta_s21.valid && ovf_rsv_hit_s21.hit;
      assign leaf_s21[leaf].hit = hit;
      assign leaf_s21[leaf].prio = hit ? ovf_rsv_hit_s21.prio : '0;
      assign leaf_s21[leaf].rule = hit ? ovf_rsv_hit_s21.rule : '0;
      assign leaf_s21[leaf].source = hit ? MATCH_SRC_OVERFLOW : '0;
    end else begin : g_unused
      assign leaf_s21[leaf] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // WINNER TREE
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> (level + 1);

    chn_winner_t [2*NODES-1:0] in_winner;
    chn_winner_t [  NODES-1:0] best_winner;
    chn_winner_t [  NODES-1:0] out_winner;

    if (level == 0) begin : g_leaves
      assign in_winner = leaf_s21;
    end else begin : g_inner
      assign in_winner = g_level[level-1].out_winner;
    end

    // higher priority wins, then the lower rule index; a full tie keeps the left one
    for (genvar node = 0; node < NODES; node++) begin : g_node
      chn_winner_t left;
      chn_winner_t right;
      logic        right_wins;

      assign left = in_winner[2*node];
      assign right = in_winner[2*node+1];
      assign right_wins = {right.hit, right.prio, ~right.rule} > {left.hit, left.prio, ~left.rule};
      assign best_winner[node] = right_wins ? right : left;
    end

    always_ff @(posedge clk) begin
      if (slot_header[level]) begin
        out_winner <= best_winner;
      end
    end
  end

  assign rsv_res_winner_s26 = g_level[LEVELS-1].out_winner[0];

endmodule
