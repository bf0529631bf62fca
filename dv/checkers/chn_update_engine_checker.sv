// Assertions bound into the update engine.
// Disable terms sample the reset on the clock, and only some struct fields are checked.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module chn_update_engine_checker
  import chn_acl_pkg::*;
  import chn_eng_pkg::*;
#(
    parameter int unsigned NUM_TABLES       = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY     = ROWS_PER_WAY_DEFAULT,
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_done,
    input logic                              csr_eng_cmd_valid,
    input logic                              eng_csr_cmd_ready,
    input chn_cmd_t                          csr_eng_cmd,
    input logic                              eng_csr_sts_valid,
    input logic                              csr_eng_sts_ready,
    input chn_sts_t                          eng_csr_sts,
    input logic [NUM_TABLES-1:0][OCC_W-1:0]  eng_csr_occupancy,
    input logic                              eng_hash_probe_valid,
    input logic                              hash_eng_probe_ready,
    input chn_probe_t                        eng_hash_probe,
    input logic                              eng_adm_probe_waiting,
    input logic                              probe_rsp_valid_s21,
    input chn_probe_rsp_t [  NUM_TABLES-1:0] tbl_eng_rsp_s21,
    input chn_tbl_wr_t                       eng_tbl_wr,
    input chn_ovf_wr_t                       eng_ovf_wr,
    input logic [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid,
    input logic                              eng_gen,
    input chn_desc_t      [  NUM_TABLES-1:0] eng_tbl_desc,
    input chn_eng_state_e                    eng_state,
    // engine internals
    input logic           [ROWS_PER_WAY-1:0] dirty_rows,
    input logic           [KICK_BOUND_W-1:0] path_length,
    input logic           [KICK_BOUND_W-1:0] kick_steps,
    input logic           [KICK_BOUND_W-1:0] kick_bound,
    input logic           [PATH_INDEX_W-1:0] move_index_q,
    input logic                              path_push,
    input logic                              path_clear,
    input logic [NUM_WAYS-1:0][ROW_W-1:0]    rsp_row,
    input logic           [     TABLE_W-1:0] cmd_table_id,
    input logic                              is_commit,
    input chn_entry_t                        rsp_readback,
    input chn_slot_loc_t                     path_read_loc,
    input chn_slot_loc_t                     move_dest,
    input logic                              occ_fill,
    input logic                              occ_free,
    input logic                              sync_load,
    input logic [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0][NUM_GENS-1:0] sync_valid_s21,
    input logic           [  MAX_TABLES-1:0] spill_held,
    input chn_eng_step_e                     step,                   // step_q
    input chn_eng_step_e                     step_next               // step_d
);

  localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY);
  localparam int unsigned SINCE_W = $clog2(DRAIN_CYCLES + 2);
  localparam int unsigned DIRTY_COUNT_W = $clog2(ROWS_PER_WAY + 1);
  localparam int unsigned SYNC_WAIT_MAX = 4;  // cycles in one sync step

  // Step changes go down this order except in the kick walk, the moves and
  // the sync rows.
  function automatic logic [4:0] step_rank(chn_eng_step_e step_value);
    logic [4:0] order;
    case (step_value)
      STEP_DECODE:      order = 5'd16;
      STEP_PROBE:       order = 5'd15;
      STEP_DECIDE:      order = 5'd14;
      STEP_KICK_PROBE:  order = 5'd13;
      STEP_KICK_CHECK:  order = 5'd12;
      STEP_KICK_DECIDE: order = 5'd11;
      STEP_SPILL:       order = 5'd10;
      STEP_MOVE_ISSUE:  order = 5'd9;
      STEP_MOVE_READ:   order = 5'd8;
      STEP_MOVE_WRITE:  order = 5'd7;
      STEP_MOVE_LAST:   order = 5'd6;
      STEP_DRAIN:       order = 5'd5;
      STEP_SYNC:        order = 5'd4;
      STEP_SYNC_WAIT:   order = 5'd3;
      STEP_WRITE:       order = 5'd2;
      STEP_STATUS:      order = 5'd1;
      default:          order = 5'd0;
    endcase
    return order;
  endfunction

  logic                              tbl_sync;
  logic                              ovf_sync;
  logic                              table_entry_write;
  logic                              probe_accept;
  logic                              probe_stall;
  logic                              sts_stall;
  logic                              desc_changed;
  logic           [   PROBE_LAT-1:0] accept_q;
  logic           [     SINCE_W-1:0] since_flip_q;
  logic                              gen_seen_q;
  logic                              probe_stall_q;
  logic                              sts_stall_q;
  logic                              tbl_sync_q;
  logic                              table_entry_write_q;
  logic                              desc_changed_q;
  chn_probe_t                        probe_prev_q;
  chn_sts_t                          sts_prev_q;
  logic           [ROWS_PER_WAY-1:0] dirty_prev_q;
  logic           [    ROW_BITS-1:0] write_row_q;
  chn_desc_t      [  NUM_TABLES-1:0] desc_prev_q;
  chn_eng_state_e                    state_prev_q;

  assign tbl_sync = eng_tbl_wr.en && eng_tbl_wr.sync;
  assign ovf_sync = eng_ovf_wr.en && eng_ovf_wr.sync;
  assign table_entry_write = eng_tbl_wr.en && !eng_tbl_wr.sync;
  assign probe_accept = eng_hash_probe_valid && hash_eng_probe_ready;
  assign probe_stall = eng_hash_probe_valid && !hash_eng_probe_ready;
  assign sts_stall = eng_csr_sts_valid && !csr_eng_sts_ready;
  assign desc_changed = eng_tbl_desc != desc_prev_q;

  // ---------------------------------------------------------------------------
  // TRACKING
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= '0;
      since_flip_q <= SINCE_W'(DRAIN_CYCLES + 1);
      gen_seen_q <= 1'b0;
      probe_stall_q <= 1'b0;
      sts_stall_q <= 1'b0;
      tbl_sync_q <= 1'b0;
      table_entry_write_q <= 1'b0;
      desc_changed_q <= 1'b0;
      desc_prev_q <= '0;
      state_prev_q <= ENG_INIT;
    end else begin
      accept_q   <= {accept_q[PROBE_LAT-2:0], probe_accept};
      gen_seen_q <= eng_gen;
      // cycles that have passed with the new generation, the flip cycle included
      if (eng_gen != gen_seen_q) begin
        since_flip_q <= SINCE_W'(1);
      end else if (since_flip_q != SINCE_W'(DRAIN_CYCLES + 1)) begin
        since_flip_q <= since_flip_q + 1'b1;
      end
      probe_stall_q <= probe_stall;
      sts_stall_q <= sts_stall;
      tbl_sync_q <= tbl_sync;
      table_entry_write_q <= table_entry_write;
      desc_changed_q <= desc_changed;
      desc_prev_q <= eng_tbl_desc;
      state_prev_q <= eng_state;
    end
  end

  // ---------------------------------------------------------------------------
  // COMMANDS, MOVES AND STEPS
  // ---------------------------------------------------------------------------
  logic                              cmd_accept;
  logic                              sts_push;
  logic                              flip;
  logic          [      SINCE_W-1:0] since_flip;  // zero in the flip cycle
  logic                              old_tbl_write;
  logic                              old_ovf_write;
  logic                              wait_step;
  logic                              one_cycle_step;
  logic                              outstanding_q;
  logic                              decode_commit_q;
  logic                              source_live_q;  // the source of the last move
  logic                              source_copied_q;
  logic                              copy_write;
  chn_slot_loc_t                     source_q;
  chn_eng_step_e                     step_prev_q;
  logic          [ KICK_BOUND_W-1:0] kick_steps_prev_q;
  logic          [ KICK_BOUND_W-1:0] kick_bound_prev_q;
  logic          [ PATH_INDEX_W-1:0] move_index_prev_q;
  logic          [DIRTY_COUNT_W-1:0] dirty_count;
  logic          [DIRTY_COUNT_W-1:0] dirty_at_issue_q;
  logic                              sync_issued_q;
  logic          [              2:0] sync_cycles_q;

  assign cmd_accept = csr_eng_cmd_valid && eng_csr_cmd_ready;
  assign sts_push = eng_csr_sts_valid && csr_eng_sts_ready;
  assign flip = eng_gen != gen_seen_q;
  assign since_flip = flip ? '0 : since_flip_q;
  assign old_tbl_write = eng_tbl_wr.en && (eng_tbl_wr.entry_en || eng_tbl_wr.valid_en[!eng_gen]);
  assign old_ovf_write = eng_ovf_wr.en && (eng_ovf_wr.entry_en || eng_ovf_wr.valid_en[!eng_gen]);
  assign wait_step = step == STEP_PROBE || step == STEP_KICK_PROBE || step == STEP_MOVE_READ
      || step == STEP_SYNC_WAIT;
  assign one_cycle_step = step == STEP_DECODE || step == STEP_DECIDE || step == STEP_KICK_CHECK
      || step == STEP_KICK_DECIDE || step == STEP_SPILL || step == STEP_MOVE_ISSUE
      || step == STEP_MOVE_WRITE || step == STEP_MOVE_LAST || step == STEP_WRITE;
  assign dirty_count = DIRTY_COUNT_W'($countones(dirty_rows));
  assign copy_write = step_prev_q == STEP_MOVE_WRITE && table_entry_write && eng_tbl_wr.entry_en
      && eng_tbl_wr.valid_en == '1 && eng_tbl_wr.entry == rsp_readback;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      decode_commit_q <= 1'b0;
      source_live_q <= 1'b0;
      source_copied_q <= 1'b0;
      step_prev_q <= STEP_INIT;
      sync_issued_q <= 1'b0;
      sync_cycles_q <= '0;
    end else begin
      if (cmd_accept) begin
        outstanding_q <= 1'b1;
      end else if (sts_push) begin
        outstanding_q <= 1'b0;
      end
      decode_commit_q <= step == STEP_DECODE && is_commit;
      // the source of the last move and whether its copy has been written
      if (step == STEP_MOVE_WRITE) begin
        source_live_q   <= 1'b1;
        source_copied_q <= 1'b0;
      end else if (step == STEP_IDLE || step == STEP_KICK_DECIDE) begin
        source_live_q <= 1'b0;
      end else if (copy_write) begin
        source_copied_q <= 1'b1;
      end
      step_prev_q <= step;
      if (step == STEP_SYNC_WAIT) begin
        sync_issued_q <= 1'b1;
      end else if (step != STEP_SYNC) begin
        sync_issued_q <= 1'b0;
      end
      if (step == STEP_SYNC && sync_cycles_q <= 3'(SYNC_WAIT_MAX)) begin
        sync_cycles_q <= sync_cycles_q + 1'b1;
      end else if (step != STEP_SYNC) begin
        sync_cycles_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step == STEP_MOVE_WRITE) begin
      source_q <= path_read_loc;
    end
    kick_steps_prev_q <= kick_steps;
    kick_bound_prev_q <= kick_bound;
    move_index_prev_q <= move_index_q;
    if (step_prev_q == STEP_SYNC && step == STEP_SYNC_WAIT) begin
      dirty_at_issue_q <= dirty_count;
    end
  end

  always_ff @(posedge clk) begin
    probe_prev_q <= eng_hash_probe;
    sts_prev_q   <= eng_csr_sts;
    dirty_prev_q <= dirty_rows;
    write_row_q  <= eng_tbl_wr.row[ROW_BITS-1:0];
  end

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  a_probe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_stall_q |-> eng_hash_probe_valid && eng_hash_probe == probe_prev_q);

  a_probe_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_adm_probe_waiting == (eng_hash_probe_valid && !hash_eng_probe_ready));

  a_probe_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_rsp_valid_s21 == accept_q[PROBE_LAT-1]);

  // One probe outstanding, and no write while it is in flight
  a_one_probe_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) eng_hash_probe_valid |-> accept_q == '0);

  a_no_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_accept || (accept_q[PROBE_LAT-2:0] != '0) |-> !eng_tbl_wr.en && !eng_ovf_wr.en);

  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_stall_q |-> eng_csr_sts_valid && eng_csr_sts == sts_prev_q);

  a_no_command_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_eng_cmd_valid && eng_csr_cmd_ready |-> init_done);

  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_csr_cmd_ready |-> eng_state == ENG_IDLE);

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  a_no_write_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !eng_tbl_wr.en && !eng_ovf_wr.en);

  // One write port, so one table write a cycle; it must name a real table.
  a_entry_write_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_tbl_wr.en && !eng_tbl_wr.sync |-> 32'(eng_tbl_wr.table_id) < NUM_TABLES);

  // Only a whole-entry write (insert or move) may touch the active generation bit.
  a_active_bit_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_tbl_wr.en && !eng_tbl_wr.sync && eng_tbl_wr.valid_en[eng_gen]
      |-> eng_tbl_wr.entry_en);

  a_ovf_active_bit_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_ovf_wr.en && !eng_ovf_wr.sync && eng_ovf_wr.valid_en[eng_gen]
      |-> eng_ovf_wr.entry_en);

  a_sync_names_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_sync |-> !eng_tbl_wr.entry_en && eng_tbl_wr.valid_en == (NUM_GENS'(1) << !eng_gen));

  a_ovf_sync_names_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ovf_sync |-> !eng_ovf_wr.entry_en && eng_ovf_wr.valid_en == (NUM_GENS'(1) << !eng_gen));

  a_no_sync_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state == ENG_DRAIN |-> !tbl_sync && !ovf_sync);

  a_sync_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_sync || ovf_sync |-> since_flip_q >= SINCE_W'(DRAIN_CYCLES));

  // ---------------------------------------------------------------------------
  // DIRTY ROWS
  // ---------------------------------------------------------------------------
  a_sync_sets_no_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_sync_q |-> (dirty_rows & ~dirty_prev_q) == '0);

  a_sync_clears_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_sync_q |-> !dirty_rows[write_row_q]);

  a_entry_write_marks_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_entry_write_q |-> dirty_rows[write_row_q]);

  a_sync_probes_dirty_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state == ENG_SYNC && eng_hash_probe_valid
      |-> eng_hash_probe.row_mode && dirty_rows[eng_hash_probe.row[ROW_BITS-1:0]]);

  // The sync write takes its row from the probe register. That register must
  // still hold the row the tables answered, and the row must be dirty while
  // the write is on the bus.
  a_sync_row_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_load |-> eng_hash_probe.row_mode && tbl_eng_rsp_s21[0].row[0] == eng_hash_probe.row);

  a_sync_row_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_sync |-> 32'(eng_tbl_wr.row) < ROWS_PER_WAY && dirty_rows[eng_tbl_wr.row[ROW_BITS-1:0]]);

  a_sync_ends_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_prev_q == ENG_SYNC && eng_state != ENG_SYNC |-> dirty_rows == '0);

  // ---------------------------------------------------------------------------
  // KICK PATH AND DESCRIPTORS
  // ---------------------------------------------------------------------------
  a_path_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) path_length <= kick_bound);

  a_steps_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) kick_steps <= kick_bound);

  a_path_within_steps :
  assert property (@(posedge clk) disable iff (!rst_n) path_length <= kick_steps);

  a_bound_within_max :
  assert property (@(posedge clk) disable iff (!rst_n) kick_bound <= KICK_BOUND_W'(KICK_BOUND_MAX));

  // The path store drops a push at KICK_BOUND_MAX without a word, and its
  // membership check only works on distinct locations, so both are kept here
  // in a copy of the path.
  chn_slot_loc_t [KICK_BOUND_MAX-1:0] path_copy_q;
  logic          [  KICK_BOUND_W-1:0] path_copy_length_q;
  chn_slot_loc_t                      push_loc;
  logic                               push_on_path;

  assign push_loc = '{
          way: eng_hash_probe.readback_way,
          row: rsp_row[eng_hash_probe.readback_way],
          slot: eng_hash_probe.readback_slot
      };

  always_comb begin
    push_on_path = 1'b0;
    for (int unsigned index = 0; index < KICK_BOUND_MAX; index++) begin
      if (index < 32'(path_copy_length_q) && path_copy_q[index] == push_loc) begin
        push_on_path = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_copy_length_q <= '0;
    end else if (path_clear) begin
      path_copy_length_q <= '0;
    end else if (path_push && path_copy_length_q < KICK_BOUND_W'(KICK_BOUND_MAX)) begin
      path_copy_length_q <= path_copy_length_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (path_push && !path_clear && path_copy_length_q < KICK_BOUND_W'(KICK_BOUND_MAX)) begin
      path_copy_q[path_copy_length_q[PATH_INDEX_W-1:0]] <= push_loc;
    end
  end

  a_path_push_new_location :
  assert property (@(posedge clk) disable iff (!rst_n) path_push |-> !push_on_path);

  a_path_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_push |-> path_length < KICK_BOUND_W'(KICK_BOUND_MAX));

  a_path_length_copy :
  assert property (@(posedge clk) disable iff (!rst_n) path_length == path_copy_length_q);

  // The mask registers in mask-and-hash follow a descriptor one cycle later.
  a_desc_settles_before_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_changed || desc_changed_q |-> !eng_hash_probe_valid);

  // A set tuple needs its table empty, counting the rules spilled from it into
  // the overflow array. The tuple table checkers see the table rows, and the
  // spilled rules are seen only here. A SPILLED status names the entry, which
  // stays the table's until both its generation bits are clear.
  logic [OVERFLOW_ENTRIES-1:0]              spill_owned_q;
  logic [OVERFLOW_ENTRIES-1:0][TABLE_W-1:0] spill_table_q;
  logic [OVERFLOW_ENTRIES-1:0]              ovf_live_q;
  logic [      NUM_TABLES-1:0]              spill_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_owned_q <= '0;
      ovf_live_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
        ovf_live_q[entry] <= ovf_eng_valid[entry] != '0;
        if (eng_csr_sts_valid && csr_eng_sts_ready && eng_csr_sts.code == STS_SPILLED
            && 32'(eng_csr_sts.row) == entry) begin
          spill_owned_q[entry] <= 1'b1;
          spill_table_q[entry] <= eng_csr_sts.table_id;
        end else if (ovf_live_q[entry] && ovf_eng_valid[entry] == '0) begin
          spill_owned_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    spill_live = '0;
    for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
      if (spill_owned_q[entry] && ovf_eng_valid[entry] != '0
          && 32'(spill_table_q[entry]) < NUM_TABLES) begin
        spill_live[spill_table_q[entry]] = 1'b1;
      end
    end
  end

  // A set tuple decides on an occupancy count that follows a fill or free by
  // two cycles and on spill flags that follow the overflow bus by one. The
  // decision holds only because DECODE comes at least four cycles after
  // DECIDE, so nothing may be in flight at the decode.
  logic [TAG_W-1:0]   cmd_tag_q;
  logic [TABLE_W-1:0] cmd_table_q;
  logic [3:0]         cmd_opcode_q;
  logic               occ_event_q;
  logic               sync_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_event_q <= 1'b0;
      sync_load_q <= 1'b0;
    end else begin
      occ_event_q <= occ_fill || occ_free;
      sync_load_q <= sync_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      cmd_tag_q    <= csr_eng_cmd.tag;
      cmd_table_q  <= csr_eng_cmd.table_id;
      cmd_opcode_q <= csr_eng_cmd.opcode;
    end
  end

  a_set_tuple_decode_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      step == STEP_DECODE && cmd_opcode_q == OP_SET_TUPLE
      |-> !occ_fill && !occ_free && !occ_event_q && !sync_load && !sync_load_q
          && !eng_tbl_wr.en && !eng_ovf_wr.en);

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_desc
    a_desc_change_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_tbl_desc[table_index] != desc_prev_q[table_index]
        |-> $past(eng_csr_occupancy[table_index] == '0 && !spill_held[table_index]))
    else $error("table %0d: descriptor changed while the table held a rule", table_index);

    a_desc_change_without_spill :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_tbl_desc[table_index] != desc_prev_q[table_index] |-> !$past(
        spill_live[table_index]
    ))
    else $error("table %0d: descriptor changed while a rule spilled from it is live", table_index);
  end

  // ---------------------------------------------------------------------------
  // OCCUPANCY
  // ---------------------------------------------------------------------------
  // Fills and frees reach the counts a cycle after the step that makes them.
  localparam int unsigned TABLE_SLOTS = SLOTS_PER_ROW * ROWS_PER_WAY;

  logic                                occ_fill_q;
  logic                                occ_free_q;
  logic [     TABLE_W-1:0]             occ_table_q;
  logic [  NUM_TABLES-1:0][OCC_W-1:0]  sync_freed;  // slots left with the shadow bit only
  logic [  NUM_TABLES-1:0][OCC_W-1:0]  sync_freed_q;

  always_comb begin
    sync_freed = '0;
    for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_ROW; slot++) begin
        if (sync_load && sync_valid_s21[table_index][slot] == (NUM_GENS'(1) << !eng_gen)) begin
          sync_freed[table_index] = sync_freed[table_index] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_fill_q   <= 1'b0;
      occ_free_q   <= 1'b0;
      sync_freed_q <= '0;
    end else begin
      occ_fill_q   <= occ_fill;
      occ_free_q   <= occ_free;
      sync_freed_q <= sync_freed;
    end
  end

  always_ff @(posedge clk) begin
    occ_table_q <= cmd_table_id;
  end

  for (genvar table_index = 0; table_index < NUM_TABLES; table_index++) begin : g_occupancy
    logic             selected;
    logic [OCC_W-1:0] removed;

    assign selected = occ_table_q == TABLE_W'(table_index);
    assign removed  = sync_freed_q[table_index] + OCC_W'(selected && occ_free_q);

    a_occupancy_within_table :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(eng_csr_occupancy[table_index]) <= TABLE_SLOTS);

    a_occupancy_fill_below_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        selected && occ_fill_q |-> 32'(eng_csr_occupancy[table_index]) < TABLE_SLOTS);

    a_occupancy_free_when_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        removed != '0 |-> eng_csr_occupancy[table_index] >= removed);
  end

  // ---------------------------------------------------------------------------
  // MOVES
  // ---------------------------------------------------------------------------
  // Each move writes a whole copy of the entry it re-read, both generation
  // bits included, into another slot. The next move, or the new rule, is
  // written over that source only after the copy, so the rule is never in
  // neither slot. The write of a step reaches the tables a cycle later, so
  // a copy on the bus in the step itself comes first.
  a_move_writes_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      step == STEP_MOVE_WRITE
      |=> table_entry_write && eng_tbl_wr.entry_en && eng_tbl_wr.valid_en == '1
          && eng_tbl_wr.entry == $past(
      rsp_readback
  ) && eng_tbl_wr.table_id == $past(
      cmd_table_id
  ) && {eng_tbl_wr.way, eng_tbl_wr.row, eng_tbl_wr.slot} != $past(
      path_read_loc
  ));

  a_source_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step == STEP_MOVE_WRITE || step == STEP_MOVE_LAST) && source_live_q
      |-> move_dest == source_q && (source_copied_q || copy_write));

  // ---------------------------------------------------------------------------
  // GENERATION AND DRAIN
  // ---------------------------------------------------------------------------
  a_flip_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) flip |-> decode_commit_q);

  a_flip_no_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip |-> !eng_hash_probe_valid && accept_q == '0);

  // No write can change a bit of the old generation, counted from the flip
  // cycle, before DRAIN_CYCLES cycles have passed.
  a_old_generation_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      old_tbl_write || old_ovf_write |-> since_flip >= SINCE_W'(DRAIN_CYCLES));

  a_drain_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state == ENG_DRAIN |-> since_flip < SINCE_W'(DRAIN_CYCLES));

  // ---------------------------------------------------------------------------
  // STATUS FOR EVERY COMMAND
  // ---------------------------------------------------------------------------
  a_accept_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_accept |-> !outstanding_q);

  a_status_for_command :
  assert property (@(posedge clk) disable iff (!rst_n) sts_push |-> outstanding_q);

  // ---------------------------------------------------------------------------
  // STATUS WORD
  // ---------------------------------------------------------------------------
  logic table_command;
  logic insert_result;
  logic delete_result;
  logic location_zero;

  assign table_command = cmd_opcode_q == OP_TABLE_INSERT || cmd_opcode_q == OP_TABLE_DELETE
      || cmd_opcode_q == OP_SET_TUPLE;
  assign insert_result = (cmd_opcode_q == OP_TABLE_INSERT
      && (eng_csr_sts.code == STS_OK || eng_csr_sts.code == STS_SPILLED))
      || (cmd_opcode_q == OP_OVF_INSERT && eng_csr_sts.code == STS_OK);
  assign delete_result = (cmd_opcode_q == OP_TABLE_DELETE || cmd_opcode_q == OP_OVF_DELETE)
      && eng_csr_sts.code == STS_OK;
  assign location_zero = !eng_csr_sts.overflow && !eng_csr_sts.way && eng_csr_sts.slot == '0
      && eng_csr_sts.row == '0;

  a_status_word_tag :
  assert property (@(posedge clk) disable iff (!rst_n) sts_push |-> eng_csr_sts.tag == cmd_tag_q);

  a_status_word_location_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push && !insert_result && !delete_result |-> location_zero);

  a_status_word_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push |-> eng_csr_sts.table_id == (table_command ? cmd_table_q : '0));

  a_status_word_overflow_location :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push && eng_csr_sts.overflow
      |-> !eng_csr_sts.way && eng_csr_sts.slot == '0 && 32'(eng_csr_sts.row) < OVERFLOW_ENTRIES);

  a_status_word_overflow_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push && (insert_result || delete_result) && cmd_opcode_q != OP_TABLE_DELETE
      |-> eng_csr_sts.overflow == (cmd_opcode_q == OP_OVF_INSERT || cmd_opcode_q == OP_OVF_DELETE
          || eng_csr_sts.code == STS_SPILLED));

  // The engine reaches the status: steps go down the rank order except in
  // three loops that each count down, and every step ends.
  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n) step != step_prev_q |-> step_rank(
      step
  ) < step_rank(
      step_prev_q
  ) || (step_prev_q == STEP_KICK_DECIDE && step == STEP_KICK_PROBE) ||
      (step_prev_q == STEP_MOVE_WRITE && step == STEP_MOVE_ISSUE) ||
      (step_prev_q == STEP_SYNC_WAIT && step == STEP_SYNC) ||
      (step_prev_q == STEP_STATUS && step == STEP_IDLE) ||
      (step_prev_q == STEP_IDLE && step == STEP_DECODE) ||
      (step_prev_q == STEP_INIT && step == STEP_IDLE));

  a_kick_round_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_prev_q == STEP_KICK_DECIDE && step == STEP_KICK_PROBE
      |-> kick_steps == kick_steps_prev_q + 1'b1);

  a_kick_count_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_prev_q != STEP_DECODE
      |-> kick_bound == kick_bound_prev_q && kick_steps >= kick_steps_prev_q);

  a_move_round_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_prev_q == STEP_MOVE_WRITE && step == STEP_MOVE_ISSUE
      |-> move_index_prev_q != '0 && move_index_q == move_index_prev_q - 1'b1);

  a_move_index_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_prev_q != STEP_KICK_DECIDE && step_prev_q != STEP_MOVE_WRITE
      |-> move_index_q == move_index_prev_q);

  a_sync_adds_no_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_prev_q == STEP_SYNC || step_prev_q == STEP_SYNC_WAIT
      |-> (dirty_rows & ~dirty_prev_q) == '0);

  a_sync_round_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_prev_q == STEP_SYNC && step == STEP_SYNC_WAIT && sync_issued_q
      |-> dirty_count < dirty_at_issue_q);

  // The step encodings above follow the state the engine reports.
  a_step_encoding :
  assert property (@(posedge clk) disable iff (!rst_n)
      (step == STEP_INIT) == (eng_state == ENG_INIT)
      && (step == STEP_IDLE) == (eng_state == ENG_IDLE)
      && (step == STEP_DRAIN) == (eng_state == ENG_DRAIN)
      && (step == STEP_STATUS) == (eng_state == ENG_STATUS)
      && (step == STEP_SYNC || step == STEP_SYNC_WAIT) == (eng_state == ENG_SYNC)
      && (step == STEP_KICK_PROBE || step == STEP_KICK_CHECK || step == STEP_KICK_DECIDE)
         == (eng_state == ENG_KICK)
      && (step == STEP_MOVE_ISSUE || step == STEP_MOVE_READ || step == STEP_MOVE_WRITE
          || step == STEP_MOVE_LAST) == (eng_state == ENG_MOVE)
      && (step == STEP_SPILL || step == STEP_WRITE) == (eng_state == ENG_WRITE));

  a_one_cycle_step :
  assert property (@(posedge clk) disable iff (!rst_n) one_cycle_step |-> step != step_prev_q);

  a_wait_has_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_step |-> eng_hash_probe_valid || accept_q != '0);

  a_wait_ends_on_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_step && probe_rsp_valid_s21 |-> step_next != step);

  a_sync_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sync_cycles_q <= 3'(SYNC_WAIT_MAX));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind chn_update_engine chn_update_engine_checker #(
    .NUM_TABLES      (NUM_TABLES),
    .ROWS_PER_WAY    (ROWS_PER_WAY),
    .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
) u_checker (
    .*,
    .step     (step_q),
    .step_next(step_d)
);
