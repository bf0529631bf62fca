// Assertions bound into the overflow array.
// Disable terms sample the reset on the clock, and only some struct fields are checked.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module chn_overflow_checker
  import chn_acl_pkg::*;
#(
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input chn_meta_t                                        hash_ovf_meta_s16,
    input chn_ovf_wr_t                                      eng_ovf_wr,
    input chn_hit_t                                         ovf_rsv_hit_s21,
    input logic        [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid
);

  // ---------------------------------------------------------------------------
  // SLOT TRACKING
  // ---------------------------------------------------------------------------
  logic [OVF_LAT:0] header_q;  // s17 .. s21
  logic [OVF_LAT:0] probe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
      probe_q  <= '0;
    end else begin
      header_q <= {header_q[OVF_LAT-1:0], hash_ovf_meta_s16.valid};
      probe_q  <= {probe_q[OVF_LAT-1:0], hash_ovf_meta_s16.probe};
    end
  end

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  a_header_or_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hash_ovf_meta_s16.valid && hash_ovf_meta_s16.probe));

  a_sync_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ovf_wr.en && eng_ovf_wr.sync |-> !eng_ovf_wr.entry_en);

  a_sync_one_generation :
  assert property (@(posedge clk) disable iff (!rst_n) eng_ovf_wr.en && eng_ovf_wr.sync |-> $onehot(
      eng_ovf_wr.valid_en
  ));

  // The best-hit tree reads priority and rule index a cycle after the
  // compare, so rule fields must only change while the entry is free.
  a_rewrite_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ovf_wr.en && !eng_ovf_wr.sync && eng_ovf_wr.entry_en
      && 32'(eng_ovf_wr.index) < OVERFLOW_ENTRIES
      |-> ovf_eng_valid[eng_ovf_wr.index] == '0);

  // The entries take the key and the mask as they come, so every entry write
  // must carry a key masked by its own descriptor and load exactly its entry.
  logic entry_write;

  assign entry_write = eng_ovf_wr.en && !eng_ovf_wr.sync && eng_ovf_wr.entry_en;

  a_write_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_write |-> eng_ovf_wr.mask == chn_desc_mask(
      eng_ovf_wr.desc
  ) && (eng_ovf_wr.entry.key & eng_ovf_wr.mask) == eng_ovf_wr.entry.key);

  a_write_entry_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ovf_wr.entry_load == (entry_write ? MAX_OVERFLOW_ENTRIES'(1) << eng_ovf_wr.index : '0));

  // ---------------------------------------------------------------------------
  // BEST HIT
  // ---------------------------------------------------------------------------
  a_miss_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_q[OVF_LAT] && !ovf_rsv_hit_s21.hit
      |-> ovf_rsv_hit_s21.prio == '0 && ovf_rsv_hit_s21.rule == '0);

  a_probe_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) probe_q[OVF_LAT] |-> !ovf_rsv_hit_s21.hit);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind chn_overflow chn_overflow_checker #(.OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)) u_checker (.*);

// ---------------------------------------------------------------------------
// BEST HIT AND PROBE MATCH REFERENCE
// ---------------------------------------------------------------------------
// The stored rule fields are read by upward names into the generate blocks of
// chn_overflow, because their number follows OVERFLOW_ENTRIES.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module chn_overflow_hit_checker
  import chn_acl_pkg::*;
#(
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input chn_meta_t                                        hash_ovf_meta_s16,
    input chn_key_t                                         hash_ovf_key_s16,
    input chn_desc_t                                        hash_ovf_desc_s16,
    input chn_ovf_wr_t                                      eng_ovf_wr,
    input chn_hit_t                                         ovf_rsv_hit_s21,
    input logic        [OVERFLOW_ENTRIES-1:0]               ovf_eng_match_s21,
    input logic        [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid
);

  // stored entries
  chn_key_t  [OVERFLOW_ENTRIES-1:0]             entry_value;
  chn_key_t  [OVERFLOW_ENTRIES-1:0]             entry_mask;
  chn_desc_t [OVERFLOW_ENTRIES-1:0]             entry_desc;
  logic      [OVERFLOW_ENTRIES-1:0][PRIO_W-1:0] entry_prio;
  logic      [OVERFLOW_ENTRIES-1:0][RULE_W-1:0] entry_rule;

  for (genvar entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin : g_entry_fields
    assign entry_value[entry] = g_entry[entry].rule_q.value;
    assign entry_mask[entry]  = g_entry[entry].rule_q.mask;
    assign entry_desc[entry]  = g_entry[entry].rule_q.desc;
    assign entry_prio[entry]  = g_entry[entry].rule_q.prio;
    assign entry_rule[entry]  = g_entry[entry].rule_q.rule;
  end

  // The s17 slot is registered here from the s16 inputs in every cycle,
  // without the array's load enable, so the reference shares no register
  // with the compare it checks.
  chn_meta_t slot_meta_s17;
  chn_key_t  slot_key_s17;
  chn_desc_t slot_desc_s17;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_meta_s17 <= '0;
    end else begin
      slot_meta_s17 <= hash_ovf_meta_s16;
    end
  end

  always_ff @(posedge clk) begin
    slot_key_s17  <= hash_ovf_key_s16;
    slot_desc_s17 <= hash_ovf_desc_s16;
  end

  // s17 reference
  // Entries are visited in ascending order and replace the best only when
  // strictly better, so a full tie keeps the lower entry.
  chn_hit_t                        best_s17;
  logic     [OVERFLOW_ENTRIES-1:0] match_s17;

  always_comb begin
    logic key_equal;
    key_equal = 1'b0;
    best_s17  = '0;
    match_s17 = '0;
    if (slot_meta_s17.valid || slot_meta_s17.probe) begin
      for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
        key_equal = (slot_key_s17 & entry_mask[entry]) == entry_value[entry];
        if (slot_meta_s17.valid && key_equal && ovf_eng_valid[entry][slot_meta_s17.gen]
            && (!best_s17.hit || (entry_prio[entry] > best_s17.prio)
            || ((entry_prio[entry] == best_s17.prio) && (entry_rule[entry] < best_s17.rule))))
        begin
          best_s17 = '{hit: 1'b1, prio: entry_prio[entry], rule: entry_rule[entry]};
        end
        match_s17[entry] = slot_meta_s17.probe && key_equal
            && (entry_desc[entry] == slot_desc_s17) && (ovf_eng_valid[entry] != '0);
      end
    end
  end

  // delay to s21
  logic     [OVF_LAT-1:0]                       header_q;  // s18 .. s21
  logic     [OVF_LAT-1:0]                       probe_q;
  chn_hit_t [OVF_LAT-1:0]                       expected_hit_q;
  logic     [OVF_LAT-1:0][OVERFLOW_ENTRIES-1:0] expected_match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
      probe_q  <= '0;
    end else begin
      header_q <= {header_q[OVF_LAT-2:0], slot_meta_s17.valid};
      probe_q  <= {probe_q[OVF_LAT-2:0], slot_meta_s17.probe};
    end
  end

  always_ff @(posedge clk) begin
    expected_hit_q   <= {expected_hit_q[OVF_LAT-2:0], best_s17};
    expected_match_q <= {expected_match_q[OVF_LAT-2:0], match_s17};
  end

  a_best_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_q[OVF_LAT-1] |-> ovf_rsv_hit_s21 == expected_hit_q[OVF_LAT-1])
  else
    $error(
        "overflow hit %0d prio %0d rule %0d, expected %0d prio %0d rule %0d",
        ovf_rsv_hit_s21.hit,
        ovf_rsv_hit_s21.prio,
        ovf_rsv_hit_s21.rule,
        expected_hit_q[OVF_LAT-1].hit,
        expected_hit_q[OVF_LAT-1].prio,
        expected_hit_q[OVF_LAT-1].rule
    );

  a_probe_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_q[OVF_LAT-1] |-> ovf_eng_match_s21 == expected_match_q[OVF_LAT-1])
  else
    $error("overflow match vector %h, expected %h", ovf_eng_match_s21, expected_match_q[OVF_LAT-1]);

  // The RTL drops a write to an entry that does not exist, so such a write is
  // caught here rather than by a lost rule.
  a_write_index_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ovf_wr.en && !eng_ovf_wr.sync |-> 32'(eng_ovf_wr.index) < OVERFLOW_ENTRIES)
  else $error("overflow write to entry %0d of %0d", eng_ovf_wr.index, OVERFLOW_ENTRIES);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on DECLFILENAME */

bind chn_overflow chn_overflow_hit_checker #(
    .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
) u_hit_checker (.*);
