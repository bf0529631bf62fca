// REGISTER ACCESSES THAT MEET
class chn_tb_meet_test extends chn_tb_gaps_test;
  localparam int unsigned RESPONSE_DELAY = 2;  // write response after the later handshake
  localparam int unsigned READ_DELAY = 3;  // read data after the address handshake
  localparam int unsigned BASE_DELAY = 3;
  localparam int unsigned ENGINE_STATUS_PUSH = 8;
  localparam int unsigned LAYOUT_TABLE = 0;
  localparam int unsigned INSERT_TABLE = 2;
  localparam int unsigned HOLD_TABLE = 3;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_KEY1 = REG_CMD_KEY0 + 12'h4;
  localparam int unsigned POLL_LIMIT = 64;
  localparam int unsigned QUIET_CYCLES = 32;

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

  function new(chn_tb_env env);
    super.new(env);
  endfunction

  task run(string name);
    longint unsigned start_cycle;
    if (name != "register_meet") begin
      super.run(name);
      return;
    end
    env.test_name = name;
    env.reset();
    fork
      env.source.run();
      env.scoreboard.run();
      env.watchdog();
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
    kick_bound_meet();
    open_at_reset();
    $display("register_meet: %0d write orders, %0d read and write meets at offsets %0d to %0d, %0d resets with an access open (figure)",
             write_orders, meets, lowest_offset, highest_offset, resets_open);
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

  task automatic build_layout();
    cpu.write_reg(REG_KICK_BOUND, 0);
    push(OP_SET_TUPLE, LAYOUT_TABLE, '0, make_desc(0, ADDR_W));
    collect_all();
    build_solvers();
    kick_row[0] = 1;
    kick_row[1] = 2;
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
    build_layout();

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
endclass
