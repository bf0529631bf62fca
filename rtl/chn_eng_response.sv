// Probe response capture for the command's table and the overflow, with free and match selection.
module chn_eng_response
  import chn_acl_pkg::*;
  import chn_eng_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT,
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT,
    localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS_PER_ROW)
) (
    input logic clk,
    input logic gen,
    input logic [TABLE_W-1:0] table_id,
    input logic probe_rsp_valid_s21,
    input chn_probe_rsp_t [NUM_TABLES-1:0] tbl_eng_rsp_s21,
    input logic [OVERFLOW_ENTRIES-1:0] ovf_eng_match_s21,
    input logic [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid,
    // captured table response, slot index = way * 4 + slot
    output logic [NUM_WAYS-1:0][ROW_W-1:0] rsp_row,
    output chn_entry_t rsp_readback,
    output logic [SLOTS_PER_ROW-1:0] slot_free,
    output logic [SLOTS_PER_ROW-1:0] slot_shadow_match,
    output chn_slot_loc_t free_loc,
    output chn_slot_loc_t match_loc,
    output logic match_active,
    // captured overflow response
    output logic ovf_has_free,
    output logic ovf_has_match,
    output logic [OVF_INDEX_W-1:0] ovf_free_index,
    output logic [OVF_INDEX_W-1:0] ovf_match_index
);

  // CAPTURE
  // Live overflow bits are taken with the response; no write is made while a probe is out. The
  // overflow vectors are reduced to a flag and an index before the capture register, because
  // the 64-entry reductions behind it set the engine's worst path in layout.
  chn_probe_rsp_t                        rsp_q;
  logic           [OVERFLOW_ENTRIES-1:0] ovf_shadow_match_s21;
  logic           [OVERFLOW_ENTRIES-1:0] ovf_free_s21;
  logic                                  ovf_has_free_q;
  logic                                  ovf_has_match_q;
  logic           [     OVF_INDEX_W-1:0] ovf_free_index_q;
  logic           [     OVF_INDEX_W-1:0] ovf_match_index_q;

  always_comb begin
    for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
      ovf_shadow_match_s21[entry] = ovf_eng_match_s21[entry] && ovf_eng_valid[entry][!gen];
      ovf_free_s21[entry] = ovf_eng_valid[entry] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_rsp_valid_s21) begin
      rsp_q             <= tbl_eng_rsp_s21[table_id];
      ovf_has_free_q    <= |ovf_free_s21;
      ovf_has_match_q   <= |ovf_shadow_match_s21;
      ovf_free_index_q  <= OVF_INDEX_W'(first_set(FIND_W'(ovf_free_s21)));
      ovf_match_index_q <= OVF_INDEX_W'(first_set(FIND_W'(ovf_shadow_match_s21)));
    end
  end

  assign rsp_row = rsp_q.row;
  assign rsp_readback = rsp_q.readback;

  // SELECTION
  logic [SLOT_INDEX_W-1:0] free_index;
  logic [SLOT_INDEX_W-1:0] match_index;

  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
        slot_free[way*SLOTS_PER_BUCKET+slot] = rsp_q.valid[way][slot] == '0;
        slot_shadow_match[way*SLOTS_PER_BUCKET+slot] = rsp_q.key_equal[way][slot]
            && rsp_q.valid[way][slot][!gen];
      end
    end
  end

  assign free_index = SLOT_INDEX_W'(first_set(FIND_W'(slot_free)));
  assign match_index = SLOT_INDEX_W'(first_set(FIND_W'(slot_shadow_match)));
  assign free_loc = '{way: free_index[2], row: rsp_q.row[free_index[2]], slot: free_index[1:0]};
  assign match_loc = '{
          way: match_index[2],
          row: rsp_q.row[match_index[2]],
          slot: match_index[1:0]
      };
  assign match_active = rsp_q.valid[match_index[2]][match_index[1:0]][gen];
  assign ovf_has_free = ovf_has_free_q;
  assign ovf_has_match = ovf_has_match_q;
  assign ovf_free_index = ovf_free_index_q;
  assign ovf_match_index = ovf_match_index_q;

endmodule
