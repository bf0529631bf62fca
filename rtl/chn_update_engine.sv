// Update engine: rule commands through probes, cuckoo kick paths and generation commits.
module chn_update_engine
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT,
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     init_done,
    // commands and statuses
    input  logic                                                     csr_eng_cmd_valid,
    output logic                                                     eng_csr_cmd_ready,
    input  chn_cmd_t                                                 csr_eng_cmd,
    output logic                                                     eng_csr_sts_valid,
    input  logic                                                     csr_eng_sts_ready,
    output chn_sts_t                                                 eng_csr_sts,
    input  logic           [    KICK_BOUND_W-1:0]                    csr_eng_kick_bound,
    // probes
    output logic                                                     eng_hash_probe_valid,
    input  logic                                                     hash_eng_probe_ready,
    output chn_probe_t                                               eng_hash_probe,
    output logic                                                     eng_adm_probe_waiting,
    input  logic                                                     probe_rsp_valid_s21,
    input  chn_probe_rsp_t [      NUM_TABLES-1:0]                    tbl_eng_rsp_s21,
    input  logic           [OVERFLOW_ENTRIES-1:0]                    ovf_eng_match_s21,
    input  logic           [OVERFLOW_ENTRIES-1:0][     NUM_GENS-1:0] ovf_eng_valid,
    // writes
    output chn_tbl_wr_t                                              eng_tbl_wr,
    output logic           [      NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] eng_tbl_sync_bits,
    output chn_ovf_wr_t                                              eng_ovf_wr,
    // generation, descriptors and state
    output logic                                                     eng_gen,
    output chn_desc_t      [      NUM_TABLES-1:0]                    eng_tbl_desc,
    output chn_eng_state_e                                           eng_state
);

  localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY);
  localparam int unsigned PATH_INDEX_W = $clog2(KICK_BOUND_MAX);
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS_PER_ROW);
  localparam logic [15:0] LFSR_TAPS = 16'hB400;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;

  if (NUM_TABLES < 1 || NUM_TABLES > MAX_TABLES) begin : g_bad_tables
    $error("chn_update_engine: NUM_TABLES out of range");
  end
  if (ROWS_PER_WAY < 2 || ROWS_PER_WAY > MAX_ROWS_PER_WAY
      || (ROWS_PER_WAY & (ROWS_PER_WAY - 1)) != 0) begin : g_bad_rows
    $error("chn_update_engine: ROWS_PER_WAY must be a power of two up to 256");
  end
  if (OVERFLOW_ENTRIES < 2 || OVERFLOW_ENTRIES > MAX_OVERFLOW_ENTRIES) begin : g_bad_entries
    $error("chn_update_engine: OVERFLOW_ENTRIES out of range");
  end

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
  } eng_step_e;

  typedef struct packed {
    logic             way;
    logic [ROW_W-1:0] row;
    logic [1:0]       slot;
  } slot_loc_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [ROW_BITS-1:0] first_row(logic [ROWS_PER_WAY-1:0] vector);
    logic [ROW_BITS-1:0] index;
    index = '0;
    for (int row = ROWS_PER_WAY - 1; row >= 0; row--) begin
      if (vector[row]) begin
        index = ROW_BITS'(row);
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

  function automatic chn_probe_t row_probe(slot_loc_t loc);
    chn_probe_t probe;
    probe = '0;
    probe.row_mode = 1'b1;
    probe.row = loc.row;
    probe.readback_way = loc.way;
    probe.readback_slot = loc.slot;
    return probe;
  endfunction

  // whole entry with both generation bits
  function automatic chn_tbl_wr_t entry_write(logic [TABLE_W-1:0] table_id, slot_loc_t loc,
                                              chn_entry_t entry);
    chn_tbl_wr_t write;
    write = '0;
    write.en = 1'b1;
    write.table_id = table_id;
    write.way = loc.way;
    write.row = loc.row;
    write.slot = loc.slot;
    write.entry_en = 1'b1;
    write.valid_en = '1;
    write.entry = entry;
    return write;
  endfunction

  // shadow bit cleared, everything else kept
  function automatic chn_tbl_wr_t clear_write(logic [TABLE_W-1:0] table_id, slot_loc_t loc,
                                              logic shadow_gen);
    chn_tbl_wr_t write;
    write = '0;
    write.en = 1'b1;
    write.table_id = table_id;
    write.way = loc.way;
    write.row = loc.row;
    write.slot = loc.slot;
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

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  eng_step_e                     step_q;
  eng_step_e                     step_d;
  chn_cmd_t                      cmd_q;
  logic                          gen_q;
  chn_desc_t  [  NUM_TABLES-1:0] desc_q;
  logic       [            15:0] lfsr_q;
  logic       [KICK_BOUND_W-1:0] kick_bound_q;
  logic       [KICK_BOUND_W-1:0] kick_steps_q;
  logic       [     DRAIN_W-1:0] drain_count_q;

  // probe register
  logic                          probe_valid_q;
  chn_probe_t                    probe_q;

  // new rule, kick walk and path execution
  chn_entry_t                    new_entry_q;
  logic                          kick_way_q;  // way of the homeless entry
  slot_loc_t                     move_dest_q;
  logic       [PATH_INDEX_W-1:0] move_index_q;
  chn_sts_t                      sts_q;

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic                          shadow;
  logic                          is_table_insert;
  logic                          is_table_delete;
  logic                          is_ovf_insert;
  logic                          is_ovf_delete;
  logic                          is_set_tuple;
  logic                          is_commit;
  logic                          uses_table;
  logic                          table_ok;
  logic                          desc_ok;
  logic                          cmd_invalid;
  logic       [     TABLE_W-1:0] table_index;
  chn_desc_t                     table_desc;
  chn_desc_t                     probe_desc;
  chn_key_t                      masked_key;

  assign shadow = !gen_q;
  assign is_table_insert = cmd_q.opcode == OP_TABLE_INSERT;
  assign is_table_delete = cmd_q.opcode == OP_TABLE_DELETE;
  assign is_ovf_insert = cmd_q.opcode == OP_OVF_INSERT;
  assign is_ovf_delete = cmd_q.opcode == OP_OVF_DELETE;
  assign is_set_tuple = cmd_q.opcode == OP_SET_TUPLE;
  assign is_commit = cmd_q.opcode == OP_COMMIT;

  assign uses_table = is_table_insert || is_table_delete || is_set_tuple;
  assign table_ok = 32'(cmd_q.table_id) < NUM_TABLES;
  assign desc_ok = chn_desc_legal(cmd_q.desc);
  assign cmd_invalid = !(uses_table || is_ovf_insert || is_ovf_delete || is_commit)
      || (uses_table && !table_ok) || ((is_ovf_insert || is_ovf_delete || is_set_tuple) && !desc_ok);

  assign table_index = table_ok ? cmd_q.table_id : '0;
  assign table_desc = desc_q[table_index];
  assign probe_desc = (is_table_insert || is_table_delete) ? table_desc : cmd_q.desc;
  assign masked_key = cmd_q.key & chn_desc_mask(probe_desc);

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  logic       [        NUM_WAYS-1:0][           ROW_W-1:0]               rsp_row;
  logic       [        NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0][NUM_GENS-1:0] rsp_valid;
  chn_entry_t                                                            rsp_readback;
  logic       [   SLOTS_PER_ROW-1:0]                                     slot_free;
  logic       [   SLOTS_PER_ROW-1:0]                                     slot_shadow_match;
  logic       [    SLOT_INDEX_W-1:0]                                     free_index;
  logic       [    SLOT_INDEX_W-1:0]                                     match_index;
  slot_loc_t                                                             free_loc;
  slot_loc_t                                                             match_loc;
  logic                                                                  match_active;
  logic       [     OVF_INDEX_W-1:0]                                     ovf_free_index;
  logic       [     OVF_INDEX_W-1:0]                                     ovf_match_index;
  logic                                                                  ovf_has_free;
  logic                                                                  ovf_has_match;
  logic                                                                  alt_way;
  logic       [SLOTS_PER_BUCKET-1:0]                                     alt_free;
  logic       [                 1:0]                                     alt_free_slot;
  slot_loc_t                                                             alt_loc;
  slot_loc_t                                                             victim_loc;

  chn_eng_response #(
      .NUM_TABLES      (NUM_TABLES),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_response (
      .clk                (clk),
      .gen                (gen_q),
      .table_id           (table_index),
      .probe_rsp_valid_s21(probe_rsp_valid_s21),
      .tbl_eng_rsp_s21    (tbl_eng_rsp_s21),
      .ovf_eng_match_s21  (ovf_eng_match_s21),
      .ovf_eng_valid      (ovf_eng_valid),
      .rsp_row            (rsp_row),
      .rsp_valid          (rsp_valid),
      .rsp_readback       (rsp_readback),
      .slot_free          (slot_free),
      .slot_shadow_match  (slot_shadow_match),
      .free_index         (free_index),
      .match_index        (match_index),
      .ovf_has_free       (ovf_has_free),
      .ovf_has_match      (ovf_has_match),
      .ovf_free_index     (ovf_free_index),
      .ovf_match_index    (ovf_match_index)
  );

  assign free_loc = '{way: free_index[2], row: rsp_row[free_index[2]], slot: free_index[1:0]};
  assign match_loc = '{
          way: match_index[2],
          row: rsp_row[match_index[2]],
          slot: match_index[1:0]
      };
  assign match_active = rsp_valid[match_index[2]][match_index[1:0]][gen_q];

  // The homeless entry may only go to its other way.
  assign alt_way = !kick_way_q;
  assign alt_free = slot_free[alt_way*SLOTS_PER_BUCKET+:SLOTS_PER_BUCKET];
  assign alt_free_slot = alt_free[0] ? 2'd0 : alt_free[1] ? 2'd1 : alt_free[2] ? 2'd2 : 2'd3;
  assign alt_loc = '{way: alt_way, row: rsp_row[alt_way], slot: alt_free_slot};

  // The victim sits at the readback location of the last probe.
  assign victim_loc = '{
          way: probe_q.readback_way,
          row: rsp_row[probe_q.readback_way],
          slot: probe_q.readback_slot
      };

  // ---------------------------------------------------------------------------
  // KICK PATH
  // ---------------------------------------------------------------------------
  logic                         path_clear;
  logic                         path_push;
  logic      [KICK_BOUND_W-1:0] path_length;
  logic                         path_query;
  logic                         victim_on_path_q;
  slot_loc_t                    path_read_loc;

  assign path_query = step_q == STEP_KICK_CHECK;

  chn_eng_kick_path u_kick_path (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (path_clear),
      .push       (path_push),
      .push_way   (victim_loc.way),
      .push_row   (victim_loc.row),
      .push_slot  (victim_loc.slot),
      .length     (path_length),
      .query_en   (path_query),
      .query_way  (victim_loc.way),
      .query_row  (victim_loc.row),
      .query_slot (victim_loc.slot),
      .query_hit_q(victim_on_path_q),
      .read_index (move_index_q),
      .read_way   (path_read_loc.way),
      .read_row   (path_read_loc.row),
      .read_slot  (path_read_loc.slot)
  );

  // ---------------------------------------------------------------------------
  // WRITE PORT, DIRTY ROWS AND OCCUPANCY
  // ---------------------------------------------------------------------------
  chn_tbl_wr_t                                                     tbl_wr_d;
  chn_ovf_wr_t                                                     ovf_wr_d;
  logic                                                            sync_load;
  logic        [  NUM_TABLES-1:0][SLOTS_PER_ROW-1:0][NUM_GENS-1:0] sync_valid_s21;
  logic        [ROWS_PER_WAY-1:0]                                  dirty_rows;
  logic        [  NUM_TABLES-1:0]                                  occupied;
  logic        [  MAX_TABLES-1:0]                                  occupied_padded;
  logic                                                            occ_fill;
  logic                                                            occ_free;

  assign sync_load = (step_q == STEP_SYNC_WAIT) && probe_rsp_valid_s21;
  assign occupied_padded = MAX_TABLES'(occupied);

  always_comb begin
    for (int unsigned table_id = 0; table_id < NUM_TABLES; table_id++) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_BUCKET; slot++) begin
          sync_valid_s21[table_id][way*SLOTS_PER_BUCKET+slot] =
              tbl_eng_rsp_s21[table_id].valid[way][slot];
        end
      end
    end
  end

  chn_eng_write_port #(
      .NUM_TABLES  (NUM_TABLES),
      .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_write_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .gen              (gen_q),
      .tbl_wr           (tbl_wr_d),
      .ovf_wr           (ovf_wr_d),
      .sync_load        (sync_load),
      .sync_row_s21     (tbl_eng_rsp_s21[0].row[0]),
      .sync_valid_s21   (sync_valid_s21),
      .eng_tbl_wr       (eng_tbl_wr),
      .eng_tbl_sync_bits(eng_tbl_sync_bits),
      .eng_ovf_wr       (eng_ovf_wr),
      .dirty_rows       (dirty_rows)
  );

  // A slot counts while either generation bit is set. A delete of a rule that
  // the active generation never had frees its slot at once, and every other
  // freed slot is found by the commit sync.
  chn_eng_occupancy #(
      .NUM_TABLES  (NUM_TABLES),
      .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_occupancy (
      .clk           (clk),
      .rst_n         (rst_n),
      .gen           (gen_q),
      .fill          (occ_fill),
      .free          (occ_free),
      .table_id      (cmd_q.table_id),
      .sync_load     (sync_load),
      .sync_valid_s21(sync_valid_s21),
      .occupied      (occupied)
  );

  // ---------------------------------------------------------------------------
  // SPILLED RULES
  // ---------------------------------------------------------------------------
  // A live overflow entry spilled from a table keeps that table's descriptor
  // fixed, so a later table delete still finds it.
  logic [OVERFLOW_ENTRIES-1:0]              spilled_q;
  logic [OVERFLOW_ENTRIES-1:0][TABLE_W-1:0] spill_table_q;
  logic [      MAX_TABLES-1:0]              spill_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spilled_q <= '0;
    end else if (ovf_wr_d.en && ovf_wr_d.entry_en) begin
      for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
        if (ovf_wr_d.index == OVF_INDEX_W'(entry)) begin
          spilled_q[entry] <= step_q == STEP_SPILL;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ovf_wr_d.en && ovf_wr_d.entry_en) begin
      for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
        if (ovf_wr_d.index == OVF_INDEX_W'(entry)) begin
          spill_table_q[entry] <= table_index;
        end
      end
    end
  end

  always_comb begin
    spill_held = '0;
    for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
      if (spilled_q[entry] && ovf_eng_valid[entry] != '0) begin
        spill_held[spill_table_q[entry]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic                          cmd_accept;
  logic                          probe_accept;
  logic                          probe_load;
  chn_probe_t                    probe_d;
  logic                          sts_load;
  chn_sts_t                      sts_d;
  logic                          gen_flip;
  logic                          desc_load;
  logic                          new_entry_load;
  logic                          lfsr_step;
  logic                          kick_way_load;
  logic                          move_dest_load;
  slot_loc_t                     move_dest_d;
  logic                          move_index_load;
  logic       [PATH_INDEX_W-1:0] move_index_d;

  assign cmd_accept   = csr_eng_cmd_valid && eng_csr_cmd_ready;
  assign probe_accept = probe_valid_q && hash_eng_probe_ready;

  always_comb begin
    step_d = step_q;
    probe_load = 1'b0;
    probe_d = probe_q;
    tbl_wr_d = '0;
    ovf_wr_d = '0;
    sts_load = 1'b0;
    sts_d = '0;
    sts_d.tag = cmd_q.tag;
    sts_d.table_id = uses_table ? cmd_q.table_id : '0;
    sts_d.code = STS_OK;
    occ_fill = 1'b0;
    occ_free = 1'b0;
    gen_flip = 1'b0;
    desc_load = 1'b0;
    new_entry_load = 1'b0;
    lfsr_step = 1'b0;
    path_clear = 1'b0;
    path_push = 1'b0;
    kick_way_load = 1'b0;
    move_dest_load = 1'b0;
    move_dest_d = path_read_loc;
    move_index_load = 1'b0;
    move_index_d = move_index_q - 1'b1;

    unique case (step_q)
      STEP_INIT: begin
        if (init_done) begin
          step_d = STEP_IDLE;
        end
      end

      STEP_IDLE: begin
        if (cmd_accept) begin
          step_d = STEP_DECODE;
        end
      end

      STEP_DECODE: begin
        new_entry_load = 1'b1;
        path_clear = 1'b1;
        sts_load = 1'b1;
        if (cmd_invalid) begin
          sts_d.code = STS_INVALID;
          step_d = STEP_STATUS;
        end else if (is_set_tuple) begin
          if (occupied_padded[table_index] || spill_held[table_index]) begin
            sts_d.code = STS_INVALID;
          end else begin
            desc_load = 1'b1;
          end
          step_d = STEP_STATUS;
        end else if (is_commit) begin
          gen_flip = 1'b1;
          step_d   = STEP_DRAIN;
        end else begin
          // the first victim of a kick walk is chosen before the probe
          probe_load = 1'b1;
          probe_d = key_probe(masked_key, probe_desc, lfsr_q[0], lfsr_q[2:1]);
          lfsr_step = is_table_insert;
          step_d = STEP_PROBE;
        end
      end

      STEP_PROBE: begin
        if (probe_rsp_valid_s21) begin
          step_d = STEP_DECIDE;
        end
      end

      STEP_DECIDE: begin
        sts_load = 1'b1;
        step_d   = STEP_WRITE;
        if (is_table_insert) begin
          if (|slot_shadow_match || ovf_has_match) begin
            sts_d.code = STS_DUPLICATE;
            step_d = STEP_STATUS;
          end else if (|slot_free) begin
            tbl_wr_d   = entry_write(cmd_q.table_id, free_loc, new_entry_q);
            occ_fill   = 1'b1;
            sts_d.way  = free_loc.way;
            sts_d.row  = free_loc.row;
            sts_d.slot = free_loc.slot;
          end else if (kick_bound_q != '0) begin
            path_push = 1'b1;
            kick_way_load = 1'b1;
            probe_load = 1'b1;
            probe_d = key_probe(rsp_readback.key, table_desc, !victim_loc.way, lfsr_q[2:1]);
            lfsr_step = 1'b1;
            step_d = STEP_KICK_PROBE;
          end else begin
            step_d = STEP_SPILL;
          end
        end else if (is_table_delete && |slot_shadow_match) begin
          tbl_wr_d   = clear_write(cmd_q.table_id, match_loc, shadow);
          occ_free   = !match_active;
          sts_d.way  = match_loc.way;
          sts_d.row  = match_loc.row;
          sts_d.slot = match_loc.slot;
        end else if (is_ovf_insert) begin
          if (ovf_has_match) begin
            sts_d.code = STS_DUPLICATE;
            step_d = STEP_STATUS;
          end else if (ovf_has_free) begin
            ovf_wr_d = ovf_entry_write(ovf_free_index, cmd_q.desc, new_entry_q);
            sts_d.overflow = 1'b1;
            sts_d.row = ROW_W'(ovf_free_index);
          end else begin
            sts_d.code = STS_FULL;
            step_d = STEP_STATUS;
          end
        end else begin
          // table delete without a table match, or overflow delete
          if (ovf_has_match) begin
            ovf_wr_d = ovf_clear_write(ovf_match_index, shadow);
            sts_d.overflow = 1'b1;
            sts_d.row = ROW_W'(ovf_match_index);
          end else begin
            sts_d.code = STS_ABSENT;
            step_d = STEP_STATUS;
          end
        end
      end

      STEP_KICK_PROBE: begin
        if (probe_rsp_valid_s21) begin
          step_d = STEP_KICK_CHECK;
        end
      end

      // path membership of the victim is registered in this step
      STEP_KICK_CHECK: begin
        step_d = STEP_KICK_DECIDE;
      end

      STEP_KICK_DECIDE: begin
        if (|alt_free) begin
          move_dest_load = 1'b1;
          move_dest_d = alt_loc;
          move_index_load = 1'b1;
          move_index_d = PATH_INDEX_W'(path_length - 1'b1);
          step_d = STEP_MOVE_ISSUE;
        end else if (kick_steps_q >= kick_bound_q) begin
          step_d = STEP_SPILL;
        end else if (!victim_on_path_q) begin
          path_push = 1'b1;
          kick_way_load = 1'b1;
          probe_load = 1'b1;
          probe_d = key_probe(rsp_readback.key, table_desc, !victim_loc.way, lfsr_q[2:1]);
          lfsr_step = 1'b1;
          step_d = STEP_KICK_PROBE;
        end else begin
          // A victim already on the path spends the step, and the same key is
          // probed again with a new victim.
          probe_load = 1'b1;
          probe_d = key_probe(probe_q.key, table_desc, alt_way, lfsr_q[2:1]);
          lfsr_step = 1'b1;
          step_d = STEP_KICK_PROBE;
        end
      end

      // No path: the tables are unchanged and the rule goes to the overflow
      STEP_SPILL: begin
        sts_load = 1'b1;
        if (ovf_has_free) begin
          ovf_wr_d = ovf_entry_write(ovf_free_index, table_desc, new_entry_q);
          sts_d.code = STS_SPILLED;
          sts_d.overflow = 1'b1;
          sts_d.row = ROW_W'(ovf_free_index);
          step_d = STEP_WRITE;
        end else begin
          sts_d.code = STS_FULL;
          step_d = STEP_STATUS;
        end
      end

      // re-read the source of the next move by its row
      STEP_MOVE_ISSUE: begin
        probe_load = 1'b1;
        probe_d = row_probe(path_read_loc);
        step_d = STEP_MOVE_READ;
      end

      STEP_MOVE_READ: begin
        if (probe_rsp_valid_s21) begin
          step_d = STEP_MOVE_WRITE;
        end
      end

      // The copy keeps both generation bits. Its old slot is overwritten only
      // after the next probe, so a lookup always finds the rule.
      STEP_MOVE_WRITE: begin
        tbl_wr_d = entry_write(cmd_q.table_id, move_dest_q, rsp_readback);
        move_dest_load = 1'b1;
        move_dest_d = path_read_loc;
        if (move_index_q != '0) begin
          move_index_load = 1'b1;
          step_d = STEP_MOVE_ISSUE;
        end else begin
          step_d = STEP_MOVE_LAST;
        end
      end

      // new rule into the first path slot, a cycle after its copy
      STEP_MOVE_LAST: begin
        tbl_wr_d = entry_write(cmd_q.table_id, move_dest_q, new_entry_q);
        occ_fill = 1'b1;
        sts_load = 1'b1;
        sts_d.way = move_dest_q.way;
        sts_d.row = move_dest_q.row;
        sts_d.slot = move_dest_q.slot;
        step_d = STEP_WRITE;
      end

      STEP_WRITE: begin
        step_d = STEP_STATUS;
      end

      // The drain always runs, and the overflow sync is the first write after it.
      STEP_DRAIN: begin
        if (drain_count_q == DRAIN_W'(DRAIN_CYCLES - 1)) begin
          ovf_wr_d = '0;
          ovf_wr_d.en = 1'b1;
          ovf_wr_d.sync = 1'b1;
          ovf_wr_d.valid_en[shadow] = 1'b1;
          step_d = STEP_SYNC;
        end
      end

      // One dirty row at a time. The row's bit clears with its write, before
      // the next search.
      STEP_SYNC: begin
        if (!eng_tbl_wr.en) begin
          if (|dirty_rows) begin
            probe_load = 1'b1;
            probe_d = row_probe('{way: 1'b0, row: ROW_W'(first_row(dirty_rows)), slot: 2'd0});
            step_d = STEP_SYNC_WAIT;
          end else begin
            sts_load = 1'b1;
            step_d   = STEP_STATUS;
          end
        end
      end

      STEP_SYNC_WAIT: begin
        if (probe_rsp_valid_s21) begin
          step_d = STEP_SYNC;
        end
      end

      STEP_STATUS: begin
        if (csr_eng_sts_ready) begin
          step_d = STEP_IDLE;
        end
      end

      default: begin
        step_d = STEP_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // STATE AND COMMAND
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_INIT;
    end else begin
      step_q <= step_d;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      cmd_q <= csr_eng_cmd;
    end
  end

  always_ff @(posedge clk) begin
    if (new_entry_load) begin
      new_entry_q.key <= masked_key;
      new_entry_q.prio <= cmd_q.prio;
      new_entry_q.rule <= cmd_q.rule;
      new_entry_q.valid[shadow] <= 1'b1;
      new_entry_q.valid[gen_q] <= 1'b0;
    end
  end

  // PATH POSITION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kick_way_q   <= 1'b0;
      move_dest_q  <= '0;
      move_index_q <= '0;
    end else begin
      if (kick_way_load) begin
        kick_way_q <= victim_loc.way;
      end
      if (move_dest_load) begin
        move_dest_q <= move_dest_d;
      end
      if (move_index_load) begin
        move_index_q <= move_index_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GENERATION, DESCRIPTORS AND KICK WALK
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= 1'b0;
      desc_q <= '0;
      lfsr_q <= LFSR_SEED;
      kick_bound_q <= '0;
      kick_steps_q <= '0;
      drain_count_q <= '0;
    end else begin
      if (gen_flip) begin
        gen_q <= !gen_q;
      end
      if (desc_load) begin
        desc_q[table_index] <= cmd_q.desc;
      end
      if (lfsr_step) begin
        lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LFSR_TAPS : '0);
      end

      // The bound is sampled as each command starts; every victim choice is a step.
      if (step_q == STEP_DECODE) begin
        kick_bound_q <= (csr_eng_kick_bound > KICK_BOUND_W'(KICK_BOUND_MAX)) ?
            KICK_BOUND_W'(KICK_BOUND_MAX) : csr_eng_kick_bound;
        kick_steps_q <= '0;
      end else if (lfsr_step) begin
        kick_steps_q <= kick_steps_q + 1'b1;
      end

      if (step_q == STEP_DRAIN) begin
        drain_count_q <= drain_count_q + 1'b1;
      end else begin
        drain_count_q <= '0;
      end
    end
  end

  assign eng_gen = gen_q;
  assign eng_tbl_desc = desc_q;

  // ---------------------------------------------------------------------------
  // PROBE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_valid_q <= 1'b0;
    end else if (probe_load) begin
      probe_valid_q <= 1'b1;
    end else if (probe_accept) begin
      probe_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_load) begin
      probe_q <= probe_d;
    end
  end

  assign eng_hash_probe_valid = probe_valid_q;
  assign eng_hash_probe = probe_q;
  assign eng_adm_probe_waiting = probe_valid_q && !hash_eng_probe_ready;

  // ---------------------------------------------------------------------------
  // STATUS AND STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (sts_load) begin
      sts_q <= sts_d;
    end
  end

  assign eng_csr_cmd_ready = step_q == STEP_IDLE;
  assign eng_csr_sts_valid = step_q == STEP_STATUS;
  assign eng_csr_sts = sts_q;

  always_comb begin
    unique case (step_q)
      STEP_INIT: eng_state = ENG_INIT;
      STEP_IDLE: eng_state = ENG_IDLE;
      STEP_KICK_PROBE, STEP_KICK_CHECK, STEP_KICK_DECIDE: eng_state = ENG_KICK;
      STEP_MOVE_ISSUE, STEP_MOVE_READ, STEP_MOVE_WRITE, STEP_MOVE_LAST: eng_state = ENG_MOVE;
      STEP_SPILL, STEP_WRITE: eng_state = ENG_WRITE;
      STEP_DRAIN: eng_state = ENG_DRAIN;
      STEP_SYNC, STEP_SYNC_WAIT: eng_state = ENG_SYNC;
      STEP_STATUS: eng_state = ENG_STATUS;
      default: eng_state = ENG_PROBE;
    endcase
  end

endmodule
