// Formal harness of the update engine with admission, against any table contents.
// The reset is asserted by an assumption as well as flopped, and outputs that
// no property reads are left open.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module chn_fv_engine
  import chn_acl_pkg::*;
  import chn_eng_pkg::*;
#(
    parameter  int unsigned NUM_TABLES       = 4,
    parameter  int unsigned ROWS_PER_WAY     = 32,
    parameter  int unsigned OVERFLOW_ENTRIES = 16,
    localparam int unsigned ROW_BITS         = $clog2(ROWS_PER_WAY)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                init_done,
    // headers at admission
    input logic                                                s_hdr_tvalid,
    input logic                                                res_adm_credit_return,
    // commands and statuses
    input logic                                                csr_eng_cmd_valid,
    input chn_cmd_t                                            csr_eng_cmd,
    input logic                                                csr_eng_sts_ready,
    input logic           [    KICK_BOUND_W-1:0]               csr_eng_kick_bound,
    // probe answers, any table contents
    input logic                                                hash_eng_probe_ready,
    input logic                                                probe_rsp_valid_s21,
    input chn_probe_rsp_t [      NUM_TABLES-1:0]               tbl_eng_rsp_s21,
    input logic           [OVERFLOW_ENTRIES-1:0]               ovf_eng_match_s21,
    input logic           [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_eng_valid,
    // tracked slot, held for the whole run, and its contents at reset
    input logic           [         TABLE_W-1:0]               track_table,
    input logic                                                track_way,
    input logic           [        ROW_BITS-1:0]               track_row,
    input logic           [                 1:0]               track_slot,
    input chn_entry_t                                          track_entry_at_reset
);

  localparam int unsigned SINCE_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned DIRTY_COUNT_W = $clog2(ROWS_PER_WAY + 1);
  localparam int unsigned SYNC_WAIT_MAX = 4;  // cycles in one sync step

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  logic                                               eng_csr_cmd_ready;
  logic                                               eng_csr_sts_valid;
  chn_sts_t                                           eng_csr_sts;
  logic           [NUM_TABLES-1:0][        OCC_W-1:0] eng_csr_occupancy;
  logic                                               eng_hash_probe_valid;
  chn_probe_t                                         eng_hash_probe;
  logic                                               eng_adm_probe_waiting;
  chn_tbl_wr_t                                        eng_tbl_wr;
  logic           [NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] eng_tbl_sync_bits;
  chn_ovf_wr_t                                        eng_ovf_wr;
  logic                                               eng_gen;
  chn_desc_t      [NUM_TABLES-1:0]                    eng_tbl_desc;
  chn_eng_state_e                                     eng_state;
  logic                                               s_hdr_tready;
  logic                                               adm_ext_valid_s1;
  logic                                               adm_ext_gen_s1;
  logic           [HDR_DATA_W-1:0]                    adm_ext_data_s1;
  chn_hdr_user_t                                      adm_ext_user_s1;

  chn_update_engine #(
      .NUM_TABLES      (NUM_TABLES),
      .ROWS_PER_WAY    (ROWS_PER_WAY),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_engine (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_done            (init_done),
      .csr_eng_cmd_valid    (csr_eng_cmd_valid),
      .eng_csr_cmd_ready    (eng_csr_cmd_ready),
      .csr_eng_cmd          (csr_eng_cmd),
      .eng_csr_sts_valid    (eng_csr_sts_valid),
      .csr_eng_sts_ready    (csr_eng_sts_ready),
      .eng_csr_sts          (eng_csr_sts),
      .csr_eng_kick_bound   (csr_eng_kick_bound),
      .eng_csr_occupancy    (eng_csr_occupancy),
      .eng_hash_probe_valid (eng_hash_probe_valid),
      .hash_eng_probe_ready (hash_eng_probe_ready),
      .eng_hash_probe       (eng_hash_probe),
      .eng_adm_probe_waiting(eng_adm_probe_waiting),
      .probe_rsp_valid_s21  (probe_rsp_valid_s21),
      .tbl_eng_rsp_s21      (tbl_eng_rsp_s21),
      .ovf_eng_match_s21    (ovf_eng_match_s21),
      .ovf_eng_valid        (ovf_eng_valid),
      .eng_tbl_wr           (eng_tbl_wr),
      .eng_tbl_sync_bits    (eng_tbl_sync_bits),
      .eng_ovf_wr           (eng_ovf_wr),
      .eng_gen              (eng_gen),
      .eng_tbl_desc         (eng_tbl_desc),
      .eng_state            (eng_state)
  );

  // Header data plays no part in the generation tag.
  chn_admission u_admission (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_hdr_tvalid         (s_hdr_tvalid),
      .s_hdr_tready         (s_hdr_tready),
      .s_hdr_tdata          ('0),
      .s_hdr_tuser          ('0),
      .init_done            (init_done),
      .eng_adm_gen          (eng_gen),
      .eng_adm_probe_waiting(eng_adm_probe_waiting),
      .res_adm_credit_return(res_adm_credit_return),
      .adm_ext_valid_s1     (adm_ext_valid_s1),
      .adm_ext_gen_s1       (adm_ext_gen_s1),
      .adm_ext_data_s1      (adm_ext_data_s1),
      .adm_ext_user_s1      (adm_ext_user_s1)
  );

  // ---------------------------------------------------------------------------
  // PROBES IN FLIGHT
  // ---------------------------------------------------------------------------
  logic                 probe_accept;
  logic [PROBE_LAT-1:0] accept_q;  // accepts of the last PROBE_LAT cycles
  logic                 probe_row_mode_q;  // the probe being answered
  logic [    ROW_W-1:0] probe_row_q;
  logic                 probe_readback_way_q;
  logic [          1:0] probe_readback_slot_q;
  logic                 probe_pending;

  assign probe_accept  = eng_hash_probe_valid && hash_eng_probe_ready;
  assign probe_pending = eng_hash_probe_valid || (accept_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= '0;
    end else begin
      accept_q <= {accept_q[PROBE_LAT-2:0], probe_accept};
    end
  end

  always_ff @(posedge clk) begin
    if (probe_accept) begin
      probe_row_mode_q      <= eng_hash_probe.row_mode;
      probe_row_q           <= eng_hash_probe.row;
      probe_readback_way_q  <= eng_hash_probe.readback_way;
      probe_readback_slot_q <= eng_hash_probe.readback_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKED SLOT
  // ---------------------------------------------------------------------------
  // The slot starts with any contents and then follows the engine's writes.
  chn_entry_t track_q;
  chn_entry_t track_d;
  logic       write_entry;  // entry write: key, priority, rule index
  logic       write_at_track;  // entry or clear write of the tracked slot
  logic       write_table;  // entry or clear write in the tracked table

  assign write_table = eng_tbl_wr.en && !eng_tbl_wr.sync && (eng_tbl_wr.table_id == track_table);
  assign write_entry = write_table && eng_tbl_wr.entry_en;
  assign write_at_track = write_table && (eng_tbl_wr.way == track_way)
      && (eng_tbl_wr.row[ROW_BITS-1:0] == track_row) && (eng_tbl_wr.slot == track_slot);

  always_comb begin
    track_d = track_q;
    if (eng_tbl_wr.en && eng_tbl_wr.sync && (eng_tbl_wr.row[ROW_BITS-1:0] == track_row)) begin
      for (int unsigned gen = 0; gen < NUM_GENS; gen++) begin
        if (eng_tbl_wr.valid_en[gen]) begin
          track_d.valid[gen] = eng_tbl_sync_bits[track_table][{track_way, track_slot}];
        end
      end
    end
    if (write_at_track) begin
      if (eng_tbl_wr.entry_en) begin
        track_d.key  = eng_tbl_wr.entry.key;
        track_d.prio = eng_tbl_wr.entry.prio;
        track_d.rule = eng_tbl_wr.entry.rule;
      end
      for (int unsigned gen = 0; gen < NUM_GENS; gen++) begin
        if (eng_tbl_wr.valid_en[gen]) begin
          track_d.valid[gen] = eng_tbl_wr.entry.valid[gen];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= track_entry_at_reset;
    end else begin
      track_q <= track_d;
    end
  end

  // A copy is an entry write of the tracked rule, both generation bits
  // included, into another slot of the same table. It stops counting when
  // that slot is written again or the tracked slot changes.
  logic                copy_q;
  logic                copy_way_q;
  logic [ROW_BITS-1:0] copy_row_q;
  logic [         1:0] copy_slot_q;
  logic                copy_write;
  logic                copy_touched;

  assign copy_write = write_entry && !write_at_track && (eng_tbl_wr.valid_en == '1)
      && (eng_tbl_wr.entry == track_q) && (track_q.valid != '0);
  assign copy_touched = eng_tbl_wr.en && (eng_tbl_wr.row[ROW_BITS-1:0] == copy_row_q)
      && (eng_tbl_wr.sync || (write_table && (eng_tbl_wr.way == copy_way_q)
                              && (eng_tbl_wr.slot == copy_slot_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= 1'b0;
    end else if (copy_write) begin
      copy_q <= 1'b1;
    end else if (copy_touched || (track_d != track_q)) begin
      copy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_write) begin
      copy_way_q  <= eng_tbl_wr.way;
      copy_row_q  <= eng_tbl_wr.row[ROW_BITS-1:0];
      copy_slot_q <= eng_tbl_wr.slot;
    end
  end

  // ---------------------------------------------------------------------------
  // GENERATION, DRAIN AND COMMANDS
  // ---------------------------------------------------------------------------
  logic               gen_prev_q;
  logic               flip;
  logic [SINCE_W-1:0] since_flip_q;
  logic [SINCE_W-1:0] since_flip;  // cycles since the flip, zero in its cycle
  logic               header_accept;
  logic               header_gen_q;
  logic               cmd_accept;
  logic               sts_push;
  logic               outstanding_q;  // accepted command without its status
  logic [        3:0] opcode_q;
  logic               flipped_q;  // the command has flipped the generation

  assign flip = eng_gen != gen_prev_q;
  assign since_flip = flip ? '0 : since_flip_q;
  assign header_accept = s_hdr_tvalid && s_hdr_tready;
  assign cmd_accept = csr_eng_cmd_valid && eng_csr_cmd_ready;
  assign sts_push = eng_csr_sts_valid && csr_eng_sts_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_prev_q    <= 1'b0;
      since_flip_q  <= SINCE_W'(DRAIN_CYCLES);
      outstanding_q <= 1'b0;
      flipped_q     <= 1'b0;
    end else begin
      gen_prev_q <= eng_gen;
      if (since_flip < SINCE_W'(DRAIN_CYCLES)) begin
        since_flip_q <= since_flip + 1'b1;
      end else begin
        since_flip_q <= SINCE_W'(DRAIN_CYCLES);
      end
      if (cmd_accept) begin
        outstanding_q <= 1'b1;
      end else if (sts_push) begin
        outstanding_q <= 1'b0;
      end
      if (cmd_accept) begin
        flipped_q <= 1'b0;
      end else if (flip) begin
        flipped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_accept) begin
      header_gen_q <= eng_gen;
    end
    if (cmd_accept) begin
      opcode_q <= csr_eng_cmd.opcode;
    end
  end

  // ---------------------------------------------------------------------------
  // STEP PROGRESS
  // ---------------------------------------------------------------------------
  // Every step change goes down this order except the three loops: the kick
  // walk, the moves and the sync rows, each with its own bound.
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

  chn_eng_step_e            step;
  chn_eng_step_e            step_prev_q;
  logic [ KICK_BOUND_W-1:0] kick_steps_prev_q;
  logic [ KICK_BOUND_W-1:0] kick_bound_prev_q;
  logic [ PATH_INDEX_W-1:0] move_index_prev_q;
  logic [ ROWS_PER_WAY-1:0] dirty_prev_q;
  logic [DIRTY_COUNT_W-1:0] dirty_count;
  logic [DIRTY_COUNT_W-1:0] dirty_at_issue_q;
  logic                     sync_issued_q;  // a sync probe of this commit was issued
  logic [     ROW_BITS-1:0] issued_row_q;
  logic [              2:0] sync_cycles_q;
  logic                     step_changed;
  logic [              4:0] rank;
  logic [              4:0] rank_prev;
  logic                     one_cycle_step;
  logic                     probe_wait_step;

  assign step = u_engine.step_q;
  assign step_changed = step != step_prev_q;
  assign rank = step_rank(step);
  assign rank_prev = step_rank(step_prev_q);
  assign one_cycle_step = (step == STEP_DECODE) || (step == STEP_DECIDE)
      || (step == STEP_KICK_CHECK) || (step == STEP_KICK_DECIDE) || (step == STEP_SPILL)
      || (step == STEP_MOVE_ISSUE) || (step == STEP_MOVE_WRITE) || (step == STEP_MOVE_LAST)
      || (step == STEP_WRITE);
  assign probe_wait_step = (step == STEP_PROBE) || (step == STEP_KICK_PROBE)
      || (step == STEP_MOVE_READ) || (step == STEP_SYNC_WAIT);

  always_comb begin
    dirty_count = '0;
    for (int unsigned row = 0; row < ROWS_PER_WAY; row++) begin
      dirty_count = dirty_count + DIRTY_COUNT_W'(u_engine.dirty_rows[row]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_prev_q   <= STEP_INIT;
      sync_cycles_q <= '0;
      sync_issued_q <= 1'b0;
    end else begin
      step_prev_q <= step;
      if (step == STEP_SYNC_WAIT) begin
        sync_issued_q <= 1'b1;
      end else if (step != STEP_SYNC) begin
        sync_issued_q <= 1'b0;
      end
      if (step == STEP_SYNC && sync_cycles_q < 3'(SYNC_WAIT_MAX + 1)) begin
        sync_cycles_q <= sync_cycles_q + 1'b1;
      end else if (step != STEP_SYNC) begin
        sync_cycles_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    kick_steps_prev_q <= u_engine.kick_steps;
    kick_bound_prev_q <= u_engine.kick_bound;
    move_index_prev_q <= u_engine.move_index_q;
    dirty_prev_q      <= u_engine.dirty_rows;
    if (step_prev_q == STEP_SYNC && step == STEP_SYNC_WAIT) begin
      dirty_at_issue_q <= dirty_count;
      issued_row_q     <= u_engine.probe_q.row[ROW_BITS-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT RULES
  // ---------------------------------------------------------------------------
  // The first-cycle flag is the one harness flop that starts from an initial
  // value, because the solver needs a known first state to apply the reset.
  /* verilator lint_off PROCASSINIT */
  logic                started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                init_done_q;
  logic [ TABLE_W-1:0] track_table_q;
  logic                track_way_q;
  logic [ROW_BITS-1:0] track_row_q;
  logic [         1:0] track_slot_q;

  always_ff @(posedge clk) begin
    started_q     <= 1'b1;
    init_done_q   <= init_done && rst_n;
    track_table_q <= track_table;
    track_way_q   <= track_way;
    track_row_q   <= track_row;
    track_slot_q  <= track_slot;
  end

  always @(posedge clk) begin
    // Reset: the block starts from reset
    if (!started_q) begin
      assume (!rst_n);
    end

    // tracked slot, fixed for the run and inside a table of the build
    assume (32'(track_table) < NUM_TABLES);
    if (started_q) begin
      assume (track_table == track_table_q && track_way == track_way_q
              && track_row == track_row_q && track_slot == track_slot_q);
    end

    // Reset: the tables initialize after the release, and stay ready
    if (!rst_n) begin
      assume (!init_done);
    end
    if (rst_n && init_done_q) begin
      assume (init_done);
    end

    // Architecture, Pipeline: a probe accepted in s16 is answered in s21
    assume (probe_rsp_valid_s21 == accept_q[PROBE_LAT-1]);

    if (probe_rsp_valid_s21) begin
      for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
        for (int unsigned way = 0; way < NUM_WAYS; way++) begin
          // Parameters: a row index lies below ROWS_PER_WAY
          assume (32'(tbl_eng_rsp_s21[table_index].row[way]) < ROWS_PER_WAY);

          // Same-row read and write: a row probe reads its row in every
          // table and way
          if (probe_row_mode_q) begin
            assume (tbl_eng_rsp_s21[table_index].row[way] == probe_row_q);
          end
        end
      end

      // Same-row read and write: a read sees every write made at its own
      // edge or before it, so the tracked slot answers with its contents
      if (tbl_eng_rsp_s21[track_table].row[track_way][ROW_BITS-1:0] == track_row) begin
        assume (tbl_eng_rsp_s21[track_table].valid[track_way][track_slot] == track_q.valid);
        if (probe_readback_way_q == track_way && probe_readback_slot_q == track_slot) begin
          assume (tbl_eng_rsp_s21[track_table].readback == track_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // MOVES
      // A write over a slot that holds a rule, by an entry write or by any
      // write of a table insert, replaces the rule only when a copy of it,
      // with both generation bits, is already in another slot of the table,
      // so the rule is never in neither slot.
      if (write_at_track && (eng_tbl_wr.entry_en || opcode_q == OP_TABLE_INSERT)
          && (track_q.valid != '0) && (track_d != track_q)) begin
        assert (copy_q);
      end

      // GENERATION
      // Each header carries the generation of its admission cycle, so a flip
      // falls between two headers.
      if (adm_ext_valid_s1) begin
        assert (adm_ext_gen_s1 == header_gen_q);
      end
      // Only a commit flips, once, and never with a probe in flight.
      if (flip) begin
        assert (outstanding_q && opcode_q == OP_COMMIT && !flipped_q);
        assert (!probe_pending);
      end
      if (sts_push && opcode_q == OP_COMMIT) begin
        assert (flipped_q);
      end

      // DRAIN
      // No write can change a bit of the old generation until DRAIN_CYCLES
      // cycles have passed since the flip.
      if (eng_tbl_wr.en && (eng_tbl_wr.entry_en || eng_tbl_wr.valid_en[!eng_gen])) begin
        assert (since_flip >= SINCE_W'(DRAIN_CYCLES));
      end
      if (eng_ovf_wr.en && (eng_ovf_wr.entry_en || eng_ovf_wr.valid_en[!eng_gen])) begin
        assert (since_flip >= SINCE_W'(DRAIN_CYCLES));
      end

      // STATUS
      // One status for each accepted command and none without one.
      if (cmd_accept) begin
        assert (!outstanding_q);
      end
      if (sts_push) begin
        assert (outstanding_q);
      end

      // Progress to the status: steps go down the rank order except in the
      // three bounded loops, and every step ends.
      if (step_changed) begin
        assert ((rank < rank_prev)
                || (step_prev_q == STEP_KICK_DECIDE && step == STEP_KICK_PROBE)
                || (step_prev_q == STEP_MOVE_WRITE && step == STEP_MOVE_ISSUE)
                || (step_prev_q == STEP_SYNC_WAIT && step == STEP_SYNC)
                || (step_prev_q == STEP_STATUS && step == STEP_IDLE)
                || (step_prev_q == STEP_IDLE && step == STEP_DECODE)
                || (step_prev_q == STEP_INIT && step == STEP_IDLE));
      end
      if (step_prev_q == STEP_KICK_DECIDE && step == STEP_KICK_PROBE) begin
        assert (u_engine.kick_steps == kick_steps_prev_q + 1'b1);
      end
      if (step_prev_q != STEP_DECODE) begin
        assert (u_engine.kick_bound == kick_bound_prev_q);
        assert (u_engine.kick_steps >= kick_steps_prev_q);
      end
      assert (u_engine.kick_steps <= u_engine.kick_bound);
      assert (u_engine.kick_bound <= KICK_BOUND_W'(KICK_BOUND_MAX));
      if (step_prev_q == STEP_MOVE_WRITE && step == STEP_MOVE_ISSUE) begin
        assert (move_index_prev_q != '0 && u_engine.move_index_q == move_index_prev_q - 1'b1);
      end
      if (step_prev_q != STEP_KICK_DECIDE && step_prev_q != STEP_MOVE_WRITE) begin
        assert (u_engine.move_index_q == move_index_prev_q);
      end
      if (step_prev_q == STEP_SYNC || step_prev_q == STEP_SYNC_WAIT) begin
        assert ((u_engine.dirty_rows & ~dirty_prev_q) == '0);
      end
      if (step_prev_q == STEP_SYNC && step == STEP_SYNC_WAIT && sync_issued_q) begin
        assert (dirty_count < dirty_at_issue_q);
      end
      if (one_cycle_step) begin
        assert (step_prev_q != step);
      end
      if (probe_wait_step) begin
        assert (probe_pending);
      end
      if (probe_wait_step && probe_rsp_valid_s21) begin
        assert (u_engine.step_d != step);
      end
      if (step == STEP_DRAIN) begin
        assert (since_flip < SINCE_W'(DRAIN_CYCLES));
      end
      assert (sync_cycles_q <= 3'(SYNC_WAIT_MAX));
    end
  end

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // Facts of the engine that the properties above rest on, proved with them.
  logic                                                                 in_kick_decision;
  logic                                                                 in_move;
  logic                                                                 move_dest_at_track;
  logic                                                                 read_loc_at_track;
  logic                                                                 track_table_used;
  chn_probe_t                                                           probe;
  logic          [KICK_BOUND_W-1:0]                                     path_length;
  logic                                                                 last_path_way;
  chn_slot_loc_t                                                        move_dest;
  chn_slot_loc_t                                                        path_read_loc;
  logic          [    NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0][NUM_GENS-1:0] rsp_valid;
  logic          [    NUM_WAYS-1:0][           ROW_W-1:0]               rsp_row;

  assign probe = u_engine.probe_q;
  assign path_length = u_engine.u_kick.u_kick_path.length_q;
  assign last_path_way = u_engine.u_kick.u_kick_path.entry_q[PATH_INDEX_W'(path_length-1'b1)].way;
  assign move_dest = u_engine.move_dest;
  assign path_read_loc = u_engine.path_read_loc;
  assign rsp_valid = u_engine.u_response.rsp_q.valid;
  assign rsp_row = u_engine.u_response.rsp_q.row;
  assign track_table_used = u_engine.cmd_table_id == track_table;
  assign in_kick_decision = (step == STEP_DECIDE) || (step == STEP_KICK_CHECK)
      || (step == STEP_KICK_DECIDE) || (step == STEP_MOVE_WRITE);
  assign in_move = (step == STEP_MOVE_ISSUE) || (step == STEP_MOVE_READ)
      || (step == STEP_MOVE_WRITE) || (step == STEP_MOVE_LAST);
  assign move_dest_at_track = track_table_used && (move_dest.way == track_way)
      && (move_dest.row[ROW_BITS-1:0] == track_row) && (move_dest.slot == track_slot);
  assign read_loc_at_track = track_table_used && (path_read_loc.way == track_way)
      && (path_read_loc.row[ROW_BITS-1:0] == track_row) && (path_read_loc.slot == track_slot);

  always @(posedge clk) begin
    if (rst_n) begin
      // the step encodings above against the state the engine reports
      assert ((step == STEP_INIT) == (eng_state == ENG_INIT));
      assert ((step == STEP_IDLE) == (eng_state == ENG_IDLE));
      assert ((step == STEP_DRAIN) == (eng_state == ENG_DRAIN));
      assert ((step == STEP_STATUS) == (eng_state == ENG_STATUS));
      assert ((step == STEP_SYNC || step == STEP_SYNC_WAIT) == (eng_state == ENG_SYNC));
      assert ((step == STEP_KICK_PROBE || step == STEP_KICK_CHECK || step == STEP_KICK_DECIDE)
              == (eng_state == ENG_KICK));
      assert (in_move == (eng_state == ENG_MOVE));
      assert ((step == STEP_SPILL || step == STEP_WRITE) == (eng_state == ENG_WRITE));

      // command in the engine
      assert ((step == STEP_INIT || step == STEP_IDLE) == !outstanding_q);
      if (outstanding_q) begin
        assert (opcode_q == u_engine.u_command.cmd_q.opcode);
      end
      if (step != STEP_INIT && step != STEP_IDLE && step != STEP_DECODE
          && step != STEP_STATUS) begin
        assert (!u_engine.cmd_invalid);
      end
      if (step == STEP_DECODE) begin
        assert (!flipped_q);
      end
      if (step == STEP_KICK_PROBE || step == STEP_KICK_CHECK || step == STEP_KICK_DECIDE
          || step == STEP_SPILL || in_move) begin
        assert (opcode_q == OP_TABLE_INSERT);
      end
      if (step == STEP_PROBE || step == STEP_DECIDE || step == STEP_WRITE) begin
        assert (opcode_q == OP_TABLE_INSERT || opcode_q == OP_TABLE_DELETE
                || opcode_q == OP_OVF_INSERT || opcode_q == OP_OVF_DELETE);
      end
      if (step == STEP_DRAIN || step == STEP_SYNC || step == STEP_SYNC_WAIT) begin
        assert (opcode_q == OP_COMMIT);
        assert (flipped_q || flip);
      end
      if (step == STEP_STATUS && opcode_q == OP_COMMIT) begin
        assert (flipped_q);
      end

      // probes
      if (probe_pending) begin
        assert (probe_wait_step);
      end
      if (accept_q != '0) begin
        assert (!eng_hash_probe_valid && (accept_q & (accept_q - 1'b1)) == '0);
        assert (probe_row_mode_q == probe.row_mode && probe_row_q == probe.row
                && probe_readback_way_q == probe.readback_way
                && probe_readback_slot_q == probe.readback_slot);
      end
      if (step == STEP_MOVE_READ) begin
        assert (probe.row_mode && probe.row == path_read_loc.row
                && probe.readback_way == path_read_loc.way
                && probe.readback_slot == path_read_loc.slot);
      end
      if (step == STEP_SYNC_WAIT) begin
        assert (probe.row_mode && 32'(probe.row) < ROWS_PER_WAY);
      end
      if (step == STEP_SYNC_WAIT && step_prev_q == STEP_SYNC_WAIT) begin
        assert (probe.row[ROW_BITS-1:0] == issued_row_q);
      end

      // drain and writes around a commit
      if (step == STEP_DRAIN) begin
        assert (since_flip == SINCE_W'(u_engine.u_commit.drain_count_q));
      end else begin
        assert (since_flip == SINCE_W'(DRAIN_CYCLES));
      end
      if (step == STEP_IDLE || step == STEP_DECODE || step == STEP_DRAIN
          || step == STEP_STATUS) begin
        assert (!eng_tbl_wr.en);
      end
      if (step == STEP_IDLE || step == STEP_DECODE || step == STEP_DRAIN) begin
        assert (!u_engine.u_commit.wrote_q);
      end
      if (step == STEP_DECODE || step == STEP_DRAIN) begin
        assert (!u_engine.u_commit.group_new_q);
      end

      // dirty-row search
      for (int unsigned group = 0; group < ROWS_PER_WAY / 4; group++) begin
        assert (u_engine.u_commit.group_dirty_q[group] == (u_engine.dirty_rows[group*4+:4] != '0));
      end
      if (!u_engine.u_commit.wrote_q) begin
        assert (u_engine.u_commit.group_found_q == (u_engine.u_commit.group_dirty_q != '0));
        if (u_engine.u_commit.group_found_q) begin
          assert (u_engine.u_commit.group_dirty_q[u_engine.u_commit.group_q]);
        end
      end
      if (!u_engine.u_commit.wrote_q && !u_engine.u_commit.group_new_q) begin
        assert (u_engine.u_commit.row_found_q == u_engine.u_commit.group_found_q);
        if (u_engine.u_commit.row_found_q) begin
          assert (u_engine.dirty_rows[u_engine.u_commit.row_q[ROW_BITS-1:0]]);
          assert (32'(u_engine.u_commit.row_q) < ROWS_PER_WAY);
        end
      end
      if (step == STEP_SYNC) begin
        assert (sync_cycles_q == '0 || !eng_tbl_wr.en);
        if (sync_cycles_q == 3'd1) begin
          assert (u_engine.u_commit.wrote_q || !u_engine.u_commit.group_new_q);
        end
        if (sync_cycles_q >= 3'd2) begin
          assert (!u_engine.u_commit.wrote_q);
        end
        if (sync_cycles_q >= 3'd3) begin
          assert (!u_engine.u_commit.group_new_q);
        end
      end
      if ((step == STEP_SYNC || step == STEP_SYNC_WAIT) && sync_issued_q) begin
        if (u_engine.dirty_rows[issued_row_q]) begin
          assert (dirty_count == dirty_at_issue_q);
        end else begin
          assert (dirty_count < dirty_at_issue_q);
        end
      end
      if (step == STEP_SYNC && sync_issued_q) begin
        assert (!u_engine.dirty_rows[issued_row_q]
                || (eng_tbl_wr.en && eng_tbl_wr.sync
                    && eng_tbl_wr.row[ROW_BITS-1:0] == issued_row_q && sync_cycles_q == '0));
      end
      if (step == STEP_SYNC_WAIT && step_prev_q == STEP_SYNC_WAIT) begin
        assert (u_engine.dirty_rows[issued_row_q]);
      end

      // kick path: live entries from zero, ways alternating along the path
      for (int unsigned index = 0; index < KICK_BOUND_MAX; index++) begin
        assert (u_engine.u_kick.u_kick_path.live_q[index]
                == (index < 32'(u_engine.u_kick.u_kick_path.length_q)));
      end
      for (int unsigned index = 1; index < KICK_BOUND_MAX; index++) begin
        if (u_engine.u_kick.u_kick_path.live_q[index]) begin
          assert (u_engine.u_kick.u_kick_path.entry_q[index].way
                  != u_engine.u_kick.u_kick_path.entry_q[index-1].way);
        end
      end
      assert (path_length <= u_engine.kick_steps);
      if (step == STEP_PROBE || step == STEP_DECIDE) begin
        assert (path_length == '0);
      end
      if (step == STEP_KICK_PROBE || step == STEP_KICK_CHECK || step == STEP_KICK_DECIDE) begin
        assert (path_length != '0 && path_length <= KICK_BOUND_W'(KICK_BOUND_MAX));
        assert (u_engine.u_kick.kick_way_q == last_path_way);
        assert (probe.readback_way == !u_engine.u_kick.kick_way_q);
      end
      if (step == STEP_MOVE_ISSUE || step == STEP_MOVE_READ || step == STEP_MOVE_WRITE) begin
        assert (KICK_BOUND_W'(u_engine.move_index_q) < path_length);
        assert (move_dest.way != path_read_loc.way);
      end

      // moves against the tracked slot
      if (in_kick_decision && track_table_used
          && (rsp_row[track_way][ROW_BITS-1:0] == track_row)) begin
        assert (rsp_valid[track_way][track_slot] == track_q.valid);
      end
      if (step == STEP_MOVE_WRITE && read_loc_at_track) begin
        assert (u_engine.rsp_readback == track_q);
      end
      if (in_move && move_dest_at_track) begin
        assert (track_q.valid == '0 || copy_q || copy_write);
      end
      if (copy_q) begin
        assert (!(copy_way_q == track_way && copy_row_q == track_row && copy_slot_q == track_slot));
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */
