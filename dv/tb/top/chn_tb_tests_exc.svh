// EXC_ACTION WRITES
// A header whose flight overlaps a write may carry either value.
typedef struct {
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  logic [CSR_DATA_W-1:0] previous;
  logic [CSR_DATA_W-1:0] written;
} action_write_t;

// DIRECTED EXCEPTION SHAPES
typedef struct {
  string name;
  logic [2:0] exc_class;
} exc_shape_t;

class chn_tb_exc_test extends chn_tb_elephant_test;
  mailbox #(chn_tb_header) checked_headers;
  mailbox #(chn_tb_result_item) checked_results;
  action_write_t action_writes[$];

  // RESULT COUNTS
  int unsigned model_class_count[8];
  int unsigned result_class_count[8];
  int unsigned action_count[8][4];  // results per class and action
  int unsigned classify_hits[8];
  int unsigned exact_hits[8];  // classify hits in table 0
  int unsigned hit_count = 0;
  int unsigned open_actions = 0;  // headers in flight across an EXC_ACTION write
  int unsigned new_actions = 0;  // of those, results that took the written value

  // MUTATION COUNTS
  chn_frame_pkg::chn_frame seeds[$];
  logic [IN_PORT_W-1:0] seed_ports[$];
  int unsigned mutation_count[chn_frame_pkg::NUM_MUTATIONS];
  int unsigned left_valid = 0;
  int unsigned mutated = 0;

  exc_shape_t shapes[$];

  function new(chn_tb_env env);
    super.new(env);
    checked_headers = new();
    checked_results = new();
    foreach (model_class_count[index]) begin
      model_class_count[index] = 0;
      result_class_count[index] = 0;
      classify_hits[index] = 0;
      exact_hits[index] = 0;
      for (int unsigned action = 0; action < 4; action++) begin
        action_count[index][action] = 0;
      end
    end
    foreach (mutation_count[index]) begin
      mutation_count[index] = 0;
    end
    add_shape("eth_truncated", 3'd1);
    add_shape("ip_truncated", 3'd1);
    add_shape("walk_truncated", 3'd1);
    add_shape("l4_truncated", 3'd1);
    add_shape("bad_version", 3'd2);
    add_shape("bad_ihl", 3'd3);
    add_shape("length_mismatch", 3'd4);
    add_shape("fourth_extension", 3'd5);
    add_shape("l4_past_window", 3'd5);
    add_shape("ipv4_fragment", 3'd6);
    add_shape("ipv6_fragment", 3'd6);
    add_shape("not_ip", 3'd7);
    add_shape("third_tag", 3'd7);
    add_shape("good", 3'd0);
  endfunction

  function void add_shape(string name, logic [2:0] exc_class);
    exc_shape_t shape;
    shape.name = name;
    shape.exc_class = exc_class;
    shapes.push_back(shape);
  endfunction

  task run(string name);
    longint unsigned start_cycle;
    case (name)
      "exc_actions", "mutation_campaign": ;
      default: begin
        super.run(name);
        return;
      end
    endcase
    env.test_name = name;
    fast = new(env.vif, model, checked_headers, checked_results);
    env.scoreboard = fast;
    env.reset();
    fork
      env.source.run();
      env.sink.run();
      fast.run();
      env.watchdog();
      tap();
    join_none
    start_cycle = env.vif.cycle;
    if (name == "exc_actions") begin
      exc_actions();
    end else begin
      mutation_campaign();
    end
    $display(
        "%s: %0d headers in %0d cycles, %0d results checked (%0d against the linear model) (figure)",
        name, env.source.accepted, env.vif.cycle - start_cycle, fast.checked, fast.cross_checks);
    env.finish();
  endtask

  // RESULT TAP
  // Sits between the sink and the scoreboard, so that every result is counted and its action
  // settled before the scoreboard compares it.
  task tap();
    chn_tb_header header;
    chn_tb_result_item item;
    forever begin
      env.sink.result_box.get(item);
      if (env.source.accepted_box.try_get(header) != 0) begin
        inspect(header, item);
        checked_headers.put(header);
      end
      checked_results.put(item);
    end
  endtask

  function logic [1:0] action_of(logic [CSR_DATA_W-1:0] action_reg, logic [2:0] exc_class);
    return (exc_class == 0) ? ACTION_CLASSIFY : action_reg[2*exc_class+:2];
  endfunction

  // The header keeps the value it was accepted under unless its flight overlapped a write and
  // the result carries the action of the other value.
  function void resolve_action(chn_tb_header header, result_t seen);
    logic [CSR_DATA_W-1:0] other;
    foreach (action_writes[index]) begin
      if (action_writes[index].first_cycle > header.accept_cycle + 64'(PIPELINE_DEPTH) ||
          action_writes[index].last_cycle < header.accept_cycle) begin
        continue;
      end
      open_actions++;
      other = (header.exc_action == action_writes[index].previous) ? action_writes[index].written :
          action_writes[index].previous;
      if (seen.action != action_of(
              header.exc_action, header.exc_class
          ) && seen.action == action_of(
              other, header.exc_class
          )) begin
        header.exc_action = other;
      end
      if (header.exc_action == action_writes[index].written) begin
        new_actions++;
      end
    end
  endfunction

  function void inspect(chn_tb_header header, chn_tb_result_item item);
    result_t seen = item.data;
    resolve_action(header, seen);
    model_class_count[header.exc_class]++;
    result_class_count[seen.exc_class]++;
    action_count[seen.exc_class][seen.action]++;
    env.vif.cover_exc_action(int'(seen.exc_class), int'(seen.action));
    if (seen.hit) begin
      hit_count++;
      if (seen.action == ACTION_CLASSIFY) begin
        classify_hits[seen.exc_class]++;
        exact_hits[seen.exc_class] += (seen.source == 0) ? 1 : 0;
        if (seen.source == 0) begin
          env.vif.cover_exact_hit(int'(seen.exc_class));
        end
      end
    end
    if (seen.exc_class == 0 && seen.action != ACTION_CLASSIFY) begin
      chn_tb_report::error($sformatf(
                           "header %0d (%s): well-formed header with action %0d",
                           header.serial,
                           header.kind,
                           seen.action
                           ));
    end
    if (seen.action != ACTION_CLASSIFY &&
        (seen.hit || seen.rule_index != 0 || seen.rule_priority != 0 || seen.source != 0)) begin
      chn_tb_report::error($sformatf(
                           "header %0d (%s): match fields set with action %0d: %s",
                           header.serial,
                           header.kind,
                           seen.action,
                           result_text(
                               seen
                           )
                           ));
    end
  endfunction

  function string class_name(int unsigned exc_class);
    case (exc_class)
      0: return "none";
      1: return "truncated";
      2: return "bad version";
      3: return "bad IHL";
      4: return "length mismatch";
      5: return "chain past window";
      6: return "non-first fragment";
      default: return "not IP";
    endcase
  endfunction

  // EXC_ACTION WRITE
  // The window is open before the write starts, because results of headers in flight reach the
  // tap while the write is still under way.
  task automatic write_actions(logic [CSR_DATA_W-1:0] value);
    action_write_t write;
    logic [CSR_DATA_W-1:0] stored = {16'h0, value[15:2], 2'b00};
    write.first_cycle = env.vif.cycle;
    write.last_cycle = '1;
    write.previous = model.exc_action;
    write.written = stored;
    action_writes.push_back(write);
    cpu.write_reg(REG_EXC_ACTION, value);
    action_writes[$].last_cycle = env.vif.cycle;
    check(model.exc_action == stored, $sformatf(
          "EXC_ACTION model holds %08h after a write of %08h", model.exc_action, value));
  endtask

  function logic [CSR_DATA_W-1:0] random_actions();
    return {16'h0, 16'($urandom)};
  endfunction

  // SHAPED HEADERS
  // Sets up the frame for a shape on top of a random valid frame. Returns 0 when the random
  // frame does not suit the shape.
  function bit shape_frame(chn_frame_pkg::chn_frame frame, string name);
    int unsigned index;
    frame.randomize_valid();
    void'(frame.layout_only());
    case (name)
      "eth_truncated": frame.frame_len = $urandom_range(0, frame.l3_at - 1);
      "ip_truncated": begin
        if (!frame.is_ipv4() && !frame.is_ipv6()) return 1'b0;
        frame.frame_len = $urandom_range(frame.l3_at, frame.l3_at + (frame.is_ipv4() ? 3 : 5));
      end
      "walk_truncated": begin
        if (!frame.is_ipv6() || frame.ext_count == 0) return 1'b0;
        index = $urandom_range(0, frame.ext_count - 1);
        frame.ip6_payload_len = frame.ext_at[index] + $urandom_range(0, 1) - frame.l3_at -
            chn_frame_pkg::IPV6_FIXED_BYTES;
      end
      "l4_truncated": begin
        if (!(frame.protocol inside {chn_frame_pkg::PROTO_TCP, chn_frame_pkg::PROTO_UDP})) begin
          return 1'b0;
        end
        if (frame.is_ipv4()) begin
          frame.ip_total_len = frame.l4_at + $urandom_range(0, 3) - frame.l3_at;
        end else if (frame.is_ipv6()) begin
          frame.ip6_payload_len = frame.l4_at + $urandom_range(0, 3) - frame.l3_at -
              chn_frame_pkg::IPV6_FIXED_BYTES;
        end else begin
          return 1'b0;
        end
      end
      "bad_version": begin
        if (!frame.is_ipv4() && !frame.is_ipv6()) return 1'b0;
        frame.ip_version = $urandom_range(0, 15);
      end
      "bad_ihl": begin
        if (!frame.is_ipv4()) return 1'b0;
        frame.ihl = 4'($urandom_range(0, 4));
      end
      "length_mismatch": begin
        if (frame.is_ipv4()) begin
          frame.ip_total_len = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 4 * frame.ihl - 1) :
              frame.layout_len - frame.l3_at + $urandom_range(1, 300);
        end else if (frame.is_ipv6()) begin
          frame.ip6_payload_len = frame.layout_len - frame.l3_at - chn_frame_pkg::IPV6_FIXED_BYTES +
              $urandom_range(1, 300);
        end else begin
          return 1'b0;
        end
      end
      "fourth_extension": begin
        if (!frame.is_ipv6()) return 1'b0;
        frame.ext_count = chn_frame_pkg::MAX_EXT_HEADERS;
        for (index = 0; index < chn_frame_pkg::MAX_EXT_HEADERS; index++) begin
          frame.ext_type[index] = (index == 2) ? chn_frame_pkg::EXT_FRAGMENT :
              chn_frame_pkg::EXT_DEST_OPTS;
          frame.ext_len[index] = 8'd0;
          frame.ext_frag_offset[index] = '0;
        end
        frame.frame_len = -1;
      end
      "l4_past_window": begin
        if (!frame.is_ipv6() || frame.protocol != chn_frame_pkg::PROTO_TCP) return 1'b0;
        frame.ext_count   = 1;
        frame.ext_type[0] = chn_frame_pkg::EXT_HOP_BY_HOP;
        frame.ext_len[0]  = 8'($urandom_range(12, 20));
        frame.payload_len = $urandom_range(0, 200);
        frame.frame_len   = -1;
      end
      "ipv4_fragment": begin
        if (!frame.is_ipv4()) return 1'b0;
        frame.frag_offset = 13'($urandom_range(1, 8191));
      end
      "ipv6_fragment": begin
        if (!frame.is_ipv6() || frame.ext_count == 0) return 1'b0;
        index = $urandom_range(0, frame.ext_count - 1);
        frame.ext_type[index] = chn_frame_pkg::EXT_FRAGMENT;
        frame.ext_frag_offset[index] = 13'($urandom_range(1, 8191));
      end
      "not_ip": begin
        if (frame.is_ipv4() || frame.is_ipv6() || frame.ether_type inside {16'h8100, 16'h88A8}) begin
          return 1'b0;
        end
      end
      "third_tag": begin
        frame.vlan_count = chn_frame_pkg::MAX_TAGS;
        foreach (frame.vlan_tpid[tag]) begin
          frame.vlan_tpid[tag] = ($urandom_range(0, 1) != 0) ? 16'h8100 : 16'h88A8;
        end
      end
      default: ;
    endcase
    return 1'b1;
  endfunction

  // Draws frames for the shape until the parsing model gives the shape's class.
  function chn_tb_header shaped_header(exc_shape_t shape);
    chn_tb_header header;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      if (!shape_frame(stimulus.frame, shape.name)) begin
        continue;
      end
      header = stimulus.from_frame(shape.name, stimulus.random_port());
      if (header.exc_class == shape.exc_class) begin
        return header;
      end
    end
    chn_tb_report::error(
        $sformatf(
        "exc_actions: no frame of shape %s parses to class %0d", shape.name, shape.exc_class));
    return stimulus.random_valid();
  endfunction

  // EXCEPTION ACTIONS
  // Table 0 holds the exact key of every catalogue header, which is its exception key, so a
  // classify can hit on the fields the parser kept. Table 1 matches the family alone and the
  // overflow array the ingress port of some catalogue headers.
  task automatic exc_actions();
    chn_tb_header catalogue[$];
    logic [CSR_DATA_W-1:0] settings[$];
    int unsigned good_before;

    env.sink.stall_permille = 0;
    cpu.wait_init();
    push(OP_SET_TUPLE, 0, '0, make_desc(ADDR_W, ADDR_W, L4_W, L4_W, PROTOCOL_W, FAMILY_W, IN_PORT_W
         ));
    push(OP_SET_TUPLE, 1, '0, make_desc(0, 0, 0, 0, 0, FAMILY_W, 0));
    foreach (shapes[index]) begin
      repeat (3) begin
        catalogue.push_back(shaped_header(shapes[index]));
      end
    end
    foreach (catalogue[index]) begin
      push(OP_TABLE_INSERT, 0, catalogue[index].key, '0, $urandom_range(1000, 65535),
           stimulus.random_rule_index());
      if (index % 4 == 0) begin
        push(OP_OVF_INSERT, 0, catalogue[index].key, make_desc(0, 0, 0, 0, 0, 0, IN_PORT_W),
             $urandom_range(500, 65535), stimulus.random_rule_index());
      end
    end
    for (int unsigned family = 0; family < 3; family++) begin
      push(OP_TABLE_INSERT, 1, key_t'(family) << FAMILY_LSB, '0, 10, stimulus.random_rule_index());
    end
    cpu.sync();
    commit();

    // Register settings: the reset value, rotations that give each class every action with its
    // neighbours on other actions, every uniform value and random ones. Bits [1:0] take every
    // value too and must read zero.
    settings.push_back(EXC_ACTION_RESET);
    for (int unsigned shift = 0; shift < 4; shift++) begin
      settings.push_back('0);
      for (int unsigned exc_class = 0; exc_class < 8; exc_class++) begin
        settings[$][2*exc_class+:2] = 2'(exc_class + shift);
      end
    end
    for (int unsigned action = 0; action < 4; action++) begin
      settings.push_back({16'h0, {8{2'(action)}}});
    end
    repeat (4) begin
      settings.push_back(random_actions());
    end

    foreach (settings[setting]) begin
      if (setting != 0) begin
        write_actions(settings[setting]);
      end
      expect_reg(REG_EXC_ACTION, '1, {16'h0, settings[setting][15:2], 2'b00}, $sformatf(
                 "EXC_ACTION after a write of %04h", settings[setting][15:0]));
      env.source.gap_permille = (setting % 2 == 0) ? 0 : 300;
      good_before = result_class_count[0];
      repeat (2) begin
        foreach (catalogue[index]) begin
          send(catalogue[index].copy());
        end
      end
      foreach (shapes[index]) begin
        repeat (2) begin
          send(shaped_header(shapes[index]));
        end
      end
      repeat (20) begin
        send(stimulus.random_corrupt());
      end
      env.drain();
      check(result_class_count[0] > good_before, $sformatf(
            "no well-formed header under EXC_ACTION %04h", settings[setting][15:0]));
    end
    env.quiesce();

    // Every class met every action, and a classify hit for every class
    for (int unsigned exc_class = 0; exc_class < 8; exc_class++) begin
      $display(
          "exc_actions: class %0d %s: classify %0d (%0d hits, %0d on the exact key), permit %0d, drop %0d, trap %0d (figure)",
          exc_class, class_name(exc_class), action_count[exc_class][0], classify_hits[exc_class],
          exact_hits[exc_class], action_count[exc_class][1], action_count[exc_class][2],
          action_count[exc_class][3]);
      check(exact_hits[exc_class] != 0, $sformatf(
            "class %0d never hit its exact key with classify", exc_class));
      for (int unsigned action = 0; action < 4; action++) begin
        if (exc_class != 0 || action == 0) begin
          check(action_count[exc_class][action] != 0, $sformatf(
                "class %0d never seen with action %0d", exc_class, action));
        end
      end
    end
    check(fast.fixed_checked == fast.checked && fast.max_latency == PIPELINE_DEPTH, $sformatf(
          "%0d of %0d results met an empty queue, max latency %0d, expected all at %0d",
          fast.fixed_checked,
          fast.checked,
          fast.max_latency,
          PIPELINE_DEPTH
          ));
  endtask

  // MUTATION CAMPAIGN
  function chn_tb_header campaign_header();
    chn_frame_pkg::chn_frame frame;
    chn_frame_pkg::mutation_e kind;
    chn_tb_header header = new();
    int unsigned pick = $urandom_range(0, seeds.size() - 1);
    int unsigned operators;

    if ($urandom_range(0, 1) == 0) begin
      frame = new seeds[pick];
      header.in_port = seed_ports[pick];
    end else begin
      frame = new();
      frame.randomize_valid();
      header.in_port = stimulus.random_port();
    end

    // Most headers take one operator, some take a stack of up to four
    pick = $urandom_range(0, 99);
    operators = (pick < 15) ? 0 : (pick < 65) ? 1 : (pick < 85) ? 2 : $urandom_range(3, 4);
    repeat (operators) begin
      do begin
        kind = chn_frame_pkg::mutation_e'($urandom_range(0, chn_frame_pkg::NUM_MUTATIONS - 1));
      end while (!frame.mutate(
          kind
      ));
      mutation_count[kind]++;
      env.vif.cover_mutation(int'(kind));
    end
    if (operators == 0) begin
      left_valid++;
      header.kind = "valid";
    end else begin
      mutated++;
      header.kind = "mutated";
    end
    frame.build(header.data, header.pkt_len);
    header.parse();
    env.vif.cover_campaign_class(int'(header.exc_class));
    return header;
  endfunction

  task automatic campaign_feeder(int unsigned total);
    int unsigned sent = 0;
    while (sent < total) begin
      while (env.source.queued - env.source.accepted < 64 && sent < total) begin
        send(campaign_header());
        sent++;
      end
      @(posedge env.vif.clk);
    end
  endtask

  task automatic mutation_campaign();
    int unsigned total = 50_000;
    int unsigned changes = 5;
    int unsigned model_total;
    chn_tb_header header;
    chn_frame_pkg::chn_frame frame;
    chn_frame_pkg::mutation_e kind;
    void'($value$plusargs("HEADERS=%d", total));

    env.source.gap_permille = 150;
    env.sink.stall_permille = 150;
    env.sink.long_stall_ppm = 30;
    env.sink.long_stall_min = 100;
    env.sink.long_stall_max = 2000;
    cpu.wait_init();

    // Seeds, and a pool of their keys and of mutated keys for the rules
    repeat (64) begin
      frame = new();
      frame.randomize_valid();
      seeds.push_back(frame);
      seed_ports.push_back(stimulus.random_port());
    end
    pool.delete();
    foreach (seeds[index]) begin
      header = new();
      seeds[index].build(header.data, header.pkt_len);
      header.in_port = seed_ports[index];
      header.parse();
      pool.push_back(header);
    end
    repeat (32) begin
      pool.push_back(campaign_header());
    end

    // Rules in every table and half the overflow array
    random_tuples();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      repeat ($urandom_range(4, 16)) begin random_table_insert(table_num);
          end
    end
    repeat (env.overflow_entries / 2) begin
      random_overflow_insert();
    end
    cpu.sync();
    commit();
    write_actions(random_actions());
    left_valid = 0;
    mutated = 0;
    foreach (mutation_count[index]) begin
      mutation_count[index] = 0;
    end

    // Traffic, with the actions rewritten a few times under it
    fork
      campaign_feeder(total);
    join_none
    for (int unsigned change = 1; change <= changes; change++) begin
      while (env.source.accepted < total * change / (changes + 1)) begin
        @(posedge env.vif.clk);
      end
      write_actions(random_actions());
    end
    while (env.source.queued < total) begin
      @(posedge env.vif.clk);
    end
    env.quiesce();

    // Counts
    $display(
        "mutation_campaign: %0d mutated and %0d left valid, %0d hits, %0d EXC_ACTION writes under traffic, %0d results in flight across a write (%0d with the new value) (figure)",
        mutated, left_valid, hit_count, changes, open_actions, new_actions);
    for (int unsigned index = 0; index < chn_frame_pkg::NUM_MUTATIONS; index++) begin
      kind = chn_frame_pkg::mutation_e'(index);
      $display("mutation_campaign: operator %s applied %0d times", kind.name(),
               mutation_count[index]);
      check(mutation_count[index] != 0, $sformatf("operator %s never applied", kind.name()));
    end
    model_total = 0;
    for (int unsigned exc_class = 0; exc_class < 8; exc_class++) begin
      $display(
          "mutation_campaign: class %0d %s: %0d by the parsing model, %0d in the results (figure)",
          exc_class, class_name(exc_class), model_class_count[exc_class],
          result_class_count[exc_class]);
      check(model_class_count[exc_class] == result_class_count[exc_class], $sformatf(
            "class %0d counted %0d times by the model and %0d times in the results",
            exc_class,
            model_class_count[exc_class],
            result_class_count[exc_class]
            ));
      check(model_class_count[exc_class] != 0, $sformatf("class %0d never raised", exc_class));
      model_total += model_class_count[exc_class];
    end
    check(model_total == total && fast.checked == env.source.accepted, $sformatf(
          "%0d headers counted, %0d checked, %0d accepted, %0d sent",
          model_total,
          fast.checked,
          env.source.accepted,
          total
          ));
  endtask
endclass
