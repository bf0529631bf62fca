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
    input chn_meta_t                                        hash_ovf_meta_s17,
    input chn_ovf_wr_t                                      eng_ovf_wr,
    input chn_hit_t                                         ovf_rsv_hit_s21,
    input logic        [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid
);

  // ---------------------------------------------------------------------------
  // SLOT TRACKING
  // ---------------------------------------------------------------------------
  logic [OVF_LAT-1:0] header_q;  // s18 .. s21
  logic [OVF_LAT-1:0] probe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
      probe_q  <= '0;
    end else begin
      header_q <= {header_q[OVF_LAT-2:0], hash_ovf_meta_s17.valid};
      probe_q  <= {probe_q[OVF_LAT-2:0], hash_ovf_meta_s17.probe};
    end
  end

  // ---------------------------------------------------------------------------
  // INPUTS
  // ---------------------------------------------------------------------------
  a_header_or_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hash_ovf_meta_s17.valid && hash_ovf_meta_s17.probe));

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
      entry_write |-> eng_ovf_wr.mask == chn_desc_mask(eng_ovf_wr.desc)
          && (eng_ovf_wr.entry.key & eng_ovf_wr.mask) == eng_ovf_wr.entry.key);

  a_write_entry_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ovf_wr.entry_load == (entry_write ? MAX_OVERFLOW_ENTRIES'(1) << eng_ovf_wr.index : '0));

  // ---------------------------------------------------------------------------
  // BEST HIT
  // ---------------------------------------------------------------------------
  a_miss_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_q[OVF_LAT-1] && !ovf_rsv_hit_s21.hit
      |-> ovf_rsv_hit_s21.prio == '0 && ovf_rsv_hit_s21.rule == '0);

  a_probe_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) probe_q[OVF_LAT-1] |-> !ovf_rsv_hit_s21.hit);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind chn_overflow chn_overflow_checker #(.OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)) u_checker (.*);
