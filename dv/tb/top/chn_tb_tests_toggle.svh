// TOGGLE SWEEP
// Keys meant for one row are solved from the H3 matrices of the mask and hash unit. They only
// choose the stimulus, and every status, result and register read is checked against the
// reference model.
class chn_tb_toggle_test extends chn_tb_regs_test;
  localparam int unsigned SOLVE_LSB = 96;  // key word 3, the destination address
  localparam int unsigned SOLVE_BITS = 21;
  localparam int unsigned INDEX_BITS = 11;
  localparam int unsigned PAIR_W = 16;  // way 1 row in [15:8], way 0 row in [7:0]
  localparam int unsigned ROW_SLOTS = WAYS * SLOTS_PER_ROW;
  localparam int unsigned RULE_BITS = 14;
  localparam int unsigned TABLE_W = 4;
  localparam int unsigned ADDR_SPACE = 1 << CSR_ADDR_W;

  // HASH SOLVER
  int unsigned row_bits;
  logic [PAIR_W-1:0] basis_pair[MAX_TABLES][PAIR_W];
  logic [SOLVE_BITS-1:0] basis_combo[MAX_TABLES][PAIR_W];
  bit basis_used[MAX_TABLES][PAIR_W];

  // REGISTER MODEL
  logic [7:0] kick_value;
  logic [2:0] enable_value;
  logic [15:0] count_hi_value;
  int unsigned full_seen_at;  // FULL and INVALID statuses counted at the last clear
  int unsigned invalid_seen_at;

  // FLOWS
  flow_t wide_flow;  // every address, port and in_port bit set
  flow_t proto_flow;  // next header 255
  flow_t v4_flow;
  flow_t ovf_flow;
  flow_t row_flow;  // base of the keys solved for one row
  key_t row_keys[MAX_TABLES][ROW_SLOTS];
  int unsigned target_row;
  bit streaming = 1'b0;

  // FIGURES
  int unsigned streamed_headers = 0;
  int unsigned map_reads = 0;
  int unsigned ignored_writes = 0;
  int unsigned fill_placed[MAX_TABLES];

  function new(chn_tb_env env);
    super.new(env);
    row_bits = $clog2(env.rows_per_way);
  endfunction

  task run(string name);
    if (name != "toggle_sweep") begin
      super.run(name);
      return;
    end
    env.test_name = name;
    counted = new(env.vif, model, env.source.accepted_box, env.sink.result_box);
    fast = counted;
    env.scoreboard = counted;
    env.reset();
    fork
      env.source.run();
      counted.run();
      env.watchdog();
    join_none
    env.start_sink();
    toggle_sweep();
    env.finish();
  endtask

  task automatic toggle_sweep();
    longint unsigned start_cycle = env.vif.cycle;
    longint unsigned fill_cycle;
    forget_registers();
    cpu.wait_init();
    build_solvers();
    make_flows();
    descriptor_walk();
    lookup_rules();
    row_rules();
    overflow_rules();
    register_walk();
    fill_cycle = env.vif.cycle;
    fill_tables();
    restart();
    map_sweep("after the final reset");
    quiesce_all();
    $display("toggle_sweep: %0d cycles, %0d in the table fills, row %0d for the row rules",
             env.vif.cycle - start_cycle, env.vif.cycle - fill_cycle, target_row);
    $display(
        "toggle_sweep: %0d results checked, %0d headers streamed under commands, %0d register reads compared, %0d writes to read-only or unmapped words",
        counted.checked, streamed_headers, map_reads, ignored_writes);
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      $display("toggle_sweep: table %0d filled to %0d of %0d slots", table_num,
               fill_placed[table_num], WAYS * SLOTS_PER_ROW * env.rows_per_way);
    end
  endtask

  // ---------------------------------------------------------------------------
  // HASH SOLVER
  // ---------------------------------------------------------------------------
  // Rows of a key under an all-ones mask
  function logic [PAIR_W-1:0] row_pair(int unsigned table_num, key_t key);
    logic [PAIR_W-1:0] pair = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      for (int unsigned bit_index = 0; bit_index < row_bits; bit_index++) begin
        pair[8*way+bit_index] = ^(key & chn_h3_pkg::H3_COLUMN[TABLE_W'(table_num)][way][bit_index]);
      end
    end
    return pair;
  endfunction

  // Echelon basis of the row pairs of the solver bits
  function void build_solvers();
    key_t unit;
    logic [PAIR_W-1:0] pair;
    logic [SOLVE_BITS-1:0] combo;
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      foreach (basis_used[table_num][pos]) begin
        basis_used[table_num][pos] = 1'b0;
      end
      for (int unsigned bit_index = 0; bit_index < SOLVE_BITS; bit_index++) begin
        unit = '0;
        unit[SOLVE_LSB+bit_index] = 1'b1;
        pair = row_pair(table_num, unit);
        combo = SOLVE_BITS'(1) << bit_index;
        for (int pos = PAIR_W - 1; pos >= 0; pos--) begin
          if (!pair[pos]) begin
            continue;
          end
          if (basis_used[table_num][pos]) begin
            pair ^= basis_pair[table_num][pos];
            combo ^= basis_combo[table_num][pos];
          end else begin
            basis_used[table_num][pos]  = 1'b1;
            basis_pair[table_num][pos]  = pair;
            basis_combo[table_num][pos] = combo;
            break;
          end
        end
      end
      for (int unsigned bit_index = 0; bit_index < row_bits; bit_index++) begin
        require(basis_used[table_num][bit_index] && basis_used[table_num][8+bit_index], $sformatf(
                "toggle_sweep: the solver bits of table %0d cannot reach every row", table_num));
      end
    end
  endfunction

  // The base key with the index above the solver bits, which are set to give the two rows.
  function key_t row_key(int unsigned table_num, key_t base, int unsigned index,
                         int unsigned way0_row, int unsigned way1_row);
    key_t key = base;
    logic [PAIR_W-1:0] target = {8'(way1_row), 8'(way0_row)};
    logic [PAIR_W-1:0] want;
    logic [SOLVE_BITS-1:0] combo = '0;
    key[SOLVE_LSB+:SOLVE_BITS+INDEX_BITS] = {INDEX_BITS'(index), SOLVE_BITS'(0)};
    want = target ^ row_pair(table_num, key);
    for (int pos = PAIR_W - 1; pos >= 0; pos--) begin
      if (want[pos] && basis_used[table_num][pos]) begin
        want ^= basis_pair[table_num][pos];
        combo ^= basis_combo[table_num][pos];
      end
    end
    key[SOLVE_LSB+:SOLVE_BITS] = combo;
    if (row_pair(table_num, key) != target) begin
      chn_tb_report::error($sformatf(
                           "toggle_sweep: no key of index %0d reaches rows %0d and %0d of table %0d",
                           index,
                           way0_row,
                           way1_row,
                           table_num
                           ));
    end
    return key;
  endfunction

  // ---------------------------------------------------------------------------
  // FLOWS AND HEADERS
  // ---------------------------------------------------------------------------
  function flow_t key_to_flow(key_t key);
    flow_t flow;
    flow.ipv6 = key[FAMILY_LSB+:FAMILY_W] == FAMILY_IPV6;
    flow.src_addr = key[SRC_ADDR_LSB+:ADDR_W];
    flow.dst_addr = key[DST_ADDR_LSB+:ADDR_W];
    flow.protocol = key[PROTOCOL_LSB+:PROTOCOL_W];
    flow.src_port = key[SRC_L4_LSB+:L4_W];
    flow.dst_port = key[DST_L4_LSB+:L4_W];
    flow.in_port = key[IN_PORT_LSB+:IN_PORT_W];
    return flow;
  endfunction

  task automatic make_flows();
    wide_flow = '{
        ipv6: 1'b1,
        src_addr: '1,
        dst_addr: '1,
        protocol: chn_frame_pkg::PROTO_UDP,
        src_port: '1,
        dst_port: '1,
        in_port: '1
    };
    proto_flow = '{
        ipv6: 1'b1,
        src_addr: '0,
        dst_addr: '0,
        protocol: 8'hFF,
        src_port: '0,
        dst_port: '0,
        in_port: '0
    };
    v4_flow = flows.random_flow();
    v4_flow.ipv6 = 1'b0;
    v4_flow.src_addr[ADDR_W-33:0] = '0;
    v4_flow.dst_addr[ADDR_W-33:0] = '0;
    ovf_flow = flows.random_flow();
    row_flow = flows.random_flow();
    row_flow.ipv6 = 1'b1;
    row_flow.protocol = chn_frame_pkg::PROTO_UDP;
  endtask

  function chn_tb_header flow_header(flow_t flow, string kind);
    return flows.header(flow, kind);
  endfunction

  function void send_flow(flow_t flow, string kind);
    send(flow_header(flow, kind));
  endfunction

  function void send_miss();
    send_flow(flows.random_flow(), "miss");
  endfunction

  // Keeps the header queue from running dry while streaming is set
  task automatic feed(chn_tb_header header);
    while (streaming) begin
      if (env.source.queued - env.source.accepted < 4) begin
        send(header.copy());
        streamed_headers++;
      end
      @(posedge env.vif.clk);
    end
  endtask

  // A command run while one key streams, so that the engine's writes to that key's rows meet
  // a lookup at the edge they land.
  task automatic streamed(chn_tb_cmd cmd, chn_tb_header header);
    streaming = 1'b1;
    fork
      feed(header);
    join_none
    cpu.push(cmd);
    cpu.sync();
    streaming = 1'b0;
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // COMMANDS
  // ---------------------------------------------------------------------------
  function desc_t odd_desc();
    return make_desc(127, 127, 15, 15, 7, 1, 7);
  endfunction

  function desc_t full_desc();
    return make_desc(128, 128, 16, 16, 8, 2, 10);
  endfunction

  task automatic push_all(chn_tb_cmd cmds[$]);
    foreach (cmds[index]) begin
      cpu.push(cmds[index]);
    end
    cpu.sync();
  endtask

  task automatic expect_all(chn_tb_cmd cmds[$], logic [3:0] code);
    foreach (cmds[index]) begin
      expect_code(cmds[index], code);
    end
  endtask

  // Pushes with the command level known from the statuses outstanding, and collects as it goes.
  task automatic push_lean(chn_tb_cmd cmd);
    bit got;
    cpu.stage(cmd);
    while (cpu.outstanding.size() >= CMD_FIFO_DEPTH) begin
      cpu.collect(got);
      if (!got) begin
        env.wait_cycles(2);
      end
    end
    cpu.push_staged(cmd, RESP_OKAY);
    if (cpu.outstanding.size() > 2) begin
      cpu.collect(got);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DESCRIPTORS
  // ---------------------------------------------------------------------------
  // Every table goes from zero through the odd descriptor to the full one, and the overflow
  // commands carry both, so that each field bit rises and falls.
  task automatic descriptor_walk();
    chn_tb_cmd cmds[$];
    desc_t full = full_desc();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      cmds.push_back(command(OP_SET_TUPLE, table_num, '0, odd_desc()));
    end
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      cmds.push_back(command(OP_SET_TUPLE, table_num, '0, full_desc()));
    end
    push_all(cmds);
    expect_all(cmds, ST_OK);
    for (int unsigned table_num = 0; table_num < MAX_TABLES; table_num++) begin
      expect_reg(REG_TABLE_DESC + 12'(8 * table_num), '1,
                 table_num < env.num_tables ? full[31:0] : 32'h0, $sformatf(
                 "TABLE_DESC %0d low word", table_num));
      expect_reg(REG_TABLE_DESC + 12'(8 * table_num + 4), '1,
                 table_num < env.num_tables ? {28'h0, full[DESC_W-1:32]} : 32'h0, $sformatf(
                 "TABLE_DESC %0d high word", table_num));
    end
  endtask

  // ---------------------------------------------------------------------------
  // LOOKUP RULES
  // ---------------------------------------------------------------------------
  // Three keys in every table between them set each key bit. The wide key ties in full across
  // the tables and with an overflow rule, the next header key has walking-one priorities and
  // the IPv4 key walking-zero ones. A miss after each hit clears the entry of every table.
  task automatic lookup_rules();
    chn_tb_cmd cmds[$];
    int unsigned queued;
    int unsigned walk_prio;
    int unsigned walk_rule;
    key_t wide_key = flows.key(wide_flow);
    key_t proto_key = flows.key(proto_flow);
    key_t v4_key = flows.key(v4_flow);
    cmds.push_back(command(OP_OVF_INSERT, 0, wide_key, odd_desc(), 32'hFFFF, 32'h3FFF));
    cmds.push_back(command(OP_OVF_INSERT, 0, flows.key(ovf_flow), full_desc(), 32'h5A5A, 32'h2A5A));
    push_all(cmds);

    cmds.push_back(command(OP_TABLE_INSERT, 0, wide_key, '0, 32'hFFFF, 32'h3FFF));
    streamed(cmds[$], flow_header(wide_flow, "wide"));
    cmds.push_back(command(OP_TABLE_INSERT, 0, proto_key, '0, 32'h0001, 32'h0001));
    streamed(cmds[$], flow_header(proto_flow, "proto"));
    queued = cmds.size();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      walk_prio = 1 << table_num;
      walk_rule = 1 << (table_num % RULE_BITS);
      if (table_num != 0) begin
        cmds.push_back(command(OP_TABLE_INSERT, table_num, wide_key, '0, 32'hFFFF, 32'h3FFF));
        cmds.push_back(command(OP_TABLE_INSERT, table_num, proto_key, '0, walk_prio, walk_rule));
      end
      walk_prio ^= 32'hFFFF;
      walk_rule ^= 32'h3FFF;
      cmds.push_back(command(OP_TABLE_INSERT, table_num, v4_key, '0, walk_prio, walk_rule));
    end
    for (int unsigned index = queued; index < cmds.size(); index++) begin
      cpu.push(cmds[index]);
    end
    commit();
    expect_all(cmds, ST_OK);

    repeat (2) begin
      send_flow(wide_flow, "wide");
      send_miss();
      send_flow(proto_flow, "proto");
      send_miss();
      send_flow(v4_flow, "ipv4");
      send_miss();
      send_flow(ovf_flow, "overflow");
      send_miss();
    end
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // ROW RULES
  // ---------------------------------------------------------------------------
  // Eight keys per table solved for one row in both ways fill both buckets of that row, so the
  // generation copy after a commit reads every slot of every table set, and after their deletes
  // every slot clear. A key of table 0 streams through both commits.
  function bit row_taken(int unsigned row);
    flow_t lookup_flows[3] = '{wide_flow, proto_flow, v4_flow};
    logic [PAIR_W-1:0] pair;
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      foreach (lookup_flows[index]) begin
        pair = row_pair(table_num, flows.key(lookup_flows[index]));
        if (32'(pair[7:0]) == row || 32'(pair[15:8]) == row) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic row_rules();
    chn_tb_cmd cmds[$];
    chn_tb_header row_header;

    target_row = 0;
    while (target_row + 1 < env.rows_per_way && row_taken(
        target_row
    )) begin
      target_row++;
    end
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        row_keys[table_num][slot] = row_key(table_num, flows.key(row_flow),
                                            table_num * ROW_SLOTS + slot, target_row, target_row);
        cmds.push_back(command(
                       OP_TABLE_INSERT,
                       table_num,
                       row_keys[table_num][slot],
                       '0,
                       $urandom_range(
                           0, 65535
                       ),
                       $urandom_range(
                           0, 16383)
                       ));
      end
    end
    foreach (cmds[index]) begin
      cmds[index].tag = cpu.next_tag++;
      push_lean(cmds[index]);
    end
    cpu.sync();
    row_header = flow_header(key_to_flow(row_keys[0][0]), "row");
    streamed(command(OP_COMMIT), row_header);

    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        send_flow(key_to_flow(row_keys[table_num][slot]), "row");
      end
      send_miss();
    end
    env.drain();

    // Deletes, the overflow rules under both walk descriptors and an absent one
    cmds.delete();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
        cmds.push_back(command(OP_TABLE_DELETE, table_num, row_keys[table_num][slot]));
      end
    end
    cmds.push_back(command(OP_OVF_DELETE, 0, flows.key(wide_flow), odd_desc()));
    cmds.push_back(command(OP_OVF_DELETE, 0, flows.key(ovf_flow), full_desc()));
    foreach (cmds[index]) begin
      cmds[index].tag = cpu.next_tag++;
      push_lean(cmds[index]);
    end
    cpu.sync();
    expect_all(cmds, ST_OK);
    cmds.delete();
    cmds.push_back(command(OP_OVF_DELETE, 0, flows.key(ovf_flow), '0));
    push_all(cmds);
    expect_all(cmds, ST_ABSENT);
    streamed(command(OP_COMMIT), row_header);

    send_flow(wide_flow, "wide");
    send_flow(key_to_flow(row_keys[0][0]), "row");
    send_flow(ovf_flow, "overflow");
    send_flow(proto_flow, "proto");
    send_miss();
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // OVERFLOW RULES
  // ---------------------------------------------------------------------------
  // A rule in every overflow entry, then the delete of each, whose probe matches that entry. Every
  // other key has next header 255, so each protocol bit of the entry writes rises and falls.
  task automatic overflow_rules();
    chn_tb_cmd inserts[$];
    chn_tb_cmd deletes[$];
    key_t key;
    for (int unsigned entry = 0; entry < env.overflow_entries; entry++) begin
      key = flows.key(ovf_flow);
      key[DST_ADDR_LSB+:8] = 8'(entry);
      if (entry % 2 == 1) begin
        key[PROTOCOL_LSB+:PROTOCOL_W] = 8'hFF;
      end
      inserts.push_back(command(OP_OVF_INSERT, 0, key, full_desc(), entry, entry));
      deletes.push_back(command(OP_OVF_DELETE, 0, key, full_desc()));
    end

    foreach (inserts[index]) begin
      inserts[index].tag = cpu.next_tag++;
      push_lean(inserts[index]);
    end
    cpu.sync();
    expect_all(inserts, ST_OK);

    foreach (deletes[index]) begin
      deletes[index].tag = cpu.next_tag++;
      push_lean(deletes[index]);
    end
    cpu.sync();
    expect_all(deletes, ST_OK);
  endtask

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  function void forget_registers();
    kick_value = 8'(KICK_BOUND_RESET);
    enable_value = 3'b000;
    count_hi_value = '0;
    full_seen_at = 0;
    invalid_seen_at = 0;
  endfunction

  function bit read_write_word(logic [CSR_ADDR_W-1:0] addr);
    return addr inside {REG_KICK_BOUND, REG_EXC_ACTION, REG_IRQ_PENDING, REG_IRQ_ENABLE} ||
        (addr >= REG_CMD_KEY0 && addr <= REG_CMD_PUSH);
  endfunction

  function logic [CSR_DATA_W-1:0] merge_strobes(
      logic [CSR_DATA_W-1:0] old_value, logic [CSR_DATA_W-1:0] new_value, logic [3:0] strobe);
    logic [CSR_DATA_W-1:0] merged = old_value;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) begin
        merged[8*lane+:8] = new_value[8*lane+:8];
      end
    end
    return merged;
  endfunction

  function logic [CSR_DATA_W-1:0] state_value();
    return {16'h0, 4'h0, 4'h0, 4'd1, 1'b0, 1'b0, 1'(model.resolved_commits() % 2), 1'b1};
  endfunction

  function logic [CSR_DATA_W-1:0] pending_value();
    return {
      29'h0,
      model.code_count[ST_INVALID[2:0]] != invalid_seen_at,
      model.code_count[ST_FULL[2:0]] != full_seen_at,
      1'b0
    };
  endfunction

  // Value of a word read with the block idle, its address handshake in the given cycle
  function logic [CSR_DATA_W-1:0] map_value(logic [CSR_ADDR_W-1:0] addr, longint unsigned cycle);
    int unsigned index;
    logic [47:0] count;
    desc_t desc;
    if (addr >= REG_COUNT_HI && addr < REG_OCCUPANCY) begin
      index = 32'(addr - REG_COUNT_HI) / 4;
      if (index == 0) begin
        return 32'(count_hi_value);
      end
      count = 48'(model.counter(index, cycle));
      count_hi_value = count[47:32];
      return count[31:0];
    end
    if (addr >= REG_OCCUPANCY && addr <= REG_OCCUPANCY + 12'(4 * OVERFLOW_SOURCE)) begin
      return 32'(model.occupancy(32'(addr - REG_OCCUPANCY) / 4));
    end
    if (addr >= REG_TABLE_DESC && addr < REG_TABLE_DESC + 12'(8 * MAX_TABLES)) begin
      index = 32'(addr - REG_TABLE_DESC) / 8;
      desc  = (index < env.num_tables) ? model.table_desc[index] : '0;
      return addr[2] ? {28'h0, desc[DESC_W-1:32]} : desc[31:0];
    end
    if (addr >= REG_CMD_KEY0 && addr < REG_CMD_PUSH) begin
      index = 32'(addr - REG_CMD_KEY0) / 4;
      if (!cpu.stage_known[index]) begin
        chn_tb_report::error($sformatf("toggle_sweep: staging word %0d unknown to the bench", index
                             ));
      end
      return cpu.stage_value[index] & staging_mask(index);
    end
    case (addr)
      REG_ID: return ID_VALUE;
      REG_PARAMS: return params_value();
      REG_STATE: return state_value();
      REG_KICK_BOUND: return 32'(kick_value);
      REG_EXC_ACTION: return model.exc_action;
      REG_IRQ_PENDING: return pending_value();
      REG_IRQ_ENABLE: return 32'(enable_value);
      default: return 32'h0;  // status FIFO empty, CMD_PUSH and unmapped words
    endcase
  endfunction

  task automatic map_read(logic [CSR_ADDR_W-1:0] addr, string when);
    logic [CSR_DATA_W-1:0] data;
    logic [CSR_DATA_W-1:0] want;
    logic [1:0] resp;
    cpu.read(addr, data, resp);
    want = map_value(addr & ~CSR_ADDR_W'(3), cpu.read_address_cycle);
    map_reads++;
    if (resp !== RESP_OKAY || data !== want) begin
      chn_tb_report::error($sformatf(
                           "toggle_sweep: read of %03h %s gives %08h response %0d, expected %08h",
                           addr,
                           when,
                           data,
                           resp,
                           want
                           ));
    end
  endtask

  // Every word of the address space, then byte addresses inside unmapped words
  task automatic map_sweep(string when);
    logic [CSR_ADDR_W-1:0] unaligned[$] = '{
        12'hFFF,
        12'hFFE,
        12'hFFD,
        12'hC03,
        12'h802,
        12'h401,
        12'h345,
        12'h182,
        12'h0FF
    };
    env.drain();
    for (int unsigned addr = 0; addr < ADDR_SPACE; addr += 4) begin
      map_read(CSR_ADDR_W'(addr), when);
    end
    foreach (unaligned[index]) begin
      map_read(unaligned[index], when);
    end
  endtask

  task automatic kick_write(logic [CSR_DATA_W-1:0] data, logic [3:0] strobe);
    cpu.write_reg(REG_KICK_BOUND, data, strobe);
    if (strobe[0]) begin
      kick_value = (data[7:0] > 8'(KICK_BOUND_RESET)) ? 8'(KICK_BOUND_RESET) : data[7:0];
    end
    expect_reg(REG_KICK_BOUND, '1, 32'(kick_value), $sformatf(
               "KICK_BOUND after a write of %08h with strobes %04b", data, strobe));
  endtask

  task automatic action_write(logic [CSR_DATA_W-1:0] data, logic [3:0] strobe);
    cpu.write_reg(REG_EXC_ACTION, data, strobe);
    expect_reg(REG_EXC_ACTION, '1, model.exc_action, $sformatf(
               "EXC_ACTION after a write of %08h with strobes %04b", data, strobe));
  endtask

  task automatic enable_write(logic [CSR_DATA_W-1:0] data, logic [3:0] strobe);
    cpu.write_reg(REG_IRQ_ENABLE, data, strobe);
    if (strobe[0]) begin
      enable_value = data[2:0];
    end
    expect_reg(REG_IRQ_ENABLE, '1, 32'(enable_value), $sformatf(
               "IRQ_ENABLE after a write of %08h with strobes %04b", data, strobe));
    require(env.vif.irq === 1'b0, $sformatf("toggle_sweep: irq %b with nothing pending", env.vif.irq
            ));
  endtask

  // Strobe patterns on the read-write registers, then writes to every other word but CMD_PUSH,
  // which must change nothing that the map sweep reads.
  task automatic register_walk();
    logic [CSR_DATA_W-1:0] staged[STAGE_WORDS];
    logic [CSR_DATA_W-1:0] patterns[4] = '{
        32'hFFFF_FFFF,
        32'h0000_0000,
        32'hA5A5_A5A5,
        32'h5A5A_5A5A
    };
    logic [3:0] strobes[4] = '{4'b0101, 4'b1010, 4'b0110, 4'b1001};
    logic [CSR_ADDR_W-1:0] unaligned[$] = '{
        12'h001,
        12'h002,
        12'h003,
        12'hFFF,
        12'hC01,
        12'h802,
        12'h403,
        12'h7FE,
        12'hBFD
    };

    expect_reg(REG_IRQ_PENDING, '1, pending_value(), "IRQ_PENDING before the walk");
    cpu.write_reg(REG_IRQ_PENDING, 32'h6);
    full_seen_at = model.code_count[ST_FULL[2:0]];
    invalid_seen_at = model.code_count[ST_INVALID[2:0]];

    kick_write(32'h0000_0055, 4'hF);
    kick_write(32'h0000_002A, 4'hF);
    kick_write(32'hFFFF_FF7F, 4'hF);
    kick_write(32'h0000_00C9, 4'hF);
    kick_write(32'h0000_0001, 4'b1110);
    kick_write(32'h0000_003C, 4'b0001);
    kick_write(32'(KICK_BOUND_RESET), 4'hF);

    action_write(32'hFFFF_FFFF, 4'b0001);
    action_write(32'hFFFF_FFFF, 4'b0010);
    action_write(32'h0000_0000, 4'b0001);
    action_write(32'h5555_5555, 4'b0011);
    action_write(32'hAAAA_AAAA, 4'b1110);
    action_write(32'h0000_0000, 4'b1100);
    action_write(EXC_ACTION_RESET, 4'hF);

    enable_write(32'h0000_0007, 4'b0001);
    enable_write(32'h0000_0000, 4'b1110);
    enable_write(32'hFFFF_FFFA, 4'hF);
    enable_write(32'h0000_0005, 4'hF);
    enable_write(32'h0000_0000, 4'hF);

    for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
      staged[index] = $urandom;
      cpu.write_reg(REG_CMD_KEY0 + 12'(4 * index), staged[index]);
    end
    foreach (patterns[pass]) begin
      for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
        cpu.write_reg(REG_CMD_KEY0 + 12'(4 * index), patterns[pass], strobes[pass]);
        staged[index] = merge_strobes(staged[index], patterns[pass], strobes[pass]);
      end
    end
    cpu.forget_staging();
    for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
      expect_reg(REG_CMD_KEY0 + 12'(4 * index), '1, staged[index] & staging_mask(index), $sformatf(
                 "staging word %0d after strobed writes", index));
      cpu.stage_value[index] = staged[index] & staging_mask(index);
      cpu.stage_known[index] = 1'b1;
    end

    for (int unsigned addr = 0; addr < ADDR_SPACE; addr += 4) begin
      if (!read_write_word(CSR_ADDR_W'(addr))) begin
        cpu.write_reg(CSR_ADDR_W'(addr), (addr % 8 == 0) ? 32'hFFFF_FFFF : 32'hA5A5_5A5A);
        ignored_writes++;
      end
    end
    foreach (unaligned[index]) begin
      cpu.write_reg(unaligned[index], 32'hFFFF_FFFF, 4'(index + 1));
      ignored_writes++;
    end
    map_sweep("after the register walk");
  endtask

  // ---------------------------------------------------------------------------
  // TABLE FILLS
  // ---------------------------------------------------------------------------
  // One table at a time is filled to its last slot with eight keys per row, each row solved in
  // both ways, so no insert needs a kick. A reset between tables keeps the model short and
  // takes every occupancy word back to zero. The keys have next header 255, so the probe
  // readback of every table sees each protocol bit rise and fall.
  task automatic restart();
    env.drain();
    env.assert_reset();
    counted.indexes.delete();
    env.wait_cycles(4);
    env.release_reset();
    forget_registers();
    for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
      cpu.stage_value[index] = '0;
      cpu.stage_known[index] = 1'b1;
    end
    cpu.wait_init();
  endtask

  task automatic fill_tables();
    chn_tb_cmd cmd;
    key_t base = flows.key(row_flow);
    int unsigned ok_before;
    base[PROTOCOL_LSB+:PROTOCOL_W] = 8'hFF;
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      restart();
      cmd = command(OP_SET_TUPLE, table_num, '0, full_desc());
      cpu.run_cmd(cmd);
      expect_code(cmd, ST_OK);
      ok_before = model.code_count[ST_OK[2:0]];
      for (int unsigned row = 0; row < env.rows_per_way; row++) begin
        for (int unsigned slot = 0; slot < ROW_SLOTS; slot++) begin
          cmd = command(
              OP_TABLE_INSERT,
              table_num,
              row_key(
                  table_num, base, row * ROW_SLOTS + slot, row, row
              ),
              '0,
              table_num + 1,
              table_num + 1
          );
          cmd.tag = 8'(table_num);
          push_lean(cmd);
        end
      end
      cpu.sync();
      fill_placed[table_num] = model.code_count[ST_OK[2:0]] - ok_before;
      check_occupancy($sformatf("after table %0d was filled", table_num));
    end
  endtask
endclass
