// Assertions bound into the update engine.
// Disable terms sample the reset on the clock, and only some struct fields are checked.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module chn_update_engine_checker
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES   = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              init_done,
    input logic                              csr_eng_cmd_valid,
    input logic                              eng_csr_cmd_ready,
    input logic                              eng_csr_sts_valid,
    input logic                              csr_eng_sts_ready,
    input chn_sts_t                          eng_csr_sts,
    input logic                              eng_hash_probe_valid,
    input logic                              hash_eng_probe_ready,
    input chn_probe_t                        eng_hash_probe,
    input logic                              eng_adm_probe_waiting,
    input logic                              probe_rsp_valid_s21,
    input chn_tbl_wr_t                       eng_tbl_wr,
    input chn_ovf_wr_t                       eng_ovf_wr,
    input logic                              eng_gen,
    input chn_desc_t      [  NUM_TABLES-1:0] eng_tbl_desc,
    input chn_eng_state_e                    eng_state,
    // engine internals
    input logic           [ROWS_PER_WAY-1:0] dirty_rows,
    input logic           [KICK_BOUND_W-1:0] path_length,
    input logic           [KICK_BOUND_W-1:0] kick_steps,
    input logic           [KICK_BOUND_W-1:0] kick_bound
);

  localparam int unsigned ROW_BITS = $clog2(ROWS_PER_WAY);
  localparam int unsigned SINCE_W = $clog2(DRAIN_CYCLES + 2);

  logic                              tbl_sync;
  logic                              ovf_sync;
  logic                              entry_write;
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
  logic                              entry_write_q;
  logic                              desc_changed_q;
  chn_probe_t                        probe_prev_q;
  chn_sts_t                          sts_prev_q;
  logic           [ROWS_PER_WAY-1:0] dirty_prev_q;
  logic           [    ROW_BITS-1:0] write_row_q;
  chn_desc_t      [  NUM_TABLES-1:0] desc_prev_q;
  chn_eng_state_e                    state_prev_q;

  assign tbl_sync = eng_tbl_wr.en && eng_tbl_wr.sync;
  assign ovf_sync = eng_ovf_wr.en && eng_ovf_wr.sync;
  assign entry_write = eng_tbl_wr.en && !eng_tbl_wr.sync;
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
      entry_write_q <= 1'b0;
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
      entry_write_q <= entry_write;
      desc_changed_q <= desc_changed;
      desc_prev_q <= eng_tbl_desc;
      state_prev_q <= eng_state;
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
  assert property (@(posedge clk) disable iff (!rst_n) entry_write_q |-> dirty_rows[write_row_q]);

  a_sync_probes_dirty_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state == ENG_SYNC && eng_hash_probe_valid
      |-> eng_hash_probe.row_mode && dirty_rows[eng_hash_probe.row[ROW_BITS-1:0]]);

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

  // The mask registers in mask-and-hash follow a descriptor one cycle later.
  a_desc_settles_before_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_changed || desc_changed_q |-> !eng_hash_probe_valid);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind chn_update_engine chn_update_engine_checker #(
    .NUM_TABLES  (NUM_TABLES),
    .ROWS_PER_WAY(ROWS_PER_WAY)
) u_checker (.*);
