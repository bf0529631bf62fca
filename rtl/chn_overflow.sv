// Overflow array: flop-based ternary rules compared with every key, best hit by a pipelined tree.
module chn_overflow
  import chn_acl_pkg::*;
#(
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // exception class
    input  chn_meta_t                                        hash_ovf_meta_s16,
    /* verilator lint_on UNUSEDSIGNAL */
    input  chn_key_t                                         hash_ovf_key_s16,
    input  chn_desc_t                                        hash_ovf_desc_s16,
    /* verilator lint_off UNUSEDSIGNAL */  // entry_en, carried by entry_load
    input  chn_ovf_wr_t                                      eng_ovf_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    output chn_hit_t                                         ovf_rsv_hit_s21,
    output logic        [OVERFLOW_ENTRIES-1:0]               ovf_eng_match_s21,
    output logic        [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid
);

  // The compare takes s17, and the tree's levels are spread evenly over s18 to
  // s20, each stage ending in a register. At 64 entries that is two levels a
  // stage and the last register is the s21 output. A smaller array can finish
  // a stage early, and a tail register then carries its best hit to s21.
  localparam int unsigned TREE_STAGES = OVF_LAT - 1;
  localparam int unsigned LEVELS = $clog2(OVERFLOW_ENTRIES);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned LEVELS_PER_STAGE = (LEVELS + TREE_STAGES - 1) / TREE_STAGES;
  localparam int unsigned LEVEL_STAGES = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam int unsigned TAIL_STAGES = TREE_STAGES - LEVEL_STAGES;

  typedef struct packed {
    chn_key_t          value;  // masked key
    chn_key_t          mask;
    chn_desc_t         desc;
    logic [PRIO_W-1:0] prio;
    logic [RULE_W-1:0] rule;
  } ovf_rule_t;

  if (OVERFLOW_ENTRIES < 2 || OVERFLOW_ENTRIES > MAX_OVERFLOW_ENTRIES) begin : g_bad_entries
    $error("OVERFLOW_ENTRIES out of range");
  end

  // ---------------------------------------------------------------------------
  // S17 KEY REGISTERS
  // ---------------------------------------------------------------------------
  // Mask and hash sends its s16 mux output, and the array keeps its own s17
  // copy, so that one register bank does not drive both the H3 trees and the
  // compares of every entry across the block.
  logic      header_s17;
  logic      probe_s17;
  logic      gen_s17;
  chn_key_t  key_s17;
  chn_desc_t desc_s17;
  logic      load_s17;

  assign load_s17 = hash_ovf_meta_s16.valid || hash_ovf_meta_s16.probe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_s17 <= 1'b0;
      probe_s17  <= 1'b0;
      gen_s17    <= 1'b0;
    end else begin
      header_s17 <= hash_ovf_meta_s16.valid;
      probe_s17  <= hash_ovf_meta_s16.probe;
      gen_s17    <= hash_ovf_meta_s16.gen;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s17) begin
      key_s17  <= hash_ovf_key_s16;
      desc_s17 <= hash_ovf_desc_s16;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT CONTROL
  // ---------------------------------------------------------------------------
  logic                   slot_busy_s17;
  logic [TREE_STAGES-1:0] slot_header_q;  // s18 .. s20
  logic [TREE_STAGES-1:0] slot_probe_q;
  logic [TREE_STAGES-1:0] slot_busy_q;

  assign slot_busy_s17 = header_s17 || probe_s17;
  assign slot_busy_q   = slot_header_q | slot_probe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_header_q <= '0;
      slot_probe_q  <= '0;
    end else begin
      slot_header_q <= {slot_header_q[TREE_STAGES-2:0], header_s17};
      slot_probe_q  <= {slot_probe_q[TREE_STAGES-2:0], probe_s17};
    end
  end

  // ---------------------------------------------------------------------------
  // ENTRIES AND COMPARE
  // ---------------------------------------------------------------------------
  logic                            write_sync;
  logic     [OVERFLOW_ENTRIES-1:0] entry_hit_s17;
  logic     [OVERFLOW_ENTRIES-1:0] entry_match_s17;
  logic     [OVERFLOW_ENTRIES-1:0] entry_hit_s18;
  chn_hit_t [          LEAVES-1:0] leaf_s18;

  assign write_sync = eng_ovf_wr.en && eng_ovf_wr.sync;

  for (genvar entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin : g_entry
    ovf_rule_t                rule_q;
    logic      [NUM_GENS-1:0] valid_q;
    logic                     selected;
    logic                     key_equal_s17;

    assign selected = eng_ovf_wr.en && !eng_ovf_wr.sync && (int'(eng_ovf_wr.index) == entry);

    // The engine writes every key masked by the descriptor it sends, so the
    // value is stored as it comes.
    always_ff @(posedge clk) begin
      if (eng_ovf_wr.entry_load[entry]) begin
        rule_q.value <= eng_ovf_wr.entry.key;
        rule_q.mask  <= eng_ovf_wr.mask;
        rule_q.desc  <= eng_ovf_wr.desc;
        rule_q.prio  <= eng_ovf_wr.entry.prio;
        rule_q.rule  <= eng_ovf_wr.entry.rule;
      end
    end

    // generation bits, sync copies the other generation
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        for (int unsigned gen = 0; gen < NUM_GENS; gen++) begin
          if (selected && eng_ovf_wr.valid_en[gen]) begin
            valid_q[gen] <= eng_ovf_wr.entry.valid[gen];
          end else if (write_sync && eng_ovf_wr.valid_en[gen]) begin
            valid_q[gen] <= valid_q[NUM_GENS-1-gen];
          end
        end
      end
    end

    assign ovf_eng_valid[entry] = valid_q;

    // ternary compare
    assign key_equal_s17 = (key_s17 & rule_q.mask) == rule_q.value;
    assign entry_hit_s17[entry] = header_s17 && key_equal_s17 && valid_q[gen_s17];
    assign entry_match_s17[entry] = probe_s17 && key_equal_s17 && (rule_q.desc == desc_s17)
        && (valid_q != '0);

    // Priority and rule index are read a cycle after the compare. This is safe
    // because the engine rewrites an entry only while both its valid bits are clear.
    assign leaf_s18[entry].hit = entry_hit_s18[entry];
    assign leaf_s18[entry].prio = entry_hit_s18[entry] ? rule_q.prio : '0;
    assign leaf_s18[entry].rule = entry_hit_s18[entry] ? rule_q.rule : '0;
  end

  for (genvar leaf = OVERFLOW_ENTRIES; leaf < LEAVES; leaf++) begin : g_pad
    assign leaf_s18[leaf] = '0;
  end

  always_ff @(posedge clk) begin
    if (slot_busy_s17) begin
      entry_hit_s18 <= entry_hit_s17;
    end
  end

  // ---------------------------------------------------------------------------
  // PROBE MATCH VECTOR
  // ---------------------------------------------------------------------------
  logic [OVF_LAT-1:0][OVERFLOW_ENTRIES-1:0] match_q;  // s18 .. s21

  always_ff @(posedge clk) begin
    if (probe_s17) begin
      match_q[0] <= entry_match_s17;
    end
    for (int unsigned stage = 1; stage < OVF_LAT; stage++) begin
      if (slot_probe_q[stage-1]) begin
        match_q[stage] <= match_q[stage-1];
      end
    end
  end

  assign ovf_eng_match_s21 = match_q[OVF_LAT-1];

  // ---------------------------------------------------------------------------
  // BEST HIT TREE
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> (level + 1);

    chn_hit_t [2*NODES-1:0] in_hit;
    chn_hit_t [  NODES-1:0] best_hit;
    chn_hit_t [  NODES-1:0] out_hit;

    if (level == 0) begin : g_leaves
      assign in_hit = leaf_s18;
    end else begin : g_inner
      assign in_hit = g_level[level-1].out_hit;
    end

    // higher priority wins, then the lower rule index; a full tie keeps the lower entry
    for (genvar node = 0; node < NODES; node++) begin : g_node
      chn_hit_t left;
      chn_hit_t right;
      logic     right_wins;

      assign left = in_hit[2*node];
      assign right = in_hit[2*node+1];
      assign right_wins = {right.hit, right.prio, ~right.rule} > {left.hit, left.prio, ~left.rule};
      assign best_hit[node] = right_wins ? right : left;
    end

    if ((level + 1) % LEVELS_PER_STAGE != 0 && level + 1 < LEVELS) begin : g_comb
      assign out_hit = best_hit;
    end else begin : g_staged
      always_ff @(posedge clk) begin
        if (slot_busy_q[level/LEVELS_PER_STAGE]) begin
          out_hit <= best_hit;
        end
      end
    end
  end

  // delay to s21 when the tree is shorter than the stages
  chn_hit_t [TAIL_STAGES:0] tail_hit;

  assign tail_hit[0] = g_level[LEVELS-1].out_hit[0];

  for (genvar tail = 1; tail <= TAIL_STAGES; tail++) begin : g_tail
    always_ff @(posedge clk) begin
      if (slot_busy_q[LEVEL_STAGES+tail-1]) begin
        tail_hit[tail] <= tail_hit[tail-1];
      end
    end
  end

  assign ovf_rsv_hit_s21 = tail_hit[TAIL_STAGES];

endmodule
