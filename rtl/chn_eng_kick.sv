// Cuckoo kick walk: victim choice, step bound, path store and the move position.
module chn_eng_kick
  import chn_acl_pkg::*;
#(
    localparam int unsigned PATH_INDEX_W = $clog2(KICK_BOUND_MAX)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // bound sampled as a command starts
    input  logic                                         start,
    input  logic          [ KICK_BOUND_W-1:0]            csr_eng_kick_bound,
    output logic          [ KICK_BOUND_W-1:0]            kick_bound,
    output logic          [ KICK_BOUND_W-1:0]            kick_steps,
    // victim choice, one step each
    input  logic                                         victim_step,
    output logic                                         random_way,
    output logic          [              1:0]            random_slot,
    // captured response of the last probe
    input  logic          [     NUM_WAYS-1:0][ROW_W-1:0] rsp_row,
    input  logic          [SLOTS_PER_ROW-1:0]            slot_free,
    input  logic                                         readback_way,
    input  logic          [              1:0]            readback_slot,
    output logic                                         alt_has_free,
    output chn_slot_loc_t                                alt_loc,
    // path of victims
    input  logic                                         path_clear,
    input  logic                                         path_push,
    input  logic                                         path_query,
    output logic          [ KICK_BOUND_W-1:0]            path_length,
    output logic                                         victim_on_path,
    // execution, last path entry first
    input  logic                                         kick_way_load,
    input  logic                                         move_dest_load,
    input  chn_slot_loc_t                                move_dest_d,
    input  logic                                         move_index_load,
    input  logic          [ PATH_INDEX_W-1:0]            move_index_d,
    output chn_slot_loc_t                                move_dest,
    output logic          [ PATH_INDEX_W-1:0]            move_index,
    output chn_slot_loc_t                                path_read_loc
);

  localparam logic [15:0] LFSR_TAPS = 16'hB400;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;

  logic          [            15:0] lfsr_q;
  logic          [KICK_BOUND_W-1:0] kick_bound_q;
  logic          [KICK_BOUND_W-1:0] kick_steps_q;
  logic                             kick_way_q;  // way of the homeless entry
  chn_slot_loc_t                    move_dest_q;
  logic          [PATH_INDEX_W-1:0] move_index_q;

  // VICTIM CHOICE AND STEP BOUND
  // Every victim choice is a step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= LFSR_SEED;
      kick_bound_q <= '0;
      kick_steps_q <= '0;
    end else begin
      if (victim_step) begin
        lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LFSR_TAPS : '0);
      end
      if (start) begin
        kick_bound_q <= (csr_eng_kick_bound > KICK_BOUND_W'(KICK_BOUND_MAX)) ?
            KICK_BOUND_W'(KICK_BOUND_MAX) : csr_eng_kick_bound;
        kick_steps_q <= '0;
      end else if (victim_step) begin
        kick_steps_q <= kick_steps_q + 1'b1;
      end
    end
  end

  assign kick_bound  = kick_bound_q;
  assign kick_steps  = kick_steps_q;
  assign random_way  = lfsr_q[0];
  assign random_slot = lfsr_q[2:1];

  // VICTIM AND ALTERNATE SLOT
  // The victim sits at the readback location of the last probe, and the
  // homeless entry may only go to its other way.
  chn_slot_loc_t                        victim_loc;
  logic                                 alt_way;
  logic          [SLOTS_PER_BUCKET-1:0] alt_free;
  logic          [                 1:0] alt_free_slot;

  assign victim_loc = '{way: readback_way, row: rsp_row[readback_way], slot: readback_slot};

  assign alt_way = !kick_way_q;
  assign alt_free = slot_free[alt_way*SLOTS_PER_BUCKET+:SLOTS_PER_BUCKET];
  assign alt_free_slot = alt_free[0] ? 2'd0 : alt_free[1] ? 2'd1 : alt_free[2] ? 2'd2 : 2'd3;
  assign alt_has_free = |alt_free;
  assign alt_loc = '{way: alt_way, row: rsp_row[alt_way], slot: alt_free_slot};

  // PATH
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
      .query_hit_q(victim_on_path),
      .read_index (move_index_q),
      .read_way   (path_read_loc.way),
      .read_row   (path_read_loc.row),
      .read_slot  (path_read_loc.slot)
  );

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

  assign move_dest  = move_dest_q;
  assign move_index = move_index_q;

endmodule
