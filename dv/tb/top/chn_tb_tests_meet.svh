// REGISTER ACCESSES THAT MEET
class chn_tb_meet_test extends chn_tb_gaps_test;
  localparam int unsigned RESPONSE_DELAY = 2;  // write response after the later handshake
  localparam int unsigned READ_DELAY = 3;  // read data after the address handshake
  localparam int unsigned BASE_DELAY = 3;
  localparam int unsigned ENGINE_IDLE = 1;
  localparam int unsigned ENGINE_PROBE = 2;
  localparam int unsigned ENGINE_STATUS_PUSH = 8;
  localparam int unsigned DESC_TABLE = 1;
  localparam int unsigned LAYOUT_TABLE = 0;
  localparam int unsigned INSERT_TABLE = 2;
  localparam int unsigned HOLD_TABLE = 3;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_KEY1 = REG_CMD_KEY0 + 12'h4;
  localparam int unsigned POLL_LIMIT = 64;
  localparam int unsigned QUIET_CYCLES = 32;
  localparam int unsigned FEED_AHEAD = 4;  // headers queued ahead of the source
  localparam int unsigned ACTION_GAP = 64;  // cycles between EXC_ACTION writes
  localparam int unsigned SLOT_PERIOD = 256;  // update slot boundary of the header stream
  localparam int unsigned PUSH_PHASE = 16;  // push of K after a slot boundary
  localparam int unsigned OCCUPANCY_POLLS = 400;
  localparam int unsigned BOUNDARY_TRIALS = 12;
  localparam int unsigned MOVE_INSERTS = 6;

  typedef struct {
    longint unsigned address_cycle;
    longint unsigned data_cycle;
    longint unsigned response_cycle;
    logic [1:0] write_resp;
    longint unsigned read_cycle;
    logic [CSR_DATA_W-1:0] read_data;
    logic [1:0] read_resp;
    longint offset;  // read address handshake minus the later write handshake
  } meet_t;

  typedef struct {
    key_t key;
    int unsigned way;
    int unsigned row;
  } placed_t;

  typedef struct {
    longint unsigned start_cycle;
    longint unsigned first_handshake;
    longint unsigned response_cycle;
    logic [CSR_DATA_W-1:0] previous;
    logic [CSR_DATA_W-1:0] written;
    bit done;
    bit old_edge;  // a header accepted 29 cycles before the first handshake
    bit new_edge;  // a header accepted in the cycle after the response
  } action_meet_t;

  // LAYOUT
  placed_t placed[$];
  int unsigned next_key = 0;
  int unsigned layout_inserts = 0;
  key_t kick_key;
  int unsigned kick_row[WAYS];

  // FIGURES
  int unsigned write_orders = 0;
  longint lowest_offset = 0;
  longint highest_offset = 0;
  int unsigned offsets_seen[longint];
  int unsigned meets = 0;
  int unsigned resets_open = 0;
  int unsigned reset_cycles = 0;
  int unsigned window_headers = 0;
  int unsigned window_new = 0;
  int unsigned pinned_headers = 0;
  int unsigned desc_reads = 0;
  int unsigned desc_new_reads = 0;
  int unsigned occupancy_reads = 0;
  int unsigned occupancy_in_moves = 0;
  int unsigned moving_inserts = 0;

  // TRAFFIC AND EXC_ACTION WRITES
  mailbox #(chn_tb_header) meet_headers;
  mailbox #(chn_tb_result_item) meet_results;
  action_meet_t action_meets[$];
  logic [CSR_DATA_W-1:0] action_base;
  bit feeding = 1'b0;
  longint unsigned slot_boundary = 0;

  // ENGINE WATCH
  // No port shows a status push or a table write. The status push is taken as the engine's
  // status handshake inside the top, and the table writes only aim reads and count them.
  longint unsigned status_pushes[$];
  longint unsigned entry_writes[$];

  function new(chn_tb_env env);
    super.new(env);
    meet_headers = new();
    meet_results = new();
  endfunction

  task run(string name);
    longint unsigned start_cycle;
    if (name != "register_meet") begin
      super.run(name);
      return;
    end
    env.test_name = name;
    env.scoreboard = new(env.vif, model, meet_headers, meet_results);
    env.reset();
    fork
      env.source.run();
      env.scoreboard.run();
      env.watchdog();
      action_tap();
      engine_watch();
      slot_watch();
    join_none
    env.start_sink();
    cpu.wait_init();
    start_cycle = env.vif.cycle;
    write_order();
    value_meet();
    pending_meet();
    empty_strobes();
    unaligned_addresses();
    push_meet();
    pending_against_push();
    pop_against_push();
    set_tuple_reads();
    exc_window();
    kick_bound_meet();
    running_kick_bound();
    occupancy_moves();
    open_at_reset();
    reset_sweep();
    $display("register_meet: %0d write orders, %0d read and write meets at offsets %0d to %0d, %0d resets with an access open (figure)",
             write_orders, meets, lowest_offset, highest_offset, resets_open);
    $display("register_meet: %0d headers across EXC_ACTION writes, %0d pinned to one value, %0d in the open window, %0d of those with the new action (figure)",
             pinned_headers + window_headers, pinned_headers, window_headers, window_new);
    $display("register_meet: %0d TABLE_DESC reads while a set tuple ran, %0d with the new descriptor (figure)",
             desc_reads, desc_new_reads);
    $display("register_meet: %0d OCCUPANCY reads while a command ran, %0d of them between the first and last entry write of %0d inserts with a move (figure)",
             occupancy_reads, occupancy_in_moves, moving_inserts);
    $display("register_meet: reset asserted in %0d cycles of open accesses (figure)", reset_cycles);
    $display("register_meet: %0d cycles (figure)", env.vif.cycle - start_cycle);
    env.finish();
  endtask

  // ---------------------------------------------------------------------------
  // SPLIT ACCESSES
  // ---------------------------------------------------------------------------
  function void check_write(meet_t seen, logic [1:0] resp, string what);
    longint unsigned later = (seen.address_cycle > seen.data_cycle) ? seen.address_cycle :
        seen.data_cycle;
    if (seen.address_cycle == 0 || seen.data_cycle == 0) begin
      chn_tb_report::error($sformatf("%s: write response in cycle %0d before both handshakes (address %0d, data %0d)",
                                     what, seen.response_cycle, seen.address_cycle,
                                     seen.data_cycle));
      return;
    end
    require(seen.response_cycle == later + 64'(RESPONSE_DELAY), $sformatf(
            "%s: bvalid %0d cycles after the later handshake, expected %0d (address %0d, data %0d)",
            what, seen.response_cycle - later, RESPONSE_DELAY, seen.address_cycle,
            seen.data_cycle));
    require(seen.write_resp == resp, $sformatf("%s: write response %0d, expected %0d", what,
                                               seen.write_resp, resp));
  endfunction

  task automatic split_write(logic [CSR_ADDR_W-1:0] addr, logic [CSR_DATA_W-1:0] data,
                             logic [3:0] strb, int unsigned address_delay,
                             int unsigned data_delay, string what);
    meet_t seen;
    cpu.bus.get(1);
    cpu.write_split(addr, data, strb, address_delay, data_delay, seen.write_resp);
    cpu.bus.put(1);
    seen.address_cycle = cpu.address_handshake_cycle;
    seen.data_cycle = cpu.data_handshake_cycle;
    seen.response_cycle = cpu.response_cycle;
    check_write(seen, RESP_OKAY, what);
  endtask

  task automatic split_read(logic [CSR_ADDR_W-1:0] addr, output logic [CSR_DATA_W-1:0] data,
                            input string what);
    logic [1:0] resp;
    cpu.bus.get(1);
    cpu.read_split(addr, 0, data, resp);
    cpu.bus.put(1);
    require(cpu.read_data_cycle == cpu.read_address_cycle + 64'(READ_DELAY), $sformatf(
            "%s: rvalid %0d cycles after the read address handshake, expected %0d", what,
            cpu.read_data_cycle - cpu.read_address_cycle, READ_DELAY));
    require(resp == RESP_OKAY, $sformatf("%s: read response %0d", what, resp));
  endtask

  // A write with its own channel delays meets a read raised read_delay cycles after the call.
  task automatic meet(logic [CSR_ADDR_W-1:0] write_addr, logic [CSR_DATA_W-1:0] data,
                      int unsigned address_delay, int unsigned data_delay,
                      logic [CSR_ADDR_W-1:0] read_addr, int unsigned read_delay,
                      output meet_t seen, input string what);
    longint unsigned later;
    cpu.bus.get(1);
    fork
      cpu.write_split(write_addr, data, 4'hF, address_delay, data_delay, seen.write_resp);
      cpu.read_split(read_addr, read_delay, seen.read_data, seen.read_resp);
    join
    cpu.bus.put(1);
    seen.address_cycle = cpu.address_handshake_cycle;
    seen.data_cycle = cpu.data_handshake_cycle;
    seen.response_cycle = cpu.response_cycle;
    seen.read_cycle = cpu.read_address_cycle;
    check_write(seen, RESP_OKAY, what);
    require(cpu.read_data_cycle == cpu.read_address_cycle + 64'(READ_DELAY), $sformatf(
            "%s: rvalid %0d cycles after the read address handshake", what,
            cpu.read_data_cycle - cpu.read_address_cycle));
    require(seen.read_resp == RESP_OKAY, $sformatf("%s: read response %0d", what, seen.read_resp));
    later = (seen.address_cycle > seen.data_cycle) ? seen.address_cycle : seen.data_cycle;
    seen.offset = longint'(seen.read_cycle) - longint'(later);
    if (meets == 0 || seen.offset < lowest_offset) begin
      lowest_offset = seen.offset;
    end
    if (meets == 0 || seen.offset > highest_offset) begin
      highest_offset = seen.offset;
    end
    offsets_seen[seen.offset]++;
    meets++;
  endtask

  // Channel delays of the write for trial index, address first, data first or together
  function void order_delays(int unsigned index, output int unsigned address_delay,
                             output int unsigned data_delay);
    case (index % 3)
      0: begin
        address_delay = BASE_DELAY;
        data_delay = BASE_DELAY + 2;
      end
      1: begin
        address_delay = BASE_DELAY + 2;
        data_delay = BASE_DELAY;
      end
      default: begin
        address_delay = BASE_DELAY;
        data_delay = BASE_DELAY;
      end
    endcase
  endfunction

  // The read sees the write only when its handshake comes after the later write handshake.
  function void expect_order(meet_t seen, logic [CSR_DATA_W-1:0] old_value,
                             logic [CSR_DATA_W-1:0] new_value, string what);
    logic [CSR_DATA_W-1:0] want = (seen.offset >= 1) ? new_value : old_value;
    require(seen.read_data === want, $sformatf(
            "%s: read at offset %0d (address %0d, data %0d, read %0d) returned %08h, expected %08h",
            what, seen.offset, seen.address_cycle, seen.data_cycle, seen.read_cycle,
            seen.read_data, want));
  endfunction

  function void require_boundary(string what);
    require(offsets_seen.exists(0) && offsets_seen.exists(1), $sformatf(
            "%s: no read met the write at offsets 0 and 1", what));
  endfunction

  // ---------------------------------------------------------------------------
  // WRITE ORDER
  // ---------------------------------------------------------------------------
  task automatic write_order();
    int unsigned delays[6][2] = '{'{0, 0}, '{0, 1}, '{0, 4}, '{1, 0}, '{4, 0}, '{2, 2}};
    logic [CSR_DATA_W-1:0] value;
    logic [CSR_DATA_W-1:0] data;
    string what;
    foreach (delays[index]) begin
      value = $urandom;
      what = $sformatf("CMD_KEY0 write with address after %0d and data after %0d cycles",
                       delays[index][0], delays[index][1]);
      split_write(REG_CMD_KEY0, value, 4'hF, delays[index][0], delays[index][1], what);
      if (delays[index][0] < delays[index][1]) begin
        require(cpu.address_handshake_cycle < cpu.data_handshake_cycle, {
                what, ": address not taken ahead of the data"});
      end else if (delays[index][0] > delays[index][1]) begin
        require(cpu.data_handshake_cycle < cpu.address_handshake_cycle, {
                what, ": data not taken ahead of the address"});
      end
      split_read(REG_CMD_KEY0, data, what);
      require(data === value, $sformatf("%s: reads %08h, expected %08h", what, data, value));
      cpu.stage_value[0] = value;
      cpu.stage_known[0] = 1'b1;
      write_orders++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // READ AND WRITE IN CHOSEN CYCLES
  // ---------------------------------------------------------------------------
  // Reads from two cycles before the later write handshake to three after it.
  task automatic value_meet();
    meet_t seen;
    logic [CSR_DATA_W-1:0] old_value;
    logic [CSR_DATA_W-1:0] new_value;
    int unsigned address_delay;
    int unsigned data_delay;
    int unsigned later;
    int unsigned trial = 0;
    for (int target = -2; target <= 3; target++) begin
      for (int unsigned order = 0; order < 3; order++) begin
        old_value = $urandom;
        new_value = ~old_value;
        cpu.write_reg(REG_CMD_KEY1, old_value);
        order_delays(order, address_delay, data_delay);
        later = (address_delay > data_delay) ? address_delay : data_delay;
        meet(REG_CMD_KEY1, new_value, address_delay, data_delay, REG_CMD_KEY1, 32'(int'(later) + target),
             seen, $sformatf("CMD_KEY1 meet %0d", trial));
        expect_order(seen, old_value, new_value, $sformatf("CMD_KEY1 meet %0d", trial));
        cpu.stage_value[1] = new_value;
        cpu.stage_known[1] = 1'b1;
        trial++;
      end
    end
    require_boundary("CMD_KEY1");
  endtask

  // Pending bit INVALID cleared by a write of one, read around the write
  task automatic pending_meet();
    meet_t seen;
    int unsigned address_delay;
    int unsigned data_delay;
    int unsigned later;
    int unsigned trial = 0;
    offsets_seen.delete();
    for (int target = -1; target <= 2; target++) begin
      for (int unsigned order = 0; order < 3; order++) begin
        set_invalid_pending();
        order_delays(order, address_delay, data_delay);
        later = (address_delay > data_delay) ? address_delay : data_delay;
        meet(REG_IRQ_PENDING, 32'(1) << IRQ_INVALID, address_delay, data_delay, REG_IRQ_PENDING,
             32'(int'(later) + target), seen, $sformatf("IRQ_PENDING clear %0d", trial));
        expect_order(seen, 32'(1) << IRQ_INVALID, 32'h0, $sformatf("IRQ_PENDING clear %0d", trial));
        trial++;
      end
    end
    require_boundary("IRQ_PENDING");
  endtask

  task automatic set_invalid_pending();
    chn_tb_cmd cmd = command(4'd0);
    logic [CSR_DATA_W-1:0] data;
    cpu.push(cmd);
    collect_all();
    expect_code(cmd, ST_INVALID);
    cpu.read_reg(REG_IRQ_PENDING, data);
    require(data == 32'(1) << IRQ_INVALID, $sformatf(
            "IRQ_PENDING %08h after an INVALID status was popped, expected %08h", data,
            32'(1) << IRQ_INVALID));
  endtask

  // Collects every outstanding status within a bounded number of polls.
  task automatic collect_all();
    bit got;
    for (int unsigned poll = 0; poll < POLL_LIMIT && cpu.outstanding.size() != 0; poll++) begin
      cpu.collect(got);
      if (!got) begin
        env.wait_cycles(8);
      end
    end
    if (cpu.outstanding.size() != 0) begin
      chn_tb_report::error($sformatf("%0d commands without a status after %0d polls, the first %s",
                                     cpu.outstanding.size(), POLL_LIMIT,
                                     cpu.outstanding[0].text()));
      cpu.outstanding.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // WRITES WITH NO STROBE SET
  // ---------------------------------------------------------------------------
  task automatic empty_strobes();
    logic [CSR_ADDR_W-1:0] addrs[$];
    logic [CSR_DATA_W-1:0] masks[$];
    logic [CSR_DATA_W-1:0] value;
    logic [CSR_DATA_W-1:0] data;
    chn_tb_cmd cmd;
    string what;

    addrs = '{REG_KICK_BOUND, REG_EXC_ACTION, REG_IRQ_ENABLE};
    masks = '{32'h0000_00FF, 32'h0000_FFFC, 32'h0000_0007};
    for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
      addrs.push_back(REG_CMD_KEY0 + 12'(4 * index));
      masks.push_back(staging_mask(index));
    end
    foreach (addrs[index]) begin
      value = (addrs[index] == REG_KICK_BOUND) ? 32'd5 : $urandom & masks[index];
      what  = $sformatf("register %03h written with no strobe", addrs[index]);
      cpu.write_reg(addrs[index], value);
      split_write(addrs[index], ~value, 4'h0, index % 2, (index + 1) % 2, what);
      split_read(addrs[index], data, what);
      require(data === value, $sformatf("%s: reads %08h, expected %08h", what, data, value));
    end
    cpu.forget_staging();
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
    cpu.write_reg(REG_EXC_ACTION, EXC_ACTION_RESET);
    cpu.write_reg(REG_IRQ_ENABLE, 0);

    // IRQ_PENDING keeps its bit
    set_invalid_pending();
    what = "IRQ_PENDING written with ones and no strobe";
    split_write(REG_IRQ_PENDING, '1, 4'h0, 0, 0, what);
    split_read(REG_IRQ_PENDING, data, what);
    require(data == 32'(1) << IRQ_INVALID, $sformatf("%s: reads %08h", what, data));
    cpu.write_reg(REG_IRQ_PENDING, '1);

    // CMD_PUSH pushes with no strobe
    cmd = command(OP_TABLE_INSERT, INSERT_TABLE, '0, '0, 'h1234, 'h0123);
    cmd.tag = cpu.next_tag++;
    cpu.stage(cmd);
    cpu.outstanding.push_back(cmd);
    cpu.pushed++;
    split_write(REG_CMD_PUSH, 32'h0, 4'h0, 1, 0, "CMD_PUSH written with no strobe");
    collect_all();
    expect_code(cmd, ST_OK);
  endtask

  // ---------------------------------------------------------------------------
  // UNALIGNED ADDRESSES
  // ---------------------------------------------------------------------------
  task automatic unaligned_addresses();
    logic [CSR_DATA_W-1:0] value;
    logic [CSR_DATA_W-1:0] data;
    logic [CSR_ADDR_W-1:0] bases[3] = '{REG_KICK_BOUND, REG_CMD_RULE, REG_IRQ_ENABLE};
    logic [CSR_DATA_W-1:0] masks[3] = '{32'h0000_00FF, 32'h3FFF_FFFF, 32'h0000_0007};
    chn_tb_cmd cmd;
    string what;

    for (int unsigned low = 1; low < 4; low++) begin
      foreach (bases[index]) begin
        value = (bases[index] == REG_KICK_BOUND) ? 32'(low * 17) : $urandom & masks[index];
        what = $sformatf("register %03h written at %03h", bases[index], bases[index] + 12'(low));
        cpu.write_reg(bases[index] + 12'(low), value);
        split_read(bases[index] + 12'((low + 1) % 4), data, what);
        require(data === value, $sformatf("%s: reads %08h at %03h, expected %08h", what, data,
                                          bases[index] + 12'((low + 1) % 4), value));
        split_read(bases[index], data, what);
        require(data === value, $sformatf("%s: reads %08h aligned, expected %08h", what, data,
                                          value));
      end
      split_read(REG_ID + 12'(low), data, "ID read unaligned");
      require(data === ID_VALUE, $sformatf("ID reads %08h at %03h", data, REG_ID + 12'(low)));
    end
    cpu.forget_staging();
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
    cpu.write_reg(REG_IRQ_ENABLE, 0);

    // A push at an unaligned address
    cmd = command(OP_TABLE_DELETE, HOLD_TABLE, '0);
    cmd.tag = cpu.next_tag++;
    cpu.stage(cmd);
    cpu.outstanding.push_back(cmd);
    cpu.pushed++;
    split_write(REG_CMD_PUSH + 12'd3, 32'h1, 4'hF, 0, 0, "CMD_PUSH written at 05B");
    collect_all();
    expect_code(cmd, ST_ABSENT);
  endtask

  // ---------------------------------------------------------------------------
  // PUSH AGAINST A STATE READ
  // ---------------------------------------------------------------------------
  // Sixteen statuses left unread and a seventeenth command held in its status push keep every
  // later command in the command FIFO.
  task automatic hold_engine();
    for (int unsigned index = 0; index <= STATUS_FIFO_DEPTH; index++) begin
      push(OP_TABLE_DELETE, HOLD_TABLE, '0);
    end
    expect_held(0, "engine held");
  endtask

  task automatic expect_held(int unsigned queued, string what);
    logic [CSR_DATA_W-1:0] state;
    for (int unsigned poll = 0; poll < POLL_LIMIT; poll++) begin
      cpu.read_reg(REG_STATE, state);
      if (32'(state[7:4]) == ENGINE_STATUS_PUSH && 32'(state[STATE_STATUS_LEVEL_LSB+:5]) ==
          STATUS_FIFO_DEPTH) begin
        break;
      end
    end
    require(32'(state[7:4]) == ENGINE_STATUS_PUSH && state[STATE_BUSY] &&
                32'(state[STATE_STATUS_LEVEL_LSB+:5]) == STATUS_FIFO_DEPTH &&
                32'(state[STATE_CMD_LEVEL_LSB+:4]) == queued, $sformatf(
            "%s: STATE %08h, expected the engine in its status push, %0d statuses and %0d commands queued",
            what, state, STATUS_FIFO_DEPTH, queued));
  endtask

  task automatic push_meet();
    meet_t seen;
    chn_tb_cmd cmd;
    int unsigned address_delay;
    int unsigned data_delay;
    int unsigned later;
    int unsigned queued = 0;
    int unsigned trial = 0;
    logic [CSR_DATA_W-1:0] old_value;
    logic [CSR_DATA_W-1:0] new_value;
    offsets_seen.delete();
    hold_engine();
    for (int target = -1; target <= 1; target++) begin
      for (int unsigned order = 0; order < 2; order++) begin
        cmd = command(OP_TABLE_DELETE, HOLD_TABLE, '0);
        cmd.tag = cpu.next_tag++;
        cpu.stage(cmd);
        cpu.outstanding.push_back(cmd);
        cpu.pushed++;
        order_delays(order + 1, address_delay, data_delay);
        later = (address_delay > data_delay) ? address_delay : data_delay;
        meet(REG_CMD_PUSH, 32'h1, address_delay, data_delay, REG_STATE, 32'(int'(later) + target),
             seen, $sformatf("CMD_PUSH against STATE %0d", trial));
        old_value = {11'h0, 5'(STATUS_FIFO_DEPTH), 4'h0, 4'(queued), 4'(ENGINE_STATUS_PUSH), 4'b0101};
        new_value = old_value;
        new_value[STATE_CMD_LEVEL_LSB+:4] = 4'(queued + 1);
        expect_order(seen, old_value, new_value, $sformatf("CMD_PUSH against STATE %0d", trial));
        queued++;
        trial++;
      end
    end
    require_boundary("CMD_PUSH");
    expect_held(queued, "after the pushes");
    collect_all();
  endtask

  // ---------------------------------------------------------------------------
  // KICK_BOUND TAKEN WITH THE COMMAND
  // ---------------------------------------------------------------------------
  // The layout is built at KICK_BOUND 0 from status locations. Both buckets of the key K are
  // full, and every rule in them has a free slot in its other bucket, so K needs exactly one
  // move. It must spill at bound 0, and any walk of one move places it at bound 1.
  function int unsigned bucket_level(int unsigned way, int unsigned row);
    int unsigned level = 0;
    foreach (placed[index]) begin
      level += 32'(placed[index].way == way && placed[index].row == row);
    end
    return level;
  endfunction

  function key_t layout_key(int unsigned way0_row, int unsigned way1_row);
    return row_key(LAYOUT_TABLE, '0, next_key++, way0_row, way1_row);
  endfunction

  task automatic layout_delete(int unsigned way, int unsigned row);
    chn_tb_cmd cmd;
    foreach (placed[index]) begin
      if (placed[index].way == way && placed[index].row == row) begin
        cmd = command(OP_TABLE_DELETE, LAYOUT_TABLE, placed[index].key);
        cpu.run_cmd(cmd);
        expect_code(cmd, ST_OK);
        placed.delete(index);
        return;
      end
    end
  endtask

  // One rule for the bucket (way, row) whose other bucket, in row other_row, keeps a free slot
  task automatic place_resident(int unsigned way, int unsigned row, int unsigned other_row);
    chn_tb_cmd cmd;
    int unsigned rows[WAYS];
    placed_t entry;
    rows[way] = row;
    rows[1-way] = other_row;
    repeat (SLOTS_PER_ROW + 1) begin
      entry.key = layout_key(rows[0], rows[1]);
      cmd = command(OP_TABLE_INSERT, LAYOUT_TABLE, entry.key, '0, stimulus.random_priority(),
                    stimulus.random_rule_index());
      cpu.run_cmd(cmd);
      layout_inserts++;
      expect_code(cmd, ST_OK);
      entry.way = 32'(cmd.status.way);
      entry.row = 32'(cmd.status.row);
      if (cmd.status.code != ST_OK || entry.row != rows[entry.way]) begin
        chn_tb_report::error($sformatf("layout: %s placed at way %0d row %0d, not in rows %0d and %0d",
                                       cmd.text(), entry.way, entry.row, rows[0], rows[1]));
        return;
      end
      placed.push_back(entry);
      if (entry.way == way) begin
        if (bucket_level(1 - way, other_row) == SLOTS_PER_ROW) begin
          layout_delete(1 - way, other_row);
        end
        return;
      end
    end
    chn_tb_report::error($sformatf("layout: no rule reached way %0d row %0d", way, row));
  endtask

  task automatic build_layout(int unsigned way0_row, int unsigned way1_row);
    cpu.write_reg(REG_KICK_BOUND, 0);
    if (layout_inserts == 0) begin
      push(OP_SET_TUPLE, LAYOUT_TABLE, '0, make_desc(0, ADDR_W));
      collect_all();
      build_solvers();
    end
    kick_row[0] = way0_row;
    kick_row[1] = way1_row;
    for (int unsigned way = 0; way < WAYS; way++) begin
      for (int unsigned slot = 0; slot < SLOTS_PER_ROW; slot++) begin
        place_resident(way, kick_row[way], (kick_row[1-way] + 1 + slot) % env.rows_per_way);
      end
      require(bucket_level(way, kick_row[way]) == SLOTS_PER_ROW, $sformatf(
              "layout: way %0d row %0d holds %0d rules", way, kick_row[way], bucket_level(
              way, kick_row[way])));
    end
    kick_key = layout_key(kick_row[0], kick_row[1]);
  endtask

  function void expect_kick(chn_tb_cmd cmd, logic [3:0] code, string what);
    expect_code(cmd, code);
    if (code == ST_OK && cmd.done) begin
      require(!cmd.status.overflow && cmd.status.row == 8'(kick_row[cmd.status.way]), $sformatf(
              "%s: K placed at way %0d row %0d", what, cmd.status.way, cmd.status.row));
    end
  endfunction

  // K queued behind the held engine while KICK_BOUND is rewritten
  task automatic queued_insert(int unsigned old_bound, int unsigned new_bound,
                               output chn_tb_cmd cmd);
    cpu.write_reg(REG_KICK_BOUND, old_bound);
    hold_engine();
    cmd = command(OP_TABLE_INSERT, LAYOUT_TABLE, kick_key, '0, 'h0F0F, 'h00F0);
    cpu.push(cmd);
    expect_held(1, $sformatf("K queued at KICK_BOUND %0d", old_bound));
    cpu.write_reg(REG_KICK_BOUND, new_bound);
    expect_held(1, $sformatf("after the write of KICK_BOUND %0d", new_bound));
    collect_all();
  endtask

  task automatic kick_bound_meet();
    chn_tb_cmd cmd;
    build_layout(1, 2);

    // K alone at bound 0
    cmd = command(OP_TABLE_INSERT, LAYOUT_TABLE, kick_key, '0, 'h0F0F, 'h00F0);
    cpu.run_cmd(cmd);
    expect_kick(cmd, ST_SPILLED, "K at KICK_BOUND 0");
    cmd = command(OP_TABLE_DELETE, LAYOUT_TABLE, kick_key);
    cpu.run_cmd(cmd);
    expect_code(cmd, ST_OK);

    // Queued at 1, taken at 0
    queued_insert(1, 0, cmd);
    expect_kick(cmd, ST_SPILLED, "K queued at KICK_BOUND 1 and taken at 0");
    cmd = command(OP_TABLE_DELETE, LAYOUT_TABLE, kick_key);
    cpu.run_cmd(cmd);
    expect_code(cmd, ST_OK);

    // Queued at 0, taken at 1
    queued_insert(0, 1, cmd);
    expect_kick(cmd, ST_OK, "K queued at KICK_BOUND 0 and taken at 1");
    $display("register_meet: layout of %0d rules in table %0d from %0d inserts, K spilled at KICK_BOUND 0 and placed at 1 (figure)",
             placed.size(), LAYOUT_TABLE, layout_inserts);
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // ENGINE WATCH AND HEADER TRAFFIC
  // ---------------------------------------------------------------------------
  task engine_watch();
    chn_acl_pkg::chn_tbl_wr_t write;
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) begin
        continue;
      end
      if (chn_tb_top.u_dut.eng_csr_sts_valid === 1'b1 &&
          chn_tb_top.u_dut.csr_eng_sts_ready === 1'b1) begin
        status_pushes.push_back(env.vif.cycle);
      end
      write = chn_tb_top.u_dut.eng_tbl_wr;
      if (write.en === 1'b1 && write.entry_en === 1'b1 && write.sync !== 1'b1 &&
          32'(write.table_id) == LAYOUT_TABLE) begin
        entry_writes.push_back(env.vif.cycle);
      end
    end
  endtask

  // With the sink always ready, a header refused while the stream runs marks an update slot.
  task slot_watch();
    forever begin
      @(posedge env.vif.clk);
      if (feeding && env.vif.rst_n === 1'b1 && env.vif.s_hdr_tvalid === 1'b1 &&
          env.vif.s_hdr_tready === 1'b0 && env.source.accepted != 0) begin
        slot_boundary = env.vif.cycle;
      end
    end
  endtask

  function chn_tb_header exception_header();
    chn_tb_header header;
    if ($urandom_range(0, 1) == 0) begin
      header = stimulus.non_ip(16'h88B5);
    end else begin
      header = stimulus.random_valid();
      header.pkt_len = PKT_LEN_W'($urandom_range(0, 13));
      header.kind = "truncated";
      header.parse();
    end
    return header;
  endfunction

  // Keeps the source valid in every cycle until feeding is cleared.
  task automatic feed(bit exceptions);
    while (feeding) begin
      if (env.source.queued - env.source.accepted < FEED_AHEAD) begin
        send(exceptions ? exception_header() : stimulus.random_valid());
      end
      @(posedge env.vif.clk);
    end
  endtask

  task automatic start_feed(bit exceptions);
    feeding = 1'b1;
    fork
      feed(exceptions);
    join_none
    env.wait_cycles(FEED_AHEAD);
  endtask

  task automatic stop_feed();
    feeding = 1'b0;
    env.wait_source_idle();
    while (env.scoreboard.checked < env.source.accepted) begin
      @(posedge env.vif.clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // EXC_ACTION WINDOW
  // ---------------------------------------------------------------------------
  // Gives each header the EXC_ACTION value it must be checked against before the scoreboard
  // compares its result. A header whose result comes while a write is open waits for the
  // write's handshake cycles.
  task action_tap();
    chn_tb_header header;
    chn_tb_result_item item;
    forever begin
      env.sink.result_box.get(item);
      if (env.source.accepted_box.try_get(header) != 0) begin
        while (action_meets.size() != 0 && !action_meets[$].done &&
               header.accept_cycle + 64'(PIPELINE_DEPTH) >= action_meets[$].start_cycle) begin
          @(posedge env.vif.clk);
        end
        resolve_meet_action(header, item.data);
        meet_headers.put(header);
      end
      meet_results.put(item);
    end
  endtask

  // Old value up to 29 cycles before the first handshake, new value after the response, and in
  // between whichever of the two the result carries, so that a mix of the two fails.
  function void resolve_meet_action(chn_tb_header header, result_t seen);
    logic [CSR_DATA_W-1:0] value;
    longint unsigned accepted = header.accept_cycle;
    if (action_meets.size() == 0) begin
      return;
    end
    value = action_base;
    foreach (action_meets[index]) begin
      if (accepted + 64'(PIPELINE_DEPTH) < action_meets[index].first_handshake) begin
        if (header.exc_class != 0 &&
            accepted + 64'(PIPELINE_DEPTH) + 1 == action_meets[index].first_handshake) begin
          action_meets[index].old_edge = 1'b1;
        end
        break;
      end
      value = action_meets[index].written;
      if (accepted > action_meets[index].response_cycle) begin
        if (header.exc_class != 0 && accepted == action_meets[index].response_cycle + 1) begin
          action_meets[index].new_edge = 1'b1;
        end
        continue;
      end
      if (header.exc_class != 0) begin
        window_headers++;
        if (seen.action == action_of(action_meets[index].written, header.exc_class) &&
            seen.action != action_of(action_meets[index].previous, header.exc_class)) begin
          window_new++;
        end else begin
          value = action_meets[index].previous;
        end
      end
      header.exc_action = value;
      return;
    end
    if (header.exc_class != 0) begin
      pinned_headers++;
    end
    header.exc_action = value;
  endfunction

  // In the second to fourth writes every class changes both action bits, so a mix shows.
  task automatic exc_window();
    logic [CSR_DATA_W-1:0] values[5] = '{32'h5554, 32'hAAA8, 32'h5554, 32'hAAA8, EXC_ACTION_RESET};
    action_meet_t write;
    int unsigned address_delay;
    int unsigned data_delay;
    string what;
    action_base = model.exc_action;
    start_feed(1'b1);
    env.wait_cycles(ACTION_GAP);
    foreach (values[index]) begin
      order_delays(index, address_delay, data_delay);
      what = $sformatf("EXC_ACTION write %0d of %04h under traffic", index, values[index][15:0]);
      write = '{
          start_cycle: env.vif.cycle,
          first_handshake: '1,
          response_cycle: '1,
          previous: model.exc_action,
          written: {16'h0, values[index][15:2], 2'b00},
          done: 1'b0,
          old_edge: 1'b0,
          new_edge: 1'b0
      };
      action_meets.push_back(write);
      split_write(REG_EXC_ACTION, values[index], 4'hF, address_delay, data_delay, what);
      action_meets[$].first_handshake = (cpu.address_handshake_cycle < cpu.data_handshake_cycle) ?
          cpu.address_handshake_cycle : cpu.data_handshake_cycle;
      action_meets[$].response_cycle = cpu.response_cycle;
      action_meets[$].done = 1'b1;
      model.exc_action = action_meets[$].written;
      env.wait_cycles(ACTION_GAP);
    end
    stop_feed();
    foreach (action_meets[index]) begin
      require(action_meets[index].old_edge && action_meets[index].new_edge, $sformatf(
              "EXC_ACTION write %0d: no exception header accepted at the window edges (29 cycles before the first handshake %0b, the cycle after the response %0b)",
              index, action_meets[index].old_edge, action_meets[index].new_edge));
    end
  endtask

  // ---------------------------------------------------------------------------
  // STATUS PUSH AGAINST A CLEAR AND A POP
  // ---------------------------------------------------------------------------
  // Matches a status popped by a raw read to the oldest command.
  function void take_popped(logic [CSR_DATA_W-1:0] data, string what);
    status_t status = data;
    chn_tb_cmd cmd;
    if (!status.valid || cpu.outstanding.size() == 0) begin
      chn_tb_report::error($sformatf("%s: STATUS_POP %08h with %0d commands outstanding", what,
                                     data, cpu.outstanding.size()));
      return;
    end
    cmd = cpu.outstanding.pop_front();
    require(status.tag == cmd.tag, $sformatf("%s: status %08h, expected the status of %s", what,
                                             data, cmd.text()));
    cmd.status = status;
    cmd.done = 1'b1;
    cpu.statuses++;
    chn_tb_report::progress();
    model.apply(cmd, status);
  endfunction

  task automatic next_push(int unsigned count, output longint unsigned cycle, input string what);
    for (int unsigned waited = 0; waited < POLL_LIMIT && status_pushes.size() <= count; waited++) begin
      @(posedge env.vif.clk);
    end
    if (status_pushes.size() <= count) begin
      chn_tb_report::error({what, ": no status pushed"});
      cycle = 0;
      return;
    end
    cycle = status_pushes[count];
  endtask

  // Steps in rising order, each with its outcome
  function string step_outcomes(bit seen_at[int], string high, string low);
    int steps[$];
    string text = "";
    foreach (seen_at[step]) begin
      int place = 0;
      while (place < steps.size() && steps[place] < step) begin
        place++;
      end
      steps.insert(place, step);
    end
    foreach (steps[index]) begin
      text = {text, (index == 0) ? "" : ", ", $sformatf("%0d %s", steps[index],
                                                        seen_at[steps[index]] ? high : low)};
    end
    return text;
  endfunction

  // Write and read delays that put the write handshake step cycles after the push, from the lead
  // seen in the trial before.
  function void aim(int step, int lead, output int unsigned write_delay,
                    output int unsigned read_delay);
    int shift = step - lead;
    write_delay = (shift > 0) ? 32'(shift) : 0;
    read_delay = (shift < 0) ? 32'(-shift) : 0;
  endfunction

  // An INVALID status held in its push by a full status FIFO is let go by a STATUS_POP read,
  // and a write of one to the INVALID bit is placed from two cycles before the push to one
  // after it. A write performed in the cycle of the push leaves the bit set, so it must be set
  // exactly when the later write handshake comes before the push.
  task automatic pending_against_push();
    int steps[4] = '{-2, -1, 0, 1};
    bit seen_at[int];
    bit missing;
    meet_t seen;
    int lead = 0;
    int step;
    int unsigned write_delay;
    int unsigned read_delay;
    int unsigned count;
    longint unsigned push_cycle;
    longint unsigned later;
    logic [CSR_DATA_W-1:0] data;
    string what;
    for (int unsigned index = 0; index < STATUS_FIFO_DEPTH; index++) begin
      push(OP_TABLE_DELETE, HOLD_TABLE, '0);
    end
    for (int unsigned trial = 0; trial < BOUNDARY_TRIALS; trial++) begin
      missing = 1'b0;
      foreach (steps[index]) begin
        if (!seen_at.exists(steps[index])) begin
          step = steps[index];
          missing = 1'b1;
          break;
        end
      end
      if (!missing) begin
        break;
      end
      what = $sformatf("IRQ_PENDING clear against an INVALID push, trial %0d", trial);
      cpu.push(command(4'd0));
      expect_held(0, what);
      cpu.write_reg(REG_IRQ_PENDING, 32'(1) << IRQ_INVALID);
      cpu.read_reg(REG_IRQ_PENDING, data);
      require(!data[IRQ_INVALID], $sformatf("%s: IRQ_PENDING %08h before the push", what, data));
      aim(step, lead, write_delay, read_delay);
      count = status_pushes.size();
      meet(REG_IRQ_PENDING, 32'(1) << IRQ_INVALID, write_delay, write_delay, REG_STATUS_POP,
           read_delay, seen, what);
      take_popped(seen.read_data, what);
      next_push(count, push_cycle, what);
      if (push_cycle == 0) begin
        break;
      end
      later = (seen.address_cycle > seen.data_cycle) ? seen.address_cycle : seen.data_cycle;
      step = int'(longint'(later) - longint'(push_cycle));
      lead = step - (int'(write_delay) - int'(read_delay));
      env.wait_cycles(4);
      cpu.read_reg(REG_IRQ_PENDING, data);
      require(data[IRQ_INVALID] == (step < 0), $sformatf(
              "%s: write handshake %0d cycles after the push (cycle %0d) leaves IRQ_PENDING %08h, expected INVALID %0s",
              what, step, push_cycle, data, (step < 0) ? "set" : "clear"));
      seen_at[step] = data[IRQ_INVALID];
    end
    require(seen_at.exists(-1) && seen_at.exists(0), $sformatf(
            "IRQ_PENDING clear: no write met the push one cycle before it and in its cycle (%0d steps seen)",
            seen_at.size()));
    $display("register_meet: INVALID bit after a clear handshake the given cycles from the status push: %s (figure)",
             step_outcomes(seen_at, "set", "clear"));
    collect_all();
    cpu.write_reg(REG_IRQ_PENDING, '1);
  endtask

  // A CMD_PUSH of an unknown opcode meets a STATUS_POP read placed from two cycles before the
  // engine's status push to one after it. The pop samples in the cycle after its handshake, so
  // it returns the status exactly when its handshake is in the push cycle or later, and
  // otherwise returns zero and leaves the status for the next read.
  task automatic pop_against_push();
    int steps[4] = '{-2, -1, 0, 1};
    bit seen_at[int];
    bit missing;
    meet_t seen;
    chn_tb_cmd cmd;
    int lead = 0;
    int step;
    int unsigned write_delay;
    int unsigned read_delay;
    int unsigned count;
    longint unsigned push_cycle;
    status_t status;
    string what;
    for (int unsigned trial = 0; trial < BOUNDARY_TRIALS; trial++) begin
      missing = 1'b0;
      foreach (steps[index]) begin
        if (!seen_at.exists(steps[index])) begin
          step = steps[index];
          missing = 1'b1;
          break;
        end
      end
      if (!missing) begin
        break;
      end
      what = $sformatf("STATUS_POP against a status push, trial %0d", trial);
      cmd = command(4'd0);
      cmd.tag = cpu.next_tag++;
      cpu.stage(cmd);
      cpu.outstanding.push_back(cmd);
      cpu.pushed++;

      // read delay minus write delay sets the step
      aim(-step, -lead, write_delay, read_delay);
      count = status_pushes.size();
      meet(REG_CMD_PUSH, 32'h1, write_delay, write_delay, REG_STATUS_POP, read_delay, seen, what);
      next_push(count, push_cycle, what);
      if (push_cycle == 0) begin
        collect_all();
        break;
      end
      step = int'(longint'(seen.read_cycle) - longint'(push_cycle));
      lead = step - (int'(read_delay) - int'(write_delay));
      status = seen.read_data;
      if (step >= 0) begin
        take_popped(seen.read_data, $sformatf("%s: read %0d cycles after the push", what, step));
      end else begin
        require(seen.read_data == 0, $sformatf(
                "%s: read handshake %0d cycles after the push (cycle %0d) returned %08h, expected zero",
                what, step, push_cycle, seen.read_data));
        if (status.valid) begin
          take_popped(seen.read_data, what);
        end
      end
      collect_all();
      expect_code(cmd, ST_INVALID);
      seen_at[step] = status.valid;
    end
    require(seen_at.exists(-1) && seen_at.exists(0), $sformatf(
            "STATUS_POP: no read met the push one cycle before it and in its cycle (%0d steps seen)",
            seen_at.size()));
    $display("register_meet: STATUS_POP with its handshake the given cycles from the status push: %s (figure)",
             step_outcomes(seen_at, "popped", "zero"));
    cpu.write_reg(REG_IRQ_PENDING, '1);
  endtask

  // ---------------------------------------------------------------------------
  // TABLE_DESC WHILE A SET TUPLE RUNS
  // ---------------------------------------------------------------------------
  // Each word reads the old or the new descriptor, and once a word has read the new one it
  // keeps it.
  task automatic read_desc(desc_t old_desc, desc_t new_desc, ref bit new_seen[2],
                           input bit require_new, input string what);
    logic [CSR_DATA_W-1:0] data;
    logic [CSR_DATA_W-1:0] old_word;
    logic [CSR_DATA_W-1:0] new_word;
    bit all_new = 1'b1;
    for (int unsigned half = 0; half < 2; half++) begin
      old_word = (half == 0) ? old_desc[31:0] : {28'h0, old_desc[DESC_W-1:32]};
      new_word = (half == 0) ? new_desc[31:0] : {28'h0, new_desc[DESC_W-1:32]};
      cpu.read_reg(REG_TABLE_DESC + 12'(8 * DESC_TABLE + 4 * half), data);
      if (require_new) begin
        require(data === new_word, $sformatf("%s: TABLE_DESC word %0d reads %08h, expected %08h",
                                             what, half, data, new_word));
      end else if (new_seen[half]) begin
        require(data === new_word, $sformatf(
                "%s: TABLE_DESC word %0d reads %08h after the new %08h was read", what, half,
                data, new_word));
      end else begin
        require(data === old_word || data === new_word, $sformatf(
                "%s: TABLE_DESC word %0d reads %08h, neither %08h nor %08h", what, half, data,
                old_word, new_word));
      end
      new_seen[half] |= data === new_word;
      all_new &= data === new_word;
    end
    if (!require_new) begin
      desc_reads++;
      desc_new_reads += 32'(all_new);
    end
  endtask

  // A set tuple queued behind a held engine is let go by one pop and held in its own status
  // push by the full status FIFO. The descriptor must be new once its status is in the FIFO.
  task automatic set_tuple_desc(desc_t new_desc);
    desc_t old_desc = model.table_desc[DESC_TABLE];
    chn_tb_cmd cmd;
    logic [CSR_DATA_W-1:0] state;
    bit new_seen[2] = '{1'b0, 1'b0};
    bit unchanged[2] = '{1'b0, 1'b0};
    bit got;
    bit held = 1'b0;
    string what = $sformatf("set tuple of %09h over %09h", new_desc, old_desc);
    hold_engine();
    cmd = command(OP_SET_TUPLE, DESC_TABLE, '0, new_desc);
    cpu.push(cmd);
    expect_held(1, {what, " queued"});
    read_desc(old_desc, old_desc, unchanged, 1'b1, {what, " queued behind the held engine"});

    // Running, then held in its status push
    cpu.collect(got);
    for (int unsigned poll = 0; poll < POLL_LIMIT && !held; poll++) begin
      read_desc(old_desc, new_desc, new_seen, 1'b0, {what, " running"});
      cpu.read_reg(REG_STATE, state);
      held = 32'(state[7:4]) == ENGINE_STATUS_PUSH && state[STATE_CMD_LEVEL_LSB+:4] == 0;
    end
    require(held, {what, ": never held in its status push"});
    repeat (4) begin
      read_desc(old_desc, new_desc, new_seen, 1'b0, {what, " held in its status push"});
    end

    // Status in the FIFO
    cpu.collect(got);
    held = 1'b0;
    for (int unsigned poll = 0; poll < POLL_LIMIT && !held; poll++) begin
      cpu.read_reg(REG_STATE, state);
      held = 32'(state[7:4]) == ENGINE_IDLE && state[STATE_CMD_LEVEL_LSB+:4] == 0 &&
          32'(state[STATE_STATUS_LEVEL_LSB+:5]) == STATUS_FIFO_DEPTH;
    end
    require(held, {what, ": status never pushed"});
    read_desc(old_desc, new_desc, new_seen, 1'b1, {what, " with its status in the FIFO"});
    collect_all();
    expect_code(cmd, ST_OK);
    read_desc(old_desc, new_desc, new_seen, 1'b1, {what, " after its status was read"});
  endtask

  task automatic set_tuple_reads();
    set_tuple_desc(make_desc(96, 64, 16, 8, 8, 2, 5));
    set_tuple_desc(make_desc(120, 17, 3, 16, 4, 1, 10));
  endtask

  // ---------------------------------------------------------------------------
  // KICK_BOUND WRITTEN WHILE AN INSERT RUNS
  // ---------------------------------------------------------------------------
  // Under back-to-back headers a table read of the engine waits for the next update slot, so
  // an insert pushed just after a slot boundary stays in its probe for most of a slot period.
  task automatic find_slot_phase();
    chn_tb_cmd cmd = command(OP_TABLE_DELETE, LAYOUT_TABLE, '1);
    slot_boundary = 0;
    cpu.run_cmd(cmd);
    expect_code(cmd, ST_ABSENT);
    require(slot_boundary != 0, "no update slot seen under back-to-back headers");
  endtask

  task automatic wait_slot_phase();
    while ((env.vif.cycle - slot_boundary) % 64'(SLOT_PERIOD) != 64'(PUSH_PHASE)) begin
      @(posedge env.vif.clk);
    end
  endtask

  // Polls the OCCUPANCY words of the layout table and the overflow array until the status of
  // cmd is read. Every read lies between the counts before and after the command and never
  // moves back, and the first read after the status gives the count after it.
  task automatic watch_occupancy(chn_tb_cmd cmd, string what);
    int unsigned sources[2] = '{LAYOUT_TABLE, OVERFLOW_SOURCE};
    int unsigned start_count[2];
    int unsigned seen[2][$];
    longint unsigned read_cycles[$];
    logic [CSR_DATA_W-1:0] data;
    int unsigned after;
    int value;
    int last;
    int unsigned writes = entry_writes.size();
    longint unsigned first_write;
    longint unsigned last_write;
    bit got;
    foreach (sources[index]) begin
      start_count[index] = model.occupancy(sources[index]);
    end
    for (int unsigned poll = 0; poll < OCCUPANCY_POLLS && !cmd.done; poll++) begin
      foreach (sources[index]) begin
        cpu.read_reg(REG_OCCUPANCY + 12'(4 * sources[index]), data);
        seen[index].push_back(32'(data[11:0]));
        if (index == 0) begin
          read_cycles.push_back(cpu.read_address_cycle);
        end
      end
      if (poll % 2 == 1) begin
        cpu.collect(got);
      end
    end
    if (!cmd.done) begin
      chn_tb_report::error($sformatf("%s: no status after %0d OCCUPANCY polls", what,
                                     OCCUPANCY_POLLS));
      collect_all();
    end

    // Against the reference model
    foreach (sources[index]) begin
      after = model.occupancy(sources[index]);
      last  = int'(start_count[index]);
      foreach (seen[index][read]) begin
        value = int'(seen[index][read]);
        require((value - int'(start_count[index])) * (value - int'(after)) <= 0 &&
                    (value - last) * (int'(after) - int'(start_count[index])) >= 0, $sformatf(
                "%s: OCCUPANCY %03h read %0d of %0d gives %0d after %0d, counts %0d before and %0d after",
                what, REG_OCCUPANCY + 12'(4 * sources[index]), read, seen[index].size(),
                seen[index][read], last, start_count[index], after));
        last = value;
      end
      occupancy_reads += seen[index].size();
      cpu.read_reg(REG_OCCUPANCY + 12'(4 * sources[index]), data);
      require(32'(data[11:0]) == after, $sformatf(
              "%s: OCCUPANCY %03h reads %0d after the status, expected %0d", what,
              REG_OCCUPANCY + 12'(4 * sources[index]), data[11:0], after));
    end

    // Reads between the first and the last entry write of an insert with a move
    if (cmd.opcode == OP_TABLE_INSERT && entry_writes.size() >= writes + 2) begin
      first_write = entry_writes[writes];
      last_write = entry_writes[$];
      moving_inserts++;
      foreach (read_cycles[index]) begin
        occupancy_in_moves += 32'(read_cycles[index] >= first_write &&
                                  read_cycles[index] <= last_write);
      end
    end
  endtask

  // K is pushed after a slot boundary and the bound is rewritten while STATE shows K taken and
  // still in its probe. The status must follow the bound K was taken with.
  task automatic running_insert(int unsigned old_bound, int unsigned new_bound, logic [3:0] code);
    chn_tb_cmd cmd;
    logic [CSR_DATA_W-1:0] state;
    bit probing = 1'b0;
    string what = $sformatf("K taken at KICK_BOUND %0d and running while %0d is written",
                            old_bound, new_bound);
    cpu.write_reg(REG_KICK_BOUND, old_bound);
    wait_slot_phase();
    cmd = command(OP_TABLE_INSERT, LAYOUT_TABLE, kick_key, '0, 'h0F0F, 'h00F0);
    cpu.push(cmd);
    for (int unsigned poll = 0; poll < POLL_LIMIT && !probing; poll++) begin
      cpu.read_reg(REG_STATE, state);
      probing = state[STATE_CMD_LEVEL_LSB+:4] == 0 && 32'(state[7:4]) == ENGINE_PROBE;
    end
    require(probing, $sformatf("%s: STATE %08h, K never seen in its probe", what, state));
    cpu.write_reg(REG_KICK_BOUND, new_bound);
    cpu.read_reg(REG_STATE, state);
    require(32'(state[7:4]) == ENGINE_PROBE && state[STATE_STATUS_LEVEL_LSB+:5] == 0, $sformatf(
            "%s: STATE %08h after the write response, K no longer in its probe", what, state));
    watch_occupancy(cmd, what);
    expect_kick(cmd, code, what);
  endtask

  task automatic running_kick_bound();
    chn_tb_cmd cmd;
    build_layout(17, 18);
    start_feed(1'b0);
    find_slot_phase();
    running_insert(0, 1, ST_SPILLED);
    cmd = command(OP_TABLE_DELETE, LAYOUT_TABLE, kick_key);
    cpu.push(cmd);
    watch_occupancy(cmd, "K deleted from the overflow array");
    expect_code(cmd, ST_OK);
    running_insert(1, 0, ST_OK);
    stop_feed();
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // OCCUPANCY WHILE COMMANDS RUN
  // ---------------------------------------------------------------------------
  // Inserts into the two full buckets of K move at least one rule each. Then a rule inserted
  // and deleted before any commit frees its slot, and deletes of committed rules free theirs only
  // in the commit after them.
  task automatic occupancy_moves();
    chn_tb_cmd cmd;
    chn_tb_cmd inserts[$];
    longint unsigned push_cycle;
    int unsigned writes;
    int unsigned aim_offset = 0;
    for (int unsigned index = 0; index < MOVE_INSERTS; index++) begin
      cmd = command(OP_TABLE_INSERT, LAYOUT_TABLE, layout_key(kick_row[0], kick_row[1]), '0,
                    stimulus.random_priority(), stimulus.random_rule_index());
      writes = entry_writes.size();
      cpu.push(cmd);

      // First read aimed at the middle of the last insert's writes
      push_cycle = cpu.write_handshake_cycle;
      while (env.vif.cycle + 1 < push_cycle + 64'(aim_offset)) begin
        @(posedge env.vif.clk);
      end
      watch_occupancy(cmd, $sformatf("insert %0d into the full buckets of K", index));
      if (entry_writes.size() >= writes + 2) begin
        aim_offset = 32'((entry_writes[writes] + entry_writes[$]) / 2 - push_cycle);
      end
      require(cmd.done && cmd.status.code inside {ST_OK, ST_SPILLED}, $sformatf(
              "insert %0d into the full buckets of K: status %08h", index, cmd.status));
      inserts.push_back(cmd);
    end
    cmd = command(OP_TABLE_DELETE, LAYOUT_TABLE, inserts[0].key);
    cpu.push(cmd);
    watch_occupancy(cmd, "delete of a rule never committed");
    expect_code(cmd, ST_OK);
    cmd = command(OP_COMMIT);
    cpu.push(cmd);
    watch_occupancy(cmd, "commit of the inserts");
    for (int unsigned index = 1; index < 3; index++) begin
      cmd = command(OP_TABLE_DELETE, LAYOUT_TABLE, inserts[index].key);
      cpu.push(cmd);
      watch_occupancy(cmd, $sformatf("delete %0d of a committed rule", index));
      expect_code(cmd, ST_OK);
    end
    cmd = command(OP_COMMIT);
    cpu.push(cmd);
    watch_occupancy(cmd, "commit of two deletes");
  endtask

  // ---------------------------------------------------------------------------
  // RESET WITH AN ACCESS OPEN
  // ---------------------------------------------------------------------------
  // Opens an access, asserts reset in the cycle after its handshakes, or once its response
  // waits on a low ready, and requires that no response comes until QUIET_CYCLES after the
  // release.
  task automatic reset_open(bit address, bit data, bit read, logic [CSR_ADDR_W-1:0] addr,
                            logic [CSR_DATA_W-1:0] value, bit held, string what);
    bit address_done = !address;
    bit data_done = !data;
    bit read_done = !read;
    int unsigned responses = 0;
    int unsigned waited = 0;
    process monitor;

    cpu.bus.get(1);
    env.vif.s_axil_awvalid <= address;
    env.vif.s_axil_awaddr <= addr;
    env.vif.s_axil_wvalid <= data;
    env.vif.s_axil_wdata <= value;
    env.vif.s_axil_wstrb <= 4'hF;
    env.vif.s_axil_bready <= !held;
    env.vif.s_axil_arvalid <= read;
    env.vif.s_axil_araddr <= addr;
    env.vif.s_axil_rready <= !held;
    while (!(address_done && data_done && read_done) && waited < POLL_LIMIT) begin
      @(posedge env.vif.clk);
      waited++;
      if (!address_done && env.vif.s_axil_awready === 1'b1) begin
        address_done = 1'b1;
        env.vif.s_axil_awvalid <= 1'b0;
      end
      if (!data_done && env.vif.s_axil_wready === 1'b1) begin
        data_done = 1'b1;
        env.vif.s_axil_wvalid <= 1'b0;
      end
      if (!read_done && env.vif.s_axil_arready === 1'b1) begin
        read_done = 1'b1;
        env.vif.s_axil_arvalid <= 1'b0;
      end
    end
    require(address_done && data_done && read_done, {what, ": access not taken"});
    if (held) begin
      waited = 0;
      do begin
        @(posedge env.vif.clk);
        waited++;
      end while (env.vif.s_axil_bvalid !== 1'b1 && env.vif.s_axil_rvalid !== 1'b1 &&
                 waited < POLL_LIMIT);
      require(waited < POLL_LIMIT, {what, ": no response to hold"});
    end

    fork
      begin
        monitor = process::self();
        forever begin
          @(posedge env.vif.clk);
          responses += 32'(env.vif.s_axil_bvalid === 1'b1) + 32'(env.vif.s_axil_rvalid === 1'b1);
        end
      end
    join_none
    wait (monitor != null);
    env.assert_reset();
    env.wait_cycles(4);
    env.release_reset();
    env.vif.s_axil_bready = 1'b1;
    env.vif.s_axil_rready = 1'b1;
    env.wait_cycles(QUIET_CYCLES);
    monitor.kill();
    cpu.drive_idle();
    require(responses == 0, $sformatf("%s: %0d response cycles across the reset", what, responses));
    resets_open++;
  endtask

  task automatic open_at_reset();
    logic [CSR_DATA_W-1:0] data;
    logic [CSR_DATA_W-1:0] value;

    // Write address alone, then a write with its data first
    reset_open(1'b1, 1'b0, 1'b0, REG_KICK_BOUND, 32'h0, 1'b0, "write address open");
    value = ($urandom & 32'h3FFF_FF00) | 32'h0000_0011;
    split_write(REG_CMD_RULE, value, 4'hF, 4, 0, "data-first write after the open address");
    expect_after_reset(REG_CMD_RULE, value, "after the open write address");

    // Write data alone, then a write with its address first
    reset_open(1'b0, 1'b1, 1'b0, REG_KICK_BOUND, 32'h0000_0003, 1'b0, "write data open");
    value = $urandom & 32'h3FFF_FFFF;
    split_write(REG_CMD_RULE, value, 4'hF, 0, 4, "address-first write after the open data");
    expect_after_reset(REG_CMD_RULE, value, "after the open write data");

    // Read address taken, data not yet returned
    reset_open(1'b0, 1'b0, 1'b1, REG_ID, 32'h0, 1'b0, "read open");
    expect_after_reset(REG_CMD_RULE, 32'h0, "after the open read");

    // Write with both handshakes, performed and answered after the reset edge
    reset_open(1'b1, 1'b1, 1'b0, REG_KICK_BOUND, 32'h0000_0009, 1'b0,
               "write open after both handshakes");
    expect_after_reset(REG_CMD_RULE, 32'h0, "after the open KICK_BOUND write");

    // Responses held by a low ready
    reset_open(1'b1, 1'b1, 1'b0, REG_KICK_BOUND, 32'h0000_0013, 1'b1, "write response held");
    expect_after_reset(REG_CMD_RULE, 32'h0, "after the held write response");
    reset_open(1'b0, 1'b0, 1'b1, REG_ID, 32'h0, 1'b1, "read data held");
    expect_after_reset(REG_CMD_RULE, 32'h0, "after the held read data");

    // Push with both handshakes, and no command survives
    reset_open(1'b1, 1'b1, 1'b0, REG_CMD_PUSH, 32'h1, 1'b0,
               "push open after both handshakes");
    cpu.wait_init();
    env.wait_cycles(QUIET_CYCLES);
    split_read(REG_STATE, data, "STATE after the open push");
    require(data[STATE_CMD_LEVEL_LSB+:4] == 0 && data[STATE_STATUS_LEVEL_LSB+:5] == 0 &&
                !data[STATE_BUSY], $sformatf("STATE %08h after a reset with a push open", data));
    split_read(REG_STATUS_POP, data, "STATUS_POP after the open push");
    require(data == 0, $sformatf("STATUS_POP %08h after a reset with a push open", data));
    expect_after_reset(REG_CMD_RULE, 32'h0, "after the open push");
  endtask

  // KICK_BOUND and IRQ_PENDING at their reset values, and the word at addr
  task automatic expect_after_reset(logic [CSR_ADDR_W-1:0] addr, logic [CSR_DATA_W-1:0] value,
                                    string what);
    logic [CSR_DATA_W-1:0] data;
    split_read(REG_KICK_BOUND, data, what);
    require(data == KICK_BOUND_RESET, $sformatf("KICK_BOUND %08h %s", data, what));
    split_read(REG_IRQ_PENDING, data, what);
    require(data == 0, $sformatf("IRQ_PENDING %08h %s", data, what));
    split_read(addr, data, what);
    require(data === value, $sformatf("register %03h reads %08h %s, expected %08h", addr, data,
                                      what, value));
  endtask

  // ---------------------------------------------------------------------------
  // RESET IN EVERY CYCLE OF AN ACCESS
  // ---------------------------------------------------------------------------
  // Raises an access of the kind, asserts reset after the given number of clock edges and
  // requires no response across the reset. complete is set when the response came first.
  task automatic reset_after(int unsigned kind, int unsigned edges, output bit complete);
    logic [CSR_ADDR_W-1:0] addrs[3] = '{REG_KICK_BOUND, REG_CMD_PUSH, REG_STATUS_POP};
    string names[3] = '{"KICK_BOUND write", "CMD_PUSH write", "STATUS_POP read"};
    bit read = kind == 2;
    bit address_done = read;
    bit data_done = read;
    bit read_done = !read;
    int unsigned responses = 0;
    process monitor;
    chn_tb_cmd cmd;
    logic [CSR_DATA_W-1:0] data;
    string what = $sformatf("%s with reset after %0d edges", names[kind], edges);

    if (kind == 1) begin
      cmd = command(4'd0);
      cmd.tag = 8'($urandom_range(1, 255));
      cpu.stage(cmd);
    end
    cpu.bus.get(1);
    env.vif.s_axil_awvalid <= !read;
    env.vif.s_axil_awaddr <= addrs[kind];
    env.vif.s_axil_wvalid <= !read;
    env.vif.s_axil_wdata <= 32'h0000_0009;
    env.vif.s_axil_wstrb <= 4'hF;
    env.vif.s_axil_bready <= 1'b1;
    env.vif.s_axil_arvalid <= read;
    env.vif.s_axil_araddr <= addrs[kind];
    env.vif.s_axil_rready <= 1'b1;
    complete = 1'b0;
    repeat (edges) begin
      @(posedge env.vif.clk);
      if (!address_done && env.vif.s_axil_awready === 1'b1) begin
        address_done = 1'b1;
        env.vif.s_axil_awvalid <= 1'b0;
      end
      if (!data_done && env.vif.s_axil_wready === 1'b1) begin
        data_done = 1'b1;
        env.vif.s_axil_wvalid <= 1'b0;
      end
      if (!read_done && env.vif.s_axil_arready === 1'b1) begin
        read_done = 1'b1;
        env.vif.s_axil_arvalid <= 1'b0;
      end
      if (env.vif.s_axil_bvalid === 1'b1 || env.vif.s_axil_rvalid === 1'b1) begin
        complete = 1'b1;
        break;
      end
    end
    env.vif.s_axil_bready <= 1'b0;
    env.vif.s_axil_rready <= 1'b0;

    fork
      begin
        monitor = process::self();
        forever begin
          @(posedge env.vif.clk);
          responses += 32'(env.vif.s_axil_bvalid === 1'b1) + 32'(env.vif.s_axil_rvalid === 1'b1);
        end
      end
    join_none
    wait (monitor != null);
    env.assert_reset();
    env.wait_cycles(4);
    env.release_reset();
    env.vif.s_axil_bready = 1'b1;
    env.vif.s_axil_rready = 1'b1;
    env.wait_cycles(QUIET_CYCLES);
    monitor.kill();
    cpu.drive_idle();
    if (!complete) begin
      require(responses == 0, $sformatf("%s: %0d response cycles across the reset", what,
                                        responses));
      reset_cycles++;
    end

    // Nothing left of the access
    cpu.wait_init();
    env.wait_cycles(QUIET_CYCLES);
    split_read(REG_STATE, data, what);
    require(data[STATE_CMD_LEVEL_LSB+:4] == 0 && data[STATE_STATUS_LEVEL_LSB+:5] == 0 &&
                !data[STATE_BUSY], $sformatf("%s: STATE %08h after the reset", what, data));
    split_read(REG_STATUS_POP, data, what);
    require(data == 0, $sformatf("%s: STATUS_POP %08h after the reset", what, data));
    split_read(REG_CMD_CTRL, data, what);
    require(data == 0, $sformatf("%s: CMD_CTRL %08h after the reset", what, data));
    expect_after_reset(REG_CMD_RULE, 32'h0, {"after the ", what});
  endtask

  task automatic reset_sweep();
    bit complete;
    for (int unsigned kind = 0; kind < 3; kind++) begin
      complete = 1'b0;
      for (int unsigned edges = 0; edges < POLL_LIMIT && !complete; edges++) begin
        reset_after(kind, edges, complete);
      end
      require(complete, $sformatf("reset sweep %0d: the access never completed", kind));
    end
  endtask
endclass
