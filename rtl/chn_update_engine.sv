// Update engine: rule commands through probes, cuckoo kick paths and generation commits.
module chn_update_engine
  import chn_acl_pkg::*;
  import chn_eng_pkg::*;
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
    output logic           [      NUM_TABLES-1:0][        OCC_W-1:0] eng_csr_occupancy,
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

  // ---------------------------------------------------------------------------
  // STEP AND PROBE REGISTERS
  // ---------------------------------------------------------------------------
  chn_eng_step_e               step_q;
  chn_eng_step_e               step_d;
  logic                        probe_valid_q;
  chn_probe_t                  probe_q;

  // ---------------------------------------------------------------------------
  // COMMAND, DECODE AND STATUS
  // ---------------------------------------------------------------------------
  logic                        cmd_accept;
  logic          [  TAG_W-1:0] cmd_tag;
  logic          [TABLE_W-1:0] cmd_table_id;
  chn_desc_t                   cmd_desc;
  logic                        gen;
  logic                        shadow;
  logic                        is_table_insert;
  logic                        is_table_delete;
  logic                        is_ovf_insert;
  logic                        is_set_tuple;
  logic                        is_commit;
  logic                        uses_table;
  logic                        cmd_invalid;
  logic          [TABLE_W-1:0] table_index;
  chn_desc_t                   table_desc;
  chn_desc_t                   probe_desc;
  chn_key_t                    masked_key;
  logic                        new_entry_load;
  chn_entry_t                  new_entry;
  logic                        desc_load;
  logic                        sts_load;
  chn_sts_t                    sts_d;

  assign cmd_accept = csr_eng_cmd_valid && eng_csr_cmd_ready;
  assign shadow = !gen;

  chn_eng_command #(
      .NUM_TABLES(NUM_TABLES)
  ) u_command (
      .clk            (clk),
      .rst_n          (rst_n),
      .gen            (gen),
      .cmd_accept     (cmd_accept),
      .csr_eng_cmd    (csr_eng_cmd),
      .cmd_tag        (cmd_tag),
      .cmd_table_id   (cmd_table_id),
      .cmd_desc       (cmd_desc),
      .is_table_insert(is_table_insert),
      .is_table_delete(is_table_delete),
      .is_ovf_insert  (is_ovf_insert),
      .is_set_tuple   (is_set_tuple),
      .is_commit      (is_commit),
      .uses_table     (uses_table),
      .cmd_invalid    (cmd_invalid),
      .table_index    (table_index),
      .table_desc     (table_desc),
      .probe_desc     (probe_desc),
      .masked_key     (masked_key),
      .new_entry_load (new_entry_load),
      .new_entry      (new_entry),
      .desc_load      (desc_load),
      .desc           (eng_tbl_desc),
      .sts_load       (sts_load),
      .sts_d          (sts_d),
      .sts            (eng_csr_sts)
  );

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  logic          [     NUM_WAYS-1:0][ROW_W-1:0] rsp_row;
  chn_entry_t                                   rsp_readback;
  logic          [SLOTS_PER_ROW-1:0]            slot_free;
  logic          [SLOTS_PER_ROW-1:0]            slot_shadow_match;
  chn_slot_loc_t                                free_loc;
  chn_slot_loc_t                                match_loc;
  logic                                         match_active;
  logic          [  OVF_INDEX_W-1:0]            ovf_free_index;
  logic          [  OVF_INDEX_W-1:0]            ovf_match_index;
  logic                                         ovf_has_free;
  logic                                         ovf_has_match;

  chn_eng_response #(
      .NUM_TABLES      (NUM_TABLES),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_response (
      .clk                (clk),
      .gen                (gen),
      .table_id           (table_index),
      .probe_rsp_valid_s21(probe_rsp_valid_s21),
      .tbl_eng_rsp_s21    (tbl_eng_rsp_s21),
      .ovf_eng_match_s21  (ovf_eng_match_s21),
      .ovf_eng_valid      (ovf_eng_valid),
      .rsp_row            (rsp_row),
      .rsp_readback       (rsp_readback),
      .slot_free          (slot_free),
      .slot_shadow_match  (slot_shadow_match),
      .free_loc           (free_loc),
      .match_loc          (match_loc),
      .match_active       (match_active),
      .ovf_has_free       (ovf_has_free),
      .ovf_has_match      (ovf_has_match),
      .ovf_free_index     (ovf_free_index),
      .ovf_match_index    (ovf_match_index)
  );

  // ---------------------------------------------------------------------------
  // KICK WALK
  // ---------------------------------------------------------------------------
  logic                             kick_start;
  logic          [KICK_BOUND_W-1:0] kick_bound;
  logic          [KICK_BOUND_W-1:0] kick_steps;
  logic                             steps_left;
  logic                             lfsr_step;
  logic                             random_way;
  logic          [             1:0] random_slot;
  logic                             alt_has_free;
  chn_slot_loc_t                    alt_loc;
  logic                             path_clear;
  logic                             path_push;
  logic                             path_query;
  logic          [KICK_BOUND_W-1:0] path_length;
  logic                             victim_on_path;
  logic                             kick_way_load;
  logic                             move_dest_load;
  chn_slot_loc_t                    move_dest_d;
  chn_slot_loc_t                    move_dest;
  logic                             move_index_load;
  logic          [PATH_INDEX_W-1:0] move_index_d;
  logic          [PATH_INDEX_W-1:0] move_index_q;
  chn_slot_loc_t                    path_read_loc;

  assign kick_start = step_q == STEP_DECODE;
  assign steps_left = kick_steps < kick_bound;
  assign path_query = step_q == STEP_KICK_CHECK;

  chn_eng_kick u_kick (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (kick_start),
      .csr_eng_kick_bound(csr_eng_kick_bound),
      .kick_bound        (kick_bound),
      .kick_steps        (kick_steps),
      .victim_step       (lfsr_step),
      .random_way        (random_way),
      .random_slot       (random_slot),
      .rsp_row           (rsp_row),
      .slot_free         (slot_free),
      .readback_way      (probe_q.readback_way),
      .readback_slot     (probe_q.readback_slot),
      .alt_has_free      (alt_has_free),
      .alt_loc           (alt_loc),
      .path_clear        (path_clear),
      .path_push         (path_push),
      .path_query        (path_query),
      .path_length       (path_length),
      .victim_on_path    (victim_on_path),
      .kick_way_load     (kick_way_load),
      .move_dest_load    (move_dest_load),
      .move_dest_d       (move_dest_d),
      .move_index_load   (move_index_load),
      .move_index_d      (move_index_d),
      .move_dest         (move_dest),
      .move_index        (move_index_q),
      .path_read_loc     (path_read_loc)
  );

  // ---------------------------------------------------------------------------
  // WRITE PORT AND OCCUPANCY
  // ---------------------------------------------------------------------------
  chn_tbl_wr_t                                                   tbl_wr_d;
  chn_ovf_wr_t                                                   ovf_wr_d;
  logic                                                          sync_load;
  logic        [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0][NUM_GENS-1:0] sync_valid_s21;
  logic        [NUM_TABLES-1:0]                                  occupied;
  logic        [MAX_TABLES-1:0]                                  occupied_padded;
  logic                                                          occ_fill;
  logic                                                          occ_free;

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
      .NUM_TABLES(NUM_TABLES)
  ) u_write_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .gen              (gen),
      .tbl_wr           (tbl_wr_d),
      .ovf_wr           (ovf_wr_d),
      .sync_load        (sync_load),
      .sync_row         (probe_q.row),
      .sync_valid_s21   (sync_valid_s21),
      .eng_tbl_wr       (eng_tbl_wr),
      .eng_tbl_sync_bits(eng_tbl_sync_bits),
      .eng_ovf_wr       (eng_ovf_wr)
  );

  // A slot counts while either generation bit is set. A delete of a rule that
  // the active generation never had frees its slot at once, and every other
  // freed slot is found by the commit sync.
  chn_eng_occupancy #(
      .NUM_TABLES(NUM_TABLES)
  ) u_occupancy (
      .clk           (clk),
      .rst_n         (rst_n),
      .gen           (gen),
      .fill          (occ_fill),
      .free          (occ_free),
      .table_id      (cmd_table_id),
      .sync_load     (sync_load),
      .sync_valid_s21(sync_valid_s21),
      .count         (eng_csr_occupancy),
      .occupied      (occupied)
  );

  // ---------------------------------------------------------------------------
  // COMMIT AND SYNC
  // ---------------------------------------------------------------------------
  logic                    gen_flip;
  logic                    drain;
  logic                    drain_done;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROWS_PER_WAY-1:0] dirty_rows;  // for the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    search_ready;
  logic                    search_found;
  logic [       ROW_W-1:0] search_row;

  assign drain = step_q == STEP_DRAIN;

  chn_eng_commit #(
      .ROWS_PER_WAY(ROWS_PER_WAY)
  ) u_commit (
      .clk         (clk),
      .rst_n       (rst_n),
      .gen_flip    (gen_flip),
      .drain       (drain),
      .gen         (gen),
      .drain_done  (drain_done),
      .write_en    (eng_tbl_wr.en),
      .write_sync  (eng_tbl_wr.sync),
      .write_row   (eng_tbl_wr.row[ROW_BITS-1:0]),
      .dirty_rows  (dirty_rows),
      .search_ready(search_ready),
      .search_found(search_found),
      .search_row  (search_row)
  );

  // ---------------------------------------------------------------------------
  // SPILLED RULES
  // ---------------------------------------------------------------------------
  // A live overflow entry spilled from a table keeps that table's descriptor
  // fixed, so a later table delete still finds it.
  logic                  spill;
  logic                  ovf_entry_load;
  logic [MAX_TABLES-1:0] spill_held;

  assign spill = step_q == STEP_SPILL;
  assign ovf_entry_load = ovf_wr_d.en && ovf_wr_d.entry_en;

  chn_eng_spill #(
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_spill (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry_load   (ovf_entry_load),
      .entry_index  (ovf_wr_d.index),
      .spill        (spill),
      .table_index  (table_index),
      .ovf_eng_valid(ovf_eng_valid),
      .spill_held   (spill_held)
  );

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic       probe_accept;
  chn_probe_t probe_d;
  logic       probe_load;

  assign probe_accept = probe_valid_q && hash_eng_probe_ready;

  always_comb begin
    step_d = step_q;
    probe_load = 1'b0;
    probe_d = probe_q;
    tbl_wr_d = '0;
    ovf_wr_d = '0;
    sts_load = 1'b0;
    sts_d = '0;
    sts_d.tag = cmd_tag;
    sts_d.table_id = uses_table ? cmd_table_id : '0;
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
          probe_d = key_probe(masked_key, probe_desc, random_way, random_slot);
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
            tbl_wr_d   = entry_write(cmd_table_id, free_loc, new_entry);
            occ_fill   = 1'b1;
            sts_d.way  = free_loc.way;
            sts_d.row  = free_loc.row;
            sts_d.slot = free_loc.slot;
          end else if (steps_left) begin
            path_push = 1'b1;
            kick_way_load = 1'b1;
            probe_load = 1'b1;
            probe_d = key_probe(rsp_readback.key, table_desc, !probe_q.readback_way, random_slot);
            lfsr_step = 1'b1;
            step_d = STEP_KICK_PROBE;
          end else begin
            step_d = STEP_SPILL;
          end
        end else if (is_table_delete && |slot_shadow_match) begin
          tbl_wr_d   = clear_write(cmd_table_id, match_loc, shadow);
          occ_free   = !match_active;
          sts_d.way  = match_loc.way;
          sts_d.row  = match_loc.row;
          sts_d.slot = match_loc.slot;
        end else if (is_ovf_insert) begin
          if (ovf_has_match) begin
            sts_d.code = STS_DUPLICATE;
            step_d = STEP_STATUS;
          end else if (ovf_has_free) begin
            ovf_wr_d = ovf_entry_write(ovf_free_index, cmd_desc, new_entry);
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
        if (alt_has_free) begin
          move_dest_load = 1'b1;
          move_dest_d = alt_loc;
          move_index_load = 1'b1;
          move_index_d = PATH_INDEX_W'(path_length - 1'b1);
          step_d = STEP_MOVE_ISSUE;
        end else if (!steps_left) begin
          step_d = STEP_SPILL;
        end else if (!victim_on_path) begin
          path_push = 1'b1;
          kick_way_load = 1'b1;
          probe_load = 1'b1;
          probe_d = key_probe(rsp_readback.key, table_desc, !probe_q.readback_way, random_slot);
          lfsr_step = 1'b1;
          step_d = STEP_KICK_PROBE;
        end else begin
          // A victim already on the path spends the step, and the same key is
          // probed again with a new victim.
          probe_load = 1'b1;
          probe_d = key_probe(probe_q.key, table_desc, alt_loc.way, random_slot);
          lfsr_step = 1'b1;
          step_d = STEP_KICK_PROBE;
        end
      end

      // No path: the tables are unchanged and the rule goes to the overflow
      STEP_SPILL: begin
        sts_load = 1'b1;
        if (ovf_has_free) begin
          ovf_wr_d = ovf_entry_write(ovf_free_index, table_desc, new_entry);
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
        tbl_wr_d = entry_write(cmd_table_id, move_dest, rsp_readback);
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
        tbl_wr_d = entry_write(cmd_table_id, move_dest, new_entry);
        occ_fill = 1'b1;
        sts_load = 1'b1;
        sts_d.way = move_dest.way;
        sts_d.row = move_dest.row;
        sts_d.slot = move_dest.slot;
        step_d = STEP_WRITE;
      end

      STEP_WRITE: begin
        step_d = STEP_STATUS;
      end

      // The drain always runs, and the overflow sync is the first write after it.
      STEP_DRAIN: begin
        if (drain_done) begin
          ovf_wr_d = '0;
          ovf_wr_d.en = 1'b1;
          ovf_wr_d.sync = 1'b1;
          ovf_wr_d.valid_en[shadow] = 1'b1;
          step_d = STEP_SYNC;
        end
      end

      // One dirty row at a time. The search waits until the last sync write
      // has cleared its row, so no row is synced twice.
      STEP_SYNC: begin
        if (search_ready) begin
          if (search_found) begin
            probe_load = 1'b1;
            probe_d = row_probe('{way: 1'b0, row: search_row, slot: 2'd0});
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
  // STEP
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_INIT;
    end else begin
      step_q <= step_d;
    end
  end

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
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign eng_gen = gen;
  assign eng_csr_cmd_ready = step_q == STEP_IDLE;
  assign eng_csr_sts_valid = step_q == STEP_STATUS;

  always_comb begin
    unique case (step_q)
      STEP_INIT: eng_state = ENG_INIT;
      STEP_IDLE: eng_state = ENG_IDLE;
      STEP_DECODE, STEP_PROBE, STEP_DECIDE: eng_state = ENG_PROBE;
      STEP_KICK_PROBE, STEP_KICK_CHECK, STEP_KICK_DECIDE: eng_state = ENG_KICK;
      STEP_MOVE_ISSUE, STEP_MOVE_READ, STEP_MOVE_WRITE, STEP_MOVE_LAST: eng_state = ENG_MOVE;
      STEP_SPILL, STEP_WRITE: eng_state = ENG_WRITE;
      STEP_DRAIN: eng_state = ENG_DRAIN;
      STEP_SYNC, STEP_SYNC_WAIT: eng_state = ENG_SYNC;
      STEP_STATUS: eng_state = ENG_STATUS;
      default: eng_state = ENG_IDLE;
    endcase
  end

endmodule
