class chn_tb_test;
  chn_tb_env env;
  chn_tb_cpu cpu;
  chn_tb_ref_model model;
  chn_tb_stimulus stimulus;
  chn_tb_header pool[$];

  extern task pcap_cases();
  extern task full_tie_order();
  extern task send_tie_headers(int unsigned rule_index, int unsigned source, string what);

  function new(chn_tb_env env);
    this.env = env;
    cpu = env.cpu;
    model = env.model;
    stimulus = env.stimulus;
  endfunction

  task run(string name);
    env.test_name = name;
    env.reset();
    env.start();
    case (name)
      "six_rule": six_rule();
      "random_lookup": random_lookup();
      "commit_midflight": commit_midflight();
      "latency": latency();
      "throughput": throughput();
      "mapped_v4": mapped_v4();
      "ovf_not_duplicate": ovf_not_duplicate();
      "irq_status_level": irq_status_level();
      "cmd_fifo_full": cmd_fifo_full();
      "csr_readback": csr_readback();
      "set_tuple_reuse": set_tuple_reuse();
      "pcap_cases": pcap_cases();
      "full_tie_order": full_tie_order();
      default: chn_tb_report::error({"unknown test ", name});
    endcase
    env.finish();
  endtask

  // HELPERS
  function chn_tb_cmd command(logic [3:0] opcode, int unsigned table_num = 0, key_t key = '0,
                              desc_t desc = '0, int unsigned rule_priority = 0,
                              int unsigned rule_index = 0);
    chn_tb_cmd cmd = new(opcode, table_num, key, desc, rule_priority, rule_index);
    return cmd;
  endfunction

  task automatic push(logic [3:0] opcode, int unsigned table_num = 0, key_t key = '0,
                      desc_t desc = '0, int unsigned rule_priority = 0,
                      int unsigned rule_index = 0);
    cpu.push(command(opcode, table_num, key, desc, rule_priority, rule_index));
  endtask

  task automatic commit();
    cpu.push(command(OP_COMMIT));
    cpu.sync();
  endtask

  function void expect_code(chn_tb_cmd cmd, logic [3:0] code);
    if (!cmd.done) begin
      chn_tb_report::error($sformatf("%s: no status", cmd.text()));
    end else if (cmd.status.code != code) begin
      chn_tb_report::error($sformatf("%s: status %s, expected %s", cmd.text(),
                                     code_name(cmd.status.code), code_name(code)));
    end
  endfunction

  function void require(bit condition, string message);
    if (!condition) begin
      chn_tb_report::error(message);
    end
  endfunction

  function key_t ipv4_key(logic [31:0] src_addr, logic [FAMILY_W-1:0] family = FAMILY_IPV4);
    key_t key = '0;
    key[SRC_ADDR_LSB+ADDR_W-1-:32] = src_addr;
    key[FAMILY_LSB+:FAMILY_W] = family;
    return key;
  endfunction

  function void send(chn_tb_header header, int hand_rule = HAND_NONE);
    header.hand_rule = hand_rule;
    env.source.send(header);
  endfunction

  function void fill_pool(int unsigned count);
    pool.delete();
    repeat (count) begin
      pool.push_back(stimulus.random_valid());
    end
  endfunction

  // Mostly pool headers so that rules hit, some fresh ones and about 5% corrupted.
  function chn_tb_header mixed_header();
    int unsigned pick = $urandom_range(0, 99);
    chn_tb_header header;
    if (pick < 5) begin
      return stimulus.random_corrupt();
    end
    if (pick < 25) begin
      return stimulus.random_valid();
    end
    header = pool[$urandom_range(0, pool.size() - 1)].copy();
    header.kind = "pool";
    return header;
  endfunction

  function key_t pool_key();
    return pool[$urandom_range(0, pool.size() - 1)].key;
  endfunction

  task automatic random_tuples();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      push(OP_SET_TUPLE, table_num, '0, stimulus.random_desc());
    end
    cpu.sync();
  endtask

  task automatic random_table_insert(int unsigned table_num);
    desc_t desc = model.table_desc[table_num];
    push(OP_TABLE_INSERT, table_num, stimulus.rule_key(pool_key(), desc), '0,
         stimulus.random_priority(), stimulus.random_rule_index());
  endtask

  task automatic random_overflow_insert();
    desc_t desc = stimulus.random_desc();
    push(OP_OVF_INSERT, 0, stimulus.rule_key(pool_key(), desc), desc, stimulus.random_priority(),
         stimulus.random_rule_index());
  endtask

  // Deletes a pending rule picked from the model, or an absent one.
  task automatic random_delete(bit overflow);
    model_rule_t candidates[$];
    model_rule_t rule;
    desc_t desc;
    foreach (model.pending.rules[index]) begin
      if (model.pending.rules[index].overflow == overflow) begin
        candidates.push_back(model.pending.rules[index]);
      end
    end
    if (candidates.size() == 0 || $urandom_range(0, 5) == 0) begin
      desc = stimulus.random_desc();
      if (overflow) begin
        push(OP_OVF_DELETE, 0, stimulus.rule_key(pool_key(), desc), desc);
      end else begin
        push(OP_TABLE_DELETE, $urandom_range(0, env.num_tables - 1), pool_key());
      end
      return;
    end
    rule = candidates[$urandom_range(0, candidates.size() - 1)];
    if (overflow) begin
      push(OP_OVF_DELETE, 0, stimulus.rule_key(rule.value, rule.desc), rule.desc);
    end else begin
      push(OP_TABLE_DELETE, rule.table_num, stimulus.rule_key(rule.value, rule.desc));
    end
  endtask

  // SIX RULES
  // The rule set and tuple tables of Tuple Space Search in "Data Path Processing in Fast
  // Programmable Routers", section Packet Classification. The two fields are the IPv6 source
  // and destination prefixes, and each tuple gets its own table.
  function int six_rule_winner(logic [2:0] src_top, logic [2:0] dst_top);
    if (src_top[2:1] == 2'b00 && dst_top[2:1] == 2'b00) return 1;
    if (src_top[2] == 1'b0 && dst_top[2:1] == 2'b01) return 2;
    if (src_top[2] == 1'b1 && dst_top[2] == 1'b0) return 3;
    if (src_top[2:1] == 2'b00 && dst_top[2] == 1'b0) return 4;
    if (src_top[2] == 1'b0 && dst_top[2] == 1'b1) return 5;
    if (dst_top[2] == 1'b1) return 6;
    return HAND_MISS;
  endfunction

  task automatic six_rule();
    int unsigned src_len[5] = '{0, 1, 1, 2, 2};
    int unsigned dst_len[5] = '{1, 1, 2, 1, 2};
    logic [1:0] rule_src[6] = '{2'b00, 2'b00, 2'b10, 2'b00, 2'b00, 2'b00};
    logic [1:0] rule_dst[6] = '{2'b00, 2'b01, 2'b00, 2'b00, 2'b10, 2'b10};
    int unsigned rule_table[6] = '{4, 2, 1, 3, 1, 0};
    chn_tb_cmd inserts[6];
    chn_tb_header header;
    key_t key;
    logic [ADDR_W-1:0] src_addr;
    logic [ADDR_W-1:0] dst_addr;

    env.source.gap_permille = 100;
    env.sink.stall_permille = 100;
    cpu.wait_init();
    for (int unsigned table_num = 0; table_num < 5; table_num++) begin
      push(OP_SET_TUPLE, table_num, '0, make_desc(src_len[table_num], dst_len[table_num]));
    end
    for (int unsigned rule = 0; rule < 6; rule++) begin
      key = stimulus.rule_key('0, '0);
      key[SRC_ADDR_LSB+ADDR_W-1-:2] = rule_src[rule];
      key[DST_ADDR_LSB+ADDR_W-1-:2] = rule_dst[rule];
      inserts[rule] = command(OP_TABLE_INSERT, rule_table[rule], key, '0, 60 - 10 * rule, rule + 1);
      cpu.push(inserts[rule]);
    end
    cpu.sync();
    foreach (inserts[rule]) begin
      expect_code(inserts[rule], ST_OK);
    end

    // Nothing is committed yet
    repeat (8) begin
      send(stimulus.random_valid(), HAND_MISS);
    end
    env.drain();
    commit();

    repeat (2) begin
      for (int unsigned src_top = 0; src_top < 8; src_top++) begin
        for (int unsigned dst_top = 0; dst_top < 8; dst_top++) begin
          src_addr = {$urandom, $urandom, $urandom, $urandom};
          dst_addr = {$urandom, $urandom, $urandom, $urandom};
          src_addr[ADDR_W-1-:3] = 3'(src_top);
          dst_addr[ADDR_W-1-:3] = 3'(dst_top);
          header = stimulus.ipv6(src_addr, dst_addr);
          require(header.exc_class == 0, "six_rule: IPv6 header is not well formed");
          send(header, six_rule_winner(3'(src_top), 3'(dst_top)));
        end
      end
    end
    for (int unsigned count = 0; count < 16; count++) begin
      header = stimulus.ipv4($urandom, $urandom);
      send(header, six_rule_winner(header.key[SRC_ADDR_LSB+ADDR_W-1-:3],
                                   header.key[DST_ADDR_LSB+ADDR_W-1-:3]));
    end
    env.quiesce();
  endtask

  // RANDOM LOOKUP
  task automatic random_lookup();
    int unsigned total = 4000;
    int unsigned spill_table = env.num_tables - 1;
    chn_tb_cmd cmd;
    key_t spilled_keys[$];
    logic [19:0] spilled_prefix;

    env.source.gap_permille = 150;
    env.sink.stall_permille = 150;
    env.sink.long_stall_ppm = 60;
    cpu.wait_init();
    fill_pool(48);
    random_tuples();

    // Commands the block must refuse
    push(OP_SET_TUPLE, $urandom_range(0, env.num_tables - 1), '0, stimulus.illegal_desc());
    push(OP_OVF_INSERT, 0, pool_key(), stimulus.illegal_desc(), 1, 1);
    push(4'd0);
    push(4'($urandom_range(7, 15)));
    if (env.num_tables < MAX_TABLES) begin
      push(OP_TABLE_INSERT, env.num_tables, pool_key(), '0, 1, 1);
    end

    // Table numbers past the last table. When NUM_TABLES is not a power of two, a table field cut
    // to its low bits aliases an existing table only from the next power of two on, so every
    // number up to 15 is tried. The key is fixed to leave the random sequence unchanged.
    for (int unsigned table_num = env.num_tables + 1; table_num < MAX_TABLES; table_num++) begin
      push(OP_TABLE_INSERT, table_num, pool[0].key, '0, 1, 1);
      push(OP_TABLE_DELETE, table_num, pool[0].key);
      push(OP_SET_TUPLE, table_num, '0, make_desc(8, 0));
    end

    // Rules from pool keys
    for (int unsigned table_num = 0; table_num < spill_table; table_num++) begin
      repeat ($urandom_range(3, 12)) begin
        random_table_insert(table_num);
      end
    end
    repeat (env.overflow_entries / 2) begin
      random_overflow_insert();
    end
    cpu.sync();

    // A table set tuple after rules are in: refused
    push(OP_SET_TUPLE, 0, '0, stimulus.random_desc());
    repeat (4) begin
      random_delete(1'b0);
      random_delete(1'b1);
    end

    // Spills with no cuckoo moves allowed
    push(OP_SET_TUPLE, spill_table, '0, make_desc(20, 0));
    cpu.write_reg(REG_KICK_BOUND, 0);
    cpu.sync();
    for (int unsigned count = 0; count < 3 * model.table_capacity() && model.spilled_count < 3;
         count++) begin
      cmd = command(OP_TABLE_INSERT, spill_table, stimulus.rule_key('0, '0), '0,
                    stimulus.random_priority(), stimulus.random_rule_index());
      cpu.push(cmd);
      if (count % 16 == 15) begin
        cpu.sync();
      end
    end
    cpu.sync();
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
    foreach (model.pending.rules[index]) begin
      if (model.pending.rules[index].overflow &&
          model.pending.rules[index].desc == model.table_desc[spill_table]) begin
        spilled_keys.push_back(model.pending.rules[index].value);
      end
    end
    $display("random_lookup: %0d commands before the first commit", cpu.pushed);
    require(spilled_keys.size() != 0, "random_lookup: no insert spilled");
    foreach (spilled_keys[index]) begin
      push(OP_TABLE_INSERT, spill_table, stimulus.rule_key(spilled_keys[index], make_desc(20, 0)),
           '0, 3, 3);
    end
    commit();

    // Traffic with updates under it
    for (int unsigned count = 0; count < total; count++) begin
      if (spilled_keys.size() != 0 && $urandom_range(0, 19) == 0) begin
        spilled_prefix = spilled_keys[$urandom_range(0, spilled_keys.size() - 1)][KEY_W-1-:20];
        send(stimulus.ipv4({spilled_prefix, 12'($urandom)}, $urandom, "spilled"));
      end else begin
        send(mixed_header());
      end
    end
    for (int unsigned round = 0; round < 60 && env.source.accepted < total * 3 / 4; round++) begin
      env.wait_cycles($urandom_range(100, 500));
      repeat (2) begin
        random_delete(1'b1);
      end
      repeat (3) begin
        random_overflow_insert();
      end
      random_delete(1'b0);
      random_table_insert($urandom_range(0, spill_table - 1));
      if (spilled_keys.size() != 0 && $urandom_range(0, 2) == 0) begin
        push(OP_TABLE_DELETE, spill_table, spilled_keys.pop_front());
      end
      cpu.sync();
      cpu.push(command(OP_COMMIT));
    end
    env.quiesce();
    require(env.scoreboard.generation_count[0] != 0 && env.scoreboard.generation_count[1] != 0,
            "random_lookup: no commit under traffic");
    $display("random_lookup: %0d spilled inserts, %0d results of generation 0, %0d of generation 1",
             model.spilled_count, env.scoreboard.generation_count[0],
             env.scoreboard.generation_count[1]);
  endtask

  // COMMIT WITH HEADERS IN FLIGHT
  task automatic commit_midflight();
    int unsigned total = 6000;
    int unsigned rounds = 0;
    int unsigned table_num;
    desc_t desc;
    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    cpu.wait_init();
    fill_pool(32);
    random_tuples();
    for (table_num = 0; table_num < env.num_tables; table_num++) begin
      repeat (4) begin
        random_table_insert(table_num);
      end
    end
    commit();
    for (int unsigned count = 0; count < total; count++) begin
      send(mixed_header());
    end

    // Each round adds a rule for a pool key and commits at once, so that the flips land
    // between back-to-back headers
    while (env.source.accepted < total - 300 && rounds < 400) begin
      table_num = $urandom_range(0, env.num_tables - 1);
      desc = model.table_desc[table_num];
      push(OP_TABLE_INSERT, table_num, pool_key() & desc_mask(desc), '0,
           stimulus.random_priority(), stimulus.random_rule_index());
      if (rounds % 8 == 7) begin
        random_delete(1'b0);
      end
      cpu.push(command(OP_COMMIT));
      rounds++;
    end
    env.quiesce();
    require(env.scoreboard.generation_count[0] != 0 && env.scoreboard.generation_count[1] != 0,
            "commit_midflight: results of one generation only");
    require(rounds >= 10, $sformatf("commit_midflight: only %0d commits under traffic", rounds));
    $display("commit_midflight: %0d commits under traffic, %0d headers with an open epoch range, generation 0/1 results %0d/%0d",
             rounds, env.scoreboard.open_ranges, env.scoreboard.generation_count[0],
             env.scoreboard.generation_count[1]);
  endtask

  // LATENCY
  task automatic latency();
    int unsigned total = 8000;
    env.source.gap_permille = 0;
    cpu.wait_init();
    fill_pool(32);
    random_tuples();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      repeat (3) begin
        random_table_insert(table_num);
      end
    end
    commit();
    for (int unsigned count = 0; count < total; count++) begin
      send(mixed_header());
    end

    // Sink phases: ready, short stalls, long stalls
    while (!env.source.idle()) begin
      env.sink.stall_permille = 0;
      env.wait_cycles($urandom_range(100, 600));
      env.sink.stall_permille = 300;
      env.wait_cycles($urandom_range(100, 600));
      env.sink.stall_permille = 1000;
      env.wait_cycles($urandom_range(1, 40));
      env.sink.stall_permille = 0;
      env.wait_cycles($urandom_range(100, 400));
      if ($urandom_range(0, 2) == 0) begin
        env.sink.stall_permille = 1000;
        env.wait_cycles($urandom_range(1000, 4000));
      end
    end
    env.sink.stall_permille = 0;
    env.quiesce();
    require(env.scoreboard.fixed_checked != 0, "latency: no header met an empty result queue");
    require(env.scoreboard.ready_checked != 0, "latency: no header had the sink ready throughout");
    $display("latency: fixed %0d cycles (%0d headers), max with the sink ready %0d cycles (%0d headers), overall max %0d (figure)",
             env.scoreboard.fixed_latency_seen, env.scoreboard.fixed_checked,
             env.scoreboard.max_ready_latency, env.scoreboard.ready_checked,
             env.scoreboard.max_latency);
  endtask

  // THROUGHPUT
  task automatic throughput();
    int unsigned total = 100_000;
    longint unsigned cycles;
    chn_tb_header header;
    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    cpu.wait_init();
    fill_pool(900);
    repeat (100) begin
      pool.push_back(stimulus.random_corrupt());
    end
    for (int unsigned count = 0; count < total; count++) begin
      header = pool[count % pool.size()].copy();
      header.kind = "pool";
      send(header);
    end
    env.drain();
    cycles = env.source.last_accept_cycle - env.source.first_accept_cycle + 1;
    $display("throughput: %0d headers in %0d cycles (figure)", env.source.accepted, cycles);
    if (longint'(env.source.accepted) * 600 < cycles * 595) begin
      chn_tb_report::error($sformatf("throughput %0d/%0d is below 595/600", env.source.accepted,
                                     cycles));
    end

    // With no update activity the block must take a header in every cycle
    if (longint'(env.source.accepted) != cycles) begin
      chn_tb_report::error($sformatf("%0d headers in %0d cycles with no updates, expected one a cycle",
                                     env.source.accepted, cycles));
    end
    env.quiesce();
  endtask

  // STAGING AND DESCRIPTOR READ-BACK
  function logic [CSR_DATA_W-1:0] staging_mask(int unsigned index);
    case (index)
      CMD_KEY_WORDS - 1: return 32'h000F_FFFF;
      CMD_KEY_WORDS + 1: return 32'h0000_000F;
      CMD_KEY_WORDS + 2: return 32'h3FFF_FFFF;
      CMD_KEY_WORDS + 3: return 32'h00FF_0F0F;
      default: return '1;
    endcase
  endfunction

  // Staging words this bench has written, read back with their unnamed bits at zero
  task automatic expect_staging(string when);
    for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
      if (cpu.stage_known[index]) begin
        expect_reg(REG_CMD_KEY0 + 12'(4 * index), '1, cpu.stage_value[index] & staging_mask(index),
                   $sformatf("staging word %0d %s", index, when));
      end
    end
  endtask

  task automatic csr_readback();
    logic [CSR_DATA_W-1:0] written[STAGE_WORDS];
    desc_t desc;
    chn_tb_cmd cmd;

    cpu.wait_init();
    for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
      written[index] = $urandom();
      cpu.write_reg(REG_CMD_KEY0 + 12'(4 * index), written[index]);
    end
    cpu.forget_staging();
    for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
      expect_reg(REG_CMD_KEY0 + 12'(4 * index), '1, written[index] & staging_mask(index),
                 $sformatf("staging word %0d", index));
    end

    // Every table gets its own descriptor
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      desc = make_desc($urandom_range(0, 128), $urandom_range(0, 128), $urandom_range(0, 16),
                       $urandom_range(0, 16), $urandom_range(0, 8), $urandom_range(0, 2),
                       $urandom_range(0, 10));
      cmd = command(OP_SET_TUPLE, table_num, '0, desc);
      cpu.push(cmd);
      cpu.sync();
      expect_code(cmd, ST_OK);
    end
    for (int unsigned table_num = 0; table_num < MAX_TABLES; table_num++) begin
      desc = (table_num < env.num_tables) ? model.table_desc[table_num] : '0;
      expect_reg(REG_TABLE_DESC + 12'(8 * table_num), '1, desc[31:0],
                 $sformatf("TABLE_DESC %0d low word", table_num));
      expect_reg(REG_TABLE_DESC + 12'(8 * table_num + 4), '1, {28'h0, desc[DESC_W-1:32]},
                 $sformatf("TABLE_DESC %0d high word", table_num));
    end
  endtask

  // SET TUPLE AFTER DELETES
  // A rule deleted before any commit leaves the table empty at once; a committed
  // rule keeps it non-empty until the commit that follows its delete.
  task automatic set_tuple_reuse();
    key_t key = ipv4_key(32'h0A01_0203);
    chn_tb_cmd cmd;

    cpu.wait_init();
    push(OP_SET_TUPLE, 1, '0, make_desc(16, 0));
    push(OP_TABLE_INSERT, 1, key, '0, 5, 100);
    push(OP_TABLE_DELETE, 1, key);
    cmd = command(OP_SET_TUPLE, 1, '0, make_desc(8, 0));
    cpu.push(cmd);
    cpu.sync();
    expect_code(cmd, ST_OK);

    push(OP_TABLE_INSERT, 1, key, '0, 5, 101);
    commit();
    push(OP_TABLE_DELETE, 1, key);
    cmd = command(OP_SET_TUPLE, 1, '0, make_desc(24, 0));
    cpu.push(cmd);
    cpu.sync();
    expect_code(cmd, ST_INVALID);
    commit();
    cmd = command(OP_SET_TUPLE, 1, '0, make_desc(24, 0));
    cpu.push(cmd);
    cpu.sync();
    expect_code(cmd, ST_OK);

    // A second table takes inserts while the first is refilled
    push(OP_SET_TUPLE, 2, '0, make_desc(16, 0));
    push(OP_TABLE_INSERT, 2, key, '0, 6, 102);
    push(OP_TABLE_INSERT, 1, key, '0, 7, 103);
    push(OP_TABLE_DELETE, 1, key);
    cmd = command(OP_SET_TUPLE, 1, '0, make_desc(32, 0));
    cpu.push(cmd);
    cpu.sync();
    expect_code(cmd, ST_OK);
    cmd = command(OP_SET_TUPLE, 2, '0, make_desc(32, 0));
    cpu.push(cmd);
    cpu.sync();
    expect_code(cmd, ST_INVALID);
  endtask

  // MAPPED IPV4
  task automatic mapped_v4();
    chn_tb_header header;
    chn_tb_cmd cmd;
    cpu.wait_init();
    push(OP_SET_TUPLE, 0, '0, make_desc(8, 0, 0, 0, 0, 2, 0));
    push(OP_SET_TUPLE, 1, '0, make_desc(0, 0, 0, 0, 0, 2, 0));
    push(OP_SET_TUPLE, 2, '0, make_desc(8, 0));
    push(OP_TABLE_INSERT, 0, ipv4_key(32'h0A00_0000), '0, 100, 10);
    push(OP_TABLE_INSERT, 1, ipv4_key(32'h0, FAMILY_NEITHER), '0, 0, 0);
    cmd = command(OP_TABLE_INSERT, 2, ipv4_key(32'h0A00_0000, FAMILY_NEITHER), '0, 30, 30);
    cpu.push(cmd);
    cpu.sync();
    expect_code(cmd, ST_OK);
    commit();
    require(model.exc_action[15:14] == ACTION_CLASSIFY, "mapped_v4: not IP is not set to classify");

    // IPv6 from ::ffff:10.1.2.3 misses the IPv4 rule
    header = stimulus.ipv6({80'h0, 16'hFFFF, 32'h0A01_0203}, {$urandom, $urandom, $urandom, $urandom},
                           "mapped");
    require(header.exc_class == 0 && header.key[FAMILY_LSB+:FAMILY_W] == FAMILY_IPV6,
            "mapped_v4: mapped header is not a well-formed IPv6 header");
    send(header, HAND_MISS);
    header = stimulus.ipv4(32'h0A01_0203, $urandom);
    send(header, 10);
    header = stimulus.ipv4(32'h0B01_0203, $urandom);
    send(header, HAND_MISS);
    header = stimulus.ipv6({8'h0A, 120'h1}, {$urandom, $urandom, $urandom, $urandom});
    send(header, 30);

    // A frame that is not IP keeps family neither
    header = stimulus.non_ip(16'h88B5);
    require(header.exc_class == 3'd7 && header.key[FAMILY_LSB+:FAMILY_W] == FAMILY_NEITHER,
            "mapped_v4: frame is not class not IP with family neither");
    send(header, 0);
    header = stimulus.non_ip(16'h0806);
    send(header, 0);
    env.quiesce();
  endtask

  // OVERFLOW RULE IS NO DUPLICATE
  task automatic ovf_not_duplicate();
    desc_t overflow_desc = make_desc(8, 0);
    chn_tb_cmd overflow_insert;
    chn_tb_cmd table_insert;
    chn_tb_cmd same_desc_insert;
    chn_tb_cmd same_desc_delete;
    cpu.wait_init();
    overflow_insert = command(OP_OVF_INSERT, 0, ipv4_key(32'h0A00_0000, FAMILY_NEITHER),
                              overflow_desc, 100, 1);
    cpu.push(overflow_insert);
    push(OP_SET_TUPLE, 0, '0, make_desc(32, 0, 0, 0, 0, 2, 0));
    push(OP_SET_TUPLE, 1, '0, overflow_desc);
    table_insert = command(OP_TABLE_INSERT, 0, ipv4_key(32'h0A01_0203), '0, 200, 2);
    cpu.push(table_insert);
    same_desc_insert = command(OP_TABLE_INSERT, 1, ipv4_key(32'h0A05_0505), '0, 300, 3);
    cpu.push(same_desc_insert);
    cpu.sync();
    expect_code(overflow_insert, ST_OK);
    expect_code(table_insert, ST_OK);
    expect_code(same_desc_insert, ST_DUPLICATE);
    commit();

    send(stimulus.ipv4(32'h0A01_0203, $urandom), 2);
    send(stimulus.ipv4(32'h0A09_0909, $urandom), 1);
    send(stimulus.ipv4(32'h0B01_0203, $urandom), HAND_MISS);
    send(stimulus.ipv6({8'h0A, 120'h5}, 128'h1), 1);
    env.drain();

    // A table delete reaches an overflow rule with the table's descriptor
    same_desc_delete = command(OP_TABLE_DELETE, 1, ipv4_key(32'h0A77_0000));
    cpu.push(same_desc_delete);
    cpu.sync();
    expect_code(same_desc_delete, ST_OK);
    require(same_desc_delete.status.overflow && same_desc_delete.status.row ==
            overflow_insert.status.row, "ovf_not_duplicate: delete location is not the overflow entry");
    commit();
    send(stimulus.ipv4(32'h0A01_0203, $urandom), 2);
    send(stimulus.ipv4(32'h0A09_0909, $urandom), HAND_MISS);
    env.quiesce();
  endtask

  // IRQ AND THE STATUS LEVEL
  task automatic expect_irq(logic value, string when);
    env.wait_cycles(3);
    if (env.vif.irq !== value) begin
      chn_tb_report::error($sformatf("irq_status_level: irq %b %s, expected %b", env.vif.irq, when,
                                     value));
    end
  endtask

  task automatic expect_pending(logic [2:0] value, string when);
    logic [CSR_DATA_W-1:0] data;
    cpu.read_reg(REG_IRQ_PENDING, data);
    if (data !== 32'(value)) begin
      chn_tb_report::error($sformatf("irq_status_level: IRQ_PENDING %08h %s, expected %03b",
                                     data, when, value));
    end
  endtask

  task automatic wait_status_level();
    logic [3:0] cmd_level;
    logic [4:0] status_level;
    do begin
      cpu.read_state(cmd_level, status_level);
    end while (status_level == 0);
  endtask

  task automatic expect_reg(logic [CSR_ADDR_W-1:0] addr, logic [CSR_DATA_W-1:0] mask,
                            logic [CSR_DATA_W-1:0] value, string what);
    logic [CSR_DATA_W-1:0] data;
    cpu.read_reg(addr, data);
    if ((data & mask) !== value) begin
      chn_tb_report::error($sformatf("register %03h reads %08h (mask %08h), expected %08h: %s", addr,
                                     data, mask, value, what));
    end
  endtask

  task automatic register_basics();
    logic [CSR_DATA_W-1:0] params;
    params = {8'(PIPELINE_DEPTH), 8'(env.overflow_entries), 8'($clog2(env.rows_per_way)),
              8'(env.num_tables)};
    expect_reg(REG_ID, '1, ID_VALUE, "ID");
    expect_reg(REG_PARAMS, '1, params, "PARAMS");
    expect_reg(REG_KICK_BOUND, '1, KICK_BOUND_RESET, "KICK_BOUND reset");
    expect_reg(REG_EXC_ACTION, '1, EXC_ACTION_RESET, "EXC_ACTION reset");
    expect_reg(REG_IRQ_ENABLE, '1, 32'h0, "IRQ_ENABLE reset");
    expect_reg(REG_IRQ_PENDING, '1, 32'h0, "IRQ_PENDING reset");
    expect_reg(REG_STATUS_POP, '1, 32'h0, "STATUS_POP when empty");
    expect_reg(12'h0FC, '1, 32'h0, "unmapped address");
    cpu.write_reg(REG_KICK_BOUND, 32'd200);
    expect_reg(REG_KICK_BOUND, '1, 32'd128, "KICK_BOUND after a write of 200");
    cpu.write_reg(REG_KICK_BOUND, 32'hFFFF_FF05);
    expect_reg(REG_KICK_BOUND, '1, 32'd5, "KICK_BOUND after a write of FFFFFF05");
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
    cpu.write_reg(REG_ID, 32'h0);
    expect_reg(REG_ID, '1, ID_VALUE, "ID after a write");
    cpu.write_reg(REG_EXC_ACTION, 32'h0000_FFFF, 4'b0001);
    expect_reg(REG_EXC_ACTION, '1, 32'h0EFC, "EXC_ACTION after a write of the low byte");
    cpu.write_reg(REG_EXC_ACTION, EXC_ACTION_RESET);
    expect_reg(REG_TABLE_DESC + 12'(8 * MAX_TABLES), '1, 32'h0, "TABLE_DESC past the tables");
  endtask

  task automatic irq_status_level();
    chn_tb_cmd cmd;
    logic [3:0] cmd_level;
    logic [4:0] status_level;
    bit got;

    cpu.wait_init();
    register_basics();
    cpu.write_reg(REG_IRQ_ENABLE, 32'h1);
    expect_irq(1'b0, "with no status");

    // Status available is a level
    cpu.push(command(OP_SET_TUPLE, 0, '0, make_desc(8, 0)));
    wait_status_level();
    expect_irq(1'b1, "with a status waiting");
    cpu.write_reg(REG_IRQ_PENDING, 32'h1);
    expect_irq(1'b1, "after a write of one to status available");
    expect_pending(3'b001, "after a write of one to status available");
    cpu.read_state(cmd_level, status_level);
    require(status_level == 1, $sformatf("irq_status_level: status level %0d after the write, expected 1",
                                         status_level));
    cpu.collect(got);
    require(got, "irq_status_level: the status was lost");
    expect_irq(1'b0, "after the status was read");
    expect_pending(3'b000, "after the status was read");

    // INVALID pending bit
    cpu.write_reg(REG_IRQ_ENABLE, 32'h4);
    cpu.push(command(4'd0));
    cpu.sync();
    expect_pending(3'b100, "after an INVALID status");
    expect_irq(1'b1, "with INVALID pending and enabled");
    cpu.write_reg(REG_IRQ_ENABLE, 32'h2);
    expect_irq(1'b0, "with INVALID pending but not enabled");
    cpu.write_reg(REG_IRQ_PENDING, 32'h2);
    expect_pending(3'b100, "after a write of one to the clear FULL bit");
    cpu.write_reg(REG_IRQ_ENABLE, 32'h4);
    cpu.write_reg(REG_IRQ_PENDING, 32'h4);
    expect_pending(3'b000, "after INVALID was cleared");
    expect_irq(1'b0, "after INVALID was cleared");

    // FULL pending bit
    cpu.write_reg(REG_IRQ_ENABLE, 32'h2);
    for (int unsigned entry = 0; entry < env.overflow_entries; entry++) begin
      push(OP_OVF_INSERT, 0, ipv4_key(32'h0A00_0000 + (entry << 8)), make_desc(24, 0), 1, 1);
    end
    cmd = command(OP_OVF_INSERT, 0, ipv4_key(32'h0B00_0000), make_desc(24, 0), 1, 1);
    cpu.push(cmd);
    cpu.sync();
    expect_code(cmd, ST_FULL);
    expect_pending(3'b010, "after a FULL status");
    expect_irq(1'b1, "with FULL pending and enabled");
    cpu.write_reg(REG_IRQ_PENDING, 32'h2);
    expect_pending(3'b000, "after FULL was cleared");
    expect_irq(1'b0, "after FULL was cleared");
  endtask

  // COMMAND FIFO FULL
  task automatic cmd_fifo_full();
    logic [CSR_DATA_W-1:0] state;
    logic [3:0] cmd_level;
    logic [4:0] status_level;
    int unsigned pushes = 0;
    bit got;

    // While the tables initialize, which a small build ends too soon for
    if (env.rows_per_way >= 128) begin
      for (int unsigned count = 0; count < CMD_FIFO_DEPTH; count++) begin
        cpu.stage_and_push(command(OP_SET_TUPLE, count % env.num_tables, '0, make_desc(count, 0)),
                           RESP_OKAY);
      end
      cpu.read_reg(REG_STATE, state);
      if (state[STATE_INIT_DONE]) begin
        chn_tb_report::error("cmd_fifo_full: initialization ended before eight commands were pushed");
      end else begin
        require(32'(state[STATE_CMD_LEVEL_LSB+:4]) == CMD_FIFO_DEPTH,
                $sformatf("cmd_fifo_full: command level %0d during initialization, expected 8",
                          state[STATE_CMD_LEVEL_LSB+:4]));
        cpu.stage_and_push(command(OP_SET_TUPLE, 9, '0, make_desc(9, 0)), RESP_SLVERR);
        cpu.read_reg(REG_STATE, state);
        if (state[STATE_INIT_DONE]) begin
          chn_tb_report::error("cmd_fifo_full: initialization ended before the level after the refused push was read");
        end else begin
          require(32'(state[STATE_CMD_LEVEL_LSB+:4]) == CMD_FIFO_DEPTH,
                  $sformatf("cmd_fifo_full: command level %0d after the refused push, expected 8",
                            state[STATE_CMD_LEVEL_LSB+:4]));
        end
        expect_staging("after the refused push");
      end
    end else begin
      chn_tb_report::note("cmd_fifo_full: initialization too short, full FIFO tested behind the status FIFO only");
    end
    cpu.wait_init();
    cpu.sync();
    cpu.collect(got);
    require(!got, "cmd_fifo_full: a status for the refused push");
    cpu.read_reg(REG_TABLE_DESC + 12'(8 * 9), state);
    require(state == 0, $sformatf("cmd_fifo_full: table 9 descriptor %08h after the refused push",
                                  state));

    // Behind a full status FIFO
    forever begin
      cpu.read_state(cmd_level, status_level);
      if (32'(cmd_level) == CMD_FIFO_DEPTH || pushes > 40) begin
        break;
      end
      cpu.stage_and_push(command(OP_SET_TUPLE, pushes % env.num_tables, '0, make_desc(pushes, 1)),
                         RESP_OKAY);
      pushes++;
    end
    require(32'(cmd_level) == CMD_FIFO_DEPTH && 32'(status_level) == STATUS_FIFO_DEPTH,
            $sformatf("cmd_fifo_full: levels %0d and %0d after %0d pushes, expected 8 and 16",
                      cmd_level, status_level, pushes));
    cpu.stage_and_push(command(OP_COMMIT), RESP_SLVERR);
    cpu.read_state(cmd_level, status_level);
    require(32'(cmd_level) == CMD_FIFO_DEPTH && 32'(status_level) == STATUS_FIFO_DEPTH,
            $sformatf("cmd_fifo_full: levels %0d and %0d after the refused push", cmd_level,
                      status_level));
    expect_staging("after the refused commit");
    cpu.sync();
    cpu.collect(got);
    require(!got, "cmd_fifo_full: a status for the refused push");
    cpu.read_reg(REG_STATE, state);
    require(!state[STATE_GENERATION], "cmd_fifo_full: the refused commit flipped the generation");
  endtask
endclass

`include "chn_tb_tests_corner.svh"
