// Probe and write commands built by the update engine.
package chn_eng_pkg;

  import chn_acl_pkg::*;

  localparam int unsigned FIND_W = 256;  // widest vector searched
  localparam int unsigned FIND_INDEX_W = $clog2(FIND_W);
  localparam int unsigned PATH_INDEX_W = $clog2(KICK_BOUND_MAX);  // kick path position

  // Engine steps. The bound checker and the formal harness name them through this type.
  typedef enum logic [4:0] {
    STEP_INIT,
    STEP_IDLE,
    STEP_DECODE,
    STEP_PROBE,
    STEP_DECIDE,
    STEP_KICK_PROBE,
    STEP_KICK_CHECK,
    STEP_KICK_DECIDE,
    STEP_SPILL,
    STEP_MOVE_ISSUE,
    STEP_MOVE_READ,
    STEP_MOVE_WRITE,
    STEP_MOVE_LAST,
    STEP_WRITE,
    STEP_DRAIN,
    STEP_SYNC,
    STEP_SYNC_WAIT,
    STEP_STATUS
  } chn_eng_step_e;

  // lowest set bit, zero when none is set
  function automatic logic [FIND_INDEX_W-1:0] first_set(logic [FIND_W-1:0] vector);
    logic [FIND_INDEX_W-1:0] index;
    index = '0;
    for (int bit_index = FIND_W - 1; bit_index >= 0; bit_index--) begin
      if (vector[bit_index]) begin
        index = FIND_INDEX_W'(bit_index);
      end
    end
    return index;
  endfunction

  // key probe; every table reads back the slot at (way, slot) of the key's row
  function automatic chn_probe_t key_probe(chn_key_t key, chn_desc_t desc, logic way,
                                           logic [1:0] slot);
    chn_probe_t probe;
    probe = '0;
    probe.key = key;
    probe.desc = desc;
    probe.readback_way = way;
    probe.readback_slot = slot;
    return probe;
  endfunction

  function automatic chn_probe_t row_probe(chn_slot_loc_t loc);
    chn_probe_t probe;
    probe = '0;
    probe.row_mode = 1'b1;
    probe.row = loc.row;
    probe.readback_way = loc.way;
    probe.readback_slot = loc.slot;
    return probe;
  endfunction

  // one slot addressed, nothing written yet
  function automatic chn_tbl_wr_t slot_write(logic [TABLE_W-1:0] table_id, chn_slot_loc_t loc);
    chn_tbl_wr_t write;
    write = '0;
    write.en = 1'b1;
    write.table_id = table_id;
    write.way = loc.way;
    write.row = loc.row;
    write.slot = loc.slot;
    return write;
  endfunction

  // whole entry with both generation bits
  function automatic chn_tbl_wr_t entry_write(logic [TABLE_W-1:0] table_id, chn_slot_loc_t loc,
                                              chn_entry_t entry);
    chn_tbl_wr_t write;
    write = slot_write(table_id, loc);
    write.entry_en = 1'b1;
    write.valid_en = '1;
    write.entry = entry;
    return write;
  endfunction

  // shadow bit cleared, everything else kept
  function automatic chn_tbl_wr_t clear_write(logic [TABLE_W-1:0] table_id, chn_slot_loc_t loc,
                                              logic shadow_gen);
    chn_tbl_wr_t write;
    write = slot_write(table_id, loc);
    write.valid_en[shadow_gen] = 1'b1;
    return write;
  endfunction

  function automatic chn_ovf_wr_t ovf_entry_write(logic [OVF_INDEX_W-1:0] index, chn_desc_t desc,
                                                  chn_entry_t entry);
    chn_ovf_wr_t write;
    write = '0;
    write.en = 1'b1;
    write.index = index;
    write.entry_en = 1'b1;
    write.valid_en = '1;
    write.desc = desc;
    write.entry = entry;
    return write;
  endfunction

  function automatic chn_ovf_wr_t ovf_clear_write(logic [OVF_INDEX_W-1:0] index, logic shadow_gen);
    chn_ovf_wr_t write;
    write = '0;
    write.en = 1'b1;
    write.index = index;
    write.valid_en[shadow_gen] = 1'b1;
    return write;
  endfunction

endpackage
