`include "chn_tb_update.svh"

class chn_tb_update_test extends chn_tb_test;
  chn_tb_flows flows;
  chn_tb_slot_map slots;
  chn_tb_fast_scoreboard fast;
  chn_tb_cmd mine[$];  // commands of these tests not yet noted in the slot map
  longint unsigned probes = 0;

  // RULES PLACED BY THESE TESTS
  flow_t flow_of[MAX_TABLES][key_t];  // table rules, spilled or not, by masked value
  flow_t overflow_flow_of[key_t];  // overflow inserts by masked value

  // HEADER TRAFFIC
  bit feeding = 1'b0;
  flow_t hot[$];
  flow_t warm[$];
  flow_t misses[$];
  int unsigned hot_permille = 600;
  int unsigned miss_permille = 100;
  int unsigned feed_depth = 32;
  string kind_of[flow_t];  // header kind of a traffic flow, "hot" or "warm" when absent

  function new(chn_tb_env env);
    super.new(env);
    flows = new(stimulus);
    slots = new(env.rows_per_way);
  endfunction

  // The indexed scoreboard replaces the base one before anything runs.
  function void replace_env();
    fast = new(env.vif, model, env.source.accepted_box, env.sink.result_box);
    env.scoreboard = fast;
  endfunction

  virtual function bit owns(string name);
    case (name)
      "kick_invariants", "update_corners", "protocol_cases", "fill_target", "insert_rate_target":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  virtual task run_owned(string name);
    case (name)
      "kick_invariants": kick_invariants();
      "update_corners": update_corners();
      "protocol_cases": protocol_cases();
      "fill_target": fill_target();
      default: insert_rate_target();
    endcase
  endtask

  task run(string name);
    longint unsigned start_cycle;
    if (!owns(name)) begin
      super.run(name);
      return;
    end
    env.test_name = name;
    replace_env();
    env.reset();
    fork
      env.source.run();
      env.sink.run();
      fast.run();
      env.watchdog();
      probe_monitor();
    join_none
    repeat (64) begin
      misses.push_back(flows.random_flow());
    end
    start_cycle = env.vif.cycle;
    run_owned(name);
    $display(
        "%s: %0d cycles, %0d results checked (%0d against the linear model), %0d probes, %0d inserts with a first victim",
        name, env.vif.cycle - start_cycle, fast.checked, fast.cross_checks, probes,
        slots.first_victims);
    env.finish();
  endtask

  // PROBE COUNT
  // Engine probes accepted by the pipeline, sampled at the falling edge.
  task probe_monitor();
    forever begin
      @(negedge env.vif.clk);
      if (chn_tb_top.u_dut.eng_hash_probe_valid === 1'b1 &&
          chn_tb_top.u_dut.hash_eng_probe_ready === 1'b1) begin
        probes++;
      end
    end
  endtask

  // COMMANDS
  task automatic issue(chn_tb_cmd cmd);
    cpu.push(cmd);
    mine.push_back(cmd);
  endtask

  function void note_done();
    chn_tb_cmd   cmd;
    int unsigned first_victims;
    while (mine.size() != 0 && mine[0].done) begin
      cmd = mine.pop_front();
      first_victims = slots.first_victims;
      slots.note(cmd, model.table_desc[cmd.table_num]);
      if (feeding && slots.first_victims != first_victims) begin
        env.vif.kick_under_traffic_count++;
      end
    end
  endfunction

  task automatic settle();
    cpu.sync();
    note_done();
  endtask

  task automatic drain();
    settle();
    env.drain();
  endtask

  task automatic quiesce();
    settle();
    env.quiesce();
  endtask

  task automatic commit_now();
    issue(command(OP_COMMIT));
    settle();
  endtask

  task automatic set_kick_bound(int unsigned bound);
    settle();
    cpu.write_reg(REG_KICK_BOUND, bound);
  endtask

  function key_t value_of(int unsigned table_num, flow_t flow);
    return flows.key(flow) & desc_mask(model.table_desc[table_num]);
  endfunction

  function chn_tb_cmd insert_cmd(int unsigned table_num, flow_t flow, bit masked = 1'b0,
                                 int rule_priority = -1, int rule_index = -1);
    key_t key = flows.key(flow);
    key_t value = value_of(table_num, flow);
    flow_of[table_num][value] = flow;
    return command(
        OP_TABLE_INSERT,
        table_num,
        masked ? value : key,
        '0,
        rule_priority < 0 ? stimulus.full_range(
            RULE_PRIORITY_W
        ) : rule_priority,
        rule_index < 0 ? stimulus.full_range(
            RULE_INDEX_W) : rule_index
    );
  endfunction

  function chn_tb_cmd delete_cmd(int unsigned table_num, key_t value, bit masked = 1'b0);
    return command(
        OP_TABLE_DELETE,
        table_num,
        masked ? value : stimulus.rule_key(
            value, model.table_desc[table_num])
    );
  endfunction

  function chn_tb_cmd overflow_insert_cmd(desc_t desc, flow_t flow, int unsigned rule_priority,
                                          int unsigned rule_index);
    key_t value = flows.key(flow) & desc_mask(desc);
    overflow_flow_of[value] = flow;
    return command(
        OP_OVF_INSERT, 0, stimulus.rule_key(value, desc), desc, rule_priority, rule_index
    );
  endfunction

  function void table_values(chn_tb_rule_list list, int unsigned table_num, ref key_t values[$]);
    foreach (list.rules[index]) begin
      if (!list.rules[index].overflow && list.rules[index].table_num == table_num) begin
        values.push_back(list.rules[index].value);
      end
    end
  endfunction

  // A pending table rule of ours that is also committed, or -1 in found when there is none.
  function key_t committed_resident(int unsigned table_num, output bit found);
    key_t values[$];
    key_t value;
    table_values(model.pending, table_num, values);
    found = 1'b0;
    for (int attempt = 0; attempt < 64 && values.size() != 0; attempt++) begin
      value = values[$urandom_range(0, values.size()-1)];
      if (model.committed[$].find_table(
              table_num, value
          ) >= 0 && flow_of[table_num].exists(
              value
          )) begin
        found = 1'b1;
        return value;
      end
    end
    return '0;
  endfunction

  function int unsigned capacity();
    return model.table_capacity();
  endfunction

  function void check(bit condition, string message);
    if (!condition) begin
      chn_tb_report::error({env.test_name, ": ", message});
    end
  endfunction

  // HEADER TRAFFIC
  function chn_tb_header next_header();
    int unsigned pick = $urandom_range(0, 999);
    flow_t flow;
    if (pick < miss_permille || (hot.size() == 0 && warm.size() == 0)) begin
      return flows.header(misses[$urandom_range(0, misses.size()-1)], "miss");
    end
    if ((pick < miss_permille + hot_permille && hot.size() != 0) || warm.size() == 0) begin
      flow = hot[$urandom_range(0, hot.size()-1)];
      return flows.header(flow, kind_of.exists(flow) ? kind_of[flow] : "hot");
    end
    flow = warm[$urandom_range(0, warm.size()-1)];
    return flows.header(flow, kind_of.exists(flow) ? kind_of[flow] : "warm");
  endfunction

  task feeder();
    while (feeding) begin
      while (env.source.queued - env.source.accepted < feed_depth) begin
        send(next_header());
      end
      @(posedge env.vif.clk);
    end
  endtask

  task start_traffic();
    if (!feeding) begin
      feeding = 1'b1;
      fork
        feeder();
      join_none
    end
  endtask

  task stop_traffic();
    feeding = 1'b0;
    env.wait_cycles(2);
  endtask

  // Hot headers go to the rules of full buckets, which cuckoo paths move, warm ones to the other
  // committed rules of the tables.
  function void aim(int unsigned first_table, int unsigned last_table);
    int   buckets[$];
    key_t values [$];
    hot.delete();
    warm.delete();
    kind_of.delete();
    for (int unsigned table_num = first_table; table_num <= last_table; table_num++) begin
      buckets.delete();
      values.delete();
      slots.full_buckets(table_num, buckets);
      foreach (buckets[index]) begin
        slots.residents(table_num, buckets[index], values);
      end
      foreach (values[index]) begin
        if (flow_of[table_num].exists(values[index])) begin
          hot.push_back(flow_of[table_num][values[index]]);
        end
      end
      values.delete();
      table_values(model.committed[$], table_num, values);
      foreach (values[index]) begin
        if (flow_of[table_num].exists(values[index])) begin
          warm.push_back(flow_of[table_num][values[index]]);
        end
      end
    end
  endfunction

  // Back-to-back headers over a few flows, each tallied under its own kind.
  task automatic directed_traffic(flow_t targets[$], string kinds[$]);
    hot.delete();
    warm.delete();
    kind_of.delete();
    foreach (targets[index]) begin
      hot.push_back(targets[index]);
      kind_of[targets[index]] = kinds[index];
    end
    hot_permille  = 1000;
    miss_permille = 0;
    start_traffic();
  endtask

  // One header for every committed rule of the table that came from one of our flows.
  task automatic sweep(int unsigned table_num, string kind);
    chn_tb_rule_list list = model.committed[$];
    foreach (list.rules[index]) begin
      if (flow_of[table_num].exists(
              list.rules[index].value
          ) && ((!list.rules[index].overflow && list.rules[index].table_num == table_num) ||
                (list.rules[index].overflow &&
                 list.rules[index].desc == model.table_desc[table_num]))) begin
        send(flows.header(flow_of[table_num][list.rules[index].value], kind));
      end
    end
  endtask

  function int unsigned tally(string kind, int rule_index);
    if (fast.tally.exists(kind) && fast.tally[kind].exists(rule_index)) begin
      return fast.tally[kind][rule_index];
    end
    return 0;
  endfunction

  function int unsigned tally_total(string kind);
    int unsigned total = 0;
    if (fast.tally.exists(kind)) begin
      foreach (fast.tally[kind][rule_index]) begin
        total += fast.tally[kind][rule_index];
      end
    end
    return total;
  endfunction

  // Sweeps a table after a commit and requires a hit for every rule.
  task automatic sweep_and_check(int unsigned table_num, string kind);
    sweep(table_num, kind);
    drain();
    check(tally_total(kind) != 0, $sformatf("%s: no rule to sweep", kind));
    check(tally(kind, -1) == 0, $sformatf(
          "%s: %0d resident rules missed of %0d", kind, tally(kind, -1), tally_total(kind)));
  endtask

  // FILLING
  // Inserts fresh flows eight at a time until the first status that is not OK or until placed
  // reaches limit. Placed counts the OK statuses before the first other one.
  task automatic fill_until_fail(int unsigned table_num, bit masked, int unsigned limit,
                                 output int unsigned placed, output chn_tb_cmd failed);
    chn_tb_cmd batch[$];
    chn_tb_cmd cmd;
    placed = 0;
    failed = null;
    while (failed == null && placed < limit) begin
      batch.delete();
      repeat (8) begin
        cmd = insert_cmd(table_num, flows.random_flow(), masked);
        issue(cmd);
        batch.push_back(cmd);
      end
      settle();
      foreach (batch[index]) begin
        if (failed == null) begin
          if (batch[index].status.code == ST_OK) begin
            placed++;
          end else begin
            failed = batch[index];
            if (failed.status.code inside {ST_SPILLED, ST_FULL}) begin
              env.vif.bound_failure_count++;
            end
          end
        end
      end
    end
  endtask

  // Fills a fresh table with no moves allowed until a rule K cannot be placed, so both of its
  // buckets are full. One rule is taken out of every full bucket and K inserted with no moves
  // shows one of its buckets. K is taken out, the rules are put back and the state is
  // committed with K absent. Returns the flow of K and its known bucket.
  task automatic prepare_full_pair(int unsigned table_num, output flow_t key_flow,
                                   output int known_bucket, output bit ready);
    int unsigned placed;
    chn_tb_cmd failed;
    chn_tb_cmd cmd;
    int buckets[$];
    key_t values[$];
    key_t removed[$];
    int removed_bucket[$];
    key_t key_value;
    ready = 1'b0;
    known_bucket = -1;
    set_kick_bound(0);
    fill_until_fail(table_num, 1'b0, capacity(), placed, failed);
    if (failed == null) begin
      check(0, $sformatf("table %0d: every insert placed with a kick bound of 0", table_num));
      return;
    end
    key_value = failed.key & desc_mask(model.table_desc[table_num]);
    key_flow  = flow_of[table_num][key_value];
    chn_tb_report::note($sformatf(
                        "table %0d: first insert not placed after %0d rules with KICK_BOUND 0 (%s)",
                        table_num,
                        placed,
                        code_name(
                            failed.status.code
                        )
                        ));
    if (failed.status.code == ST_SPILLED) begin
      issue(delete_cmd(table_num, key_value));
    end
    settle();

    slots.full_buckets(table_num, buckets);
    foreach (buckets[index]) begin
      values.delete();
      slots.residents(table_num, buckets[index], values);
      if (values.size() != 0) begin
        removed.push_back(values[0]);
        removed_bucket.push_back(buckets[index]);
        issue(delete_cmd(table_num, values[0]));
      end
    end
    cmd = insert_cmd(table_num, key_flow);
    issue(cmd);
    settle();
    if (cmd.status.code != ST_OK) begin
      check(0, $sformatf(
            "table %0d: K not placed with a slot freed in each of the %0d full buckets (%s)",
            table_num,
            buckets.size(),
            code_name(
                cmd.status.code
            )
            ));
      return;
    end
    known_bucket = slots.bucket_of(slots.slot_of(cmd.status));
    issue(delete_cmd(table_num, key_value));

    // The rule of K's bucket goes back last, when its other bucket has most likely refilled
    foreach (removed[index]) begin
      if (removed_bucket[index] != known_bucket) begin
        issue(insert_cmd(table_num, flow_of[table_num][removed[index]]));
      end
    end
    foreach (removed[index]) begin
      if (removed_bucket[index] == known_bucket) begin
        issue(insert_cmd(table_num, flow_of[table_num][removed[index]]));
      end
    end
    commit_now();
    ready = slots.filled(table_num, known_bucket) == SLOTS_PER_ROW;
    chn_tb_report::note($sformatf(
                        "table %0d: %0d full buckets, K in bucket %0d, full again %0d",
                        table_num,
                        buckets.size(),
                        known_bucket,
                        ready
                        ));
  endtask

  // Inserts K into the prepared table under back-to-back headers aimed at the rules of K's known
  // bucket and of every full bucket. With delete_behind set, the rules of the known bucket are
  // deleted by commands pushed right behind the insert. Returns whether a rule of the known
  // bucket was the first victim, and whether that rule was among the deletes.
  task automatic insert_under_traffic(int unsigned table_num, flow_t key_flow, int known_bucket,
                                      bit delete_behind, output bit moved,
                                      output bit moved_deleted);
    chn_tb_cmd insert;
    chn_tb_cmd deletes[$];
    chn_tb_cmd cmd;
    key_t values[$];
    int buckets[$];
    int slot;
    moved = 1'b0;
    moved_deleted = 1'b0;
    hot.delete();
    warm.delete();
    kind_of.delete();
    if (known_bucket >= 0) begin
      slots.residents(table_num, known_bucket, values);
    end
    foreach (values[index]) begin
      hot.push_back(flow_of[table_num][values[index]]);
    end
    hot.push_back(key_flow);
    slots.full_buckets(table_num, buckets);
    foreach (buckets[bucket]) begin
      key_t others[$];
      others.delete();
      slots.residents(table_num, buckets[bucket], others);
      foreach (others[index]) begin
        if (flow_of[table_num].exists(others[index])) begin
          warm.push_back(flow_of[table_num][others[index]]);
        end
      end
    end
    hot_permille  = 600;
    miss_permille = 20;
    set_kick_bound(KICK_BOUND_RESET);
    start_traffic();
    env.wait_cycles(100);
    insert = insert_cmd(table_num, key_flow);
    issue(insert);
    if (delete_behind) begin
      foreach (values[index]) begin
        cmd = delete_cmd(table_num, values[index]);
        issue(cmd);
        deletes.push_back(cmd);
      end
    end
    settle();
    expect_code(insert, ST_OK);
    if (insert.status.code == ST_OK) begin
      slot  = slots.slot_of(insert.status);
      moved = slots.last_moved;
      if (moved) begin
        foreach (values[index]) begin
          if (values[index] == slots.last_victim) begin
            moved_deleted = delete_behind;
          end
        end
      end
      foreach (deletes[index]) begin
        check(
            deletes[index].status.code != ST_OK || deletes[index].status.overflow || slots.slot_of(
            deletes[index].status) != slot, $sformatf(
            "table %0d: delete behind the insert cleared the slot the insert wrote (row %0d way %0d slot %0d)",
            table_num,
            insert.status.row,
            insert.status.way,
            insert.status.slot
            ));
      end
    end
    env.wait_cycles(100);
    commit_now();
    env.wait_cycles(100);
    stop_traffic();
    drain();
  endtask

  // BOTH BUCKETS OF A KEY
  // A fresh table is filled with no moves allowed until a rule K spills, so both of K's buckets
  // are full. One rule is taken out of every full bucket and K goes into one of its buckets, A.
  // After a commit K is deleted, its slot stays held and K inserted again must go to its other
  // bucket, B. K is taken out again, the rules taken out are put back, and fresh rules are tried
  // and kept only when they land in A or B, until both are full. The state is committed with K
  // absent, and every rule of A and B is known from its status.
  task automatic learn_pair(int unsigned table_num, output flow_t key_flow, output int pair[2],
                            output bit ready);
    int unsigned placed;
    int unsigned tries = 0;
    chn_tb_cmd failed;
    chn_tb_cmd cmd;
    chn_tb_cmd batch[$];
    int buckets[$];
    key_t values[$];
    key_t removed[$];
    int removed_bucket[$];
    key_t key_value;
    int bucket;
    ready = 1'b0;
    pair  = '{-1, -1};
    set_kick_bound(0);
    fill_until_fail(table_num, 1'b0, capacity(), placed, failed);
    if (failed == null || !(failed.status.code inside {ST_SPILLED, ST_FULL})) begin
      check(0, $sformatf("table %0d: no insert spilled with a kick bound of 0", table_num));
      return;
    end
    key_value = failed.key & desc_mask(model.table_desc[table_num]);
    key_flow  = flow_of[table_num][key_value];
    if (failed.status.code == ST_SPILLED) begin
      issue(delete_cmd(table_num, key_value));
    end
    slots.full_buckets(table_num, buckets);
    foreach (buckets[index]) begin
      values.delete();
      slots.residents(table_num, buckets[index], values);
      issue(delete_cmd(table_num, values[0]));
      removed.push_back(values[0]);
      removed_bucket.push_back(buckets[index]);
    end
    cmd = insert_cmd(table_num, key_flow);
    issue(cmd);
    settle();
    if (cmd.status.code != ST_OK) begin
      check(0, $sformatf(
            "table %0d: K not placed with a slot freed in each of the %0d full buckets (%s)",
            table_num,
            buckets.size(),
            code_name(
                cmd.status.code
            )
            ));
      return;
    end
    pair[0] = slots.bucket_of(slots.slot_of(cmd.status));

    // The held slot keeps bucket A full
    commit_now();
    issue(delete_cmd(table_num, key_value));
    cmd = insert_cmd(table_num, key_flow);
    issue(cmd);
    settle();
    if (cmd.status.code != ST_OK) begin
      check(
          0, $sformatf(
          "table %0d: K not placed in its second bucket (%s)", table_num, code_name(cmd.status.code)
          ));
      return;
    end
    pair[1] = slots.bucket_of(slots.slot_of(cmd.status));
    check(
        pair[1] != pair[0] && (pair[1] < int'(env.rows_per_way)) != (pair[0] < int'(env.rows_per_way)),
        $sformatf(
        "table %0d: K placed in bucket %0d while its first bucket %0d was full",
        table_num,
        pair[1],
        pair[0]
        ));
    check(buckets.size() != 0 && pair[0] inside {buckets} && pair[1] inside {buckets}, $sformatf(
          "table %0d: K went to buckets %0d and %0d, which were not both full when it spilled",
          table_num,
          pair[0],
          pair[1]
          ));
    issue(delete_cmd(table_num, key_value));
    commit_now();

    // The rules taken out go back, those of A and B last, when their other buckets have most
    // likely refilled. Then fresh rules until both buckets are full again.
    for (int pass = 0; pass < 2; pass++) begin
      foreach (removed[index]) begin
        if ((removed_bucket[index] inside {pair}) == (pass == 1)) begin
          batch.push_back(insert_cmd(table_num, flow_of[table_num][removed[index]]));
          issue(batch[$]);
          tries++;
        end
      end
    end
    settle();
    foreach (batch[index]) begin
      if (batch[index].status.code == ST_SPILLED) begin
        issue(delete_cmd(table_num, batch[index].key & desc_mask(model.table_desc[table_num])));
      end
    end
    settle();
    while ((slots.filled(
        table_num, pair[0]
    ) < SLOTS_PER_ROW || slots.filled(
        table_num, pair[1]
    ) < SLOTS_PER_ROW) && tries < 64 * env.rows_per_way) begin
      batch.delete();
      repeat (8) begin
        batch.push_back(insert_cmd(table_num, flows.random_flow()));
        issue(batch[$]);
        tries++;
      end
      settle();
      foreach (batch[index]) begin
        bucket = -1;
        if (batch[index].status.code == ST_OK) begin
          bucket = slots.bucket_of(slots.slot_of(batch[index].status));
        end
        if (batch[index].status.code inside {ST_OK, ST_SPILLED} && !(bucket inside {pair})) begin
          issue(delete_cmd(table_num, batch[index].key & desc_mask(model.table_desc[table_num])));
        end
      end
      settle();
    end
    commit_now();
    ready = slots.filled(table_num, pair[0]) == SLOTS_PER_ROW &&
        slots.filled(table_num, pair[1]) == SLOTS_PER_ROW;
    chn_tb_report::note($sformatf(
                        "table %0d: K spilled after %0d rules, buckets %0d and %0d, refilled after %0d tries, both full %0d",
                        table_num,
                        placed,
                        pair[0],
                        pair[1],
                        tries,
                        ready
                        ));
    check(ready, $sformatf(
          "table %0d: buckets %0d and %0d not refilled after %0d tries",
          table_num,
          pair[0],
          pair[1],
          tries
          ));
  endtask

  // K goes in under back-to-back headers aimed at the rules of both its buckets, so its insert
  // has to move one of them, and a delete of every one of those rules is pushed right behind
  // it. Returns whether the rule the insert moved (known from its status) was deleted at a new
  // slot in its other way.
  task automatic delete_behind_move(int unsigned table_num, flow_t key_flow, int pair[2],
                                    output bit covered, output bit queued);
    chn_tb_cmd insert;
    chn_tb_cmd deletes[$];
    chn_tb_cmd cmd;
    key_t values[$];
    logic [CSR_DATA_W-1:0] state;
    int slot;
    covered = 1'b0;
    queued  = 1'b0;
    hot.delete();
    warm.delete();
    kind_of.delete();
    foreach (pair[index]) begin
      slots.residents(table_num, pair[index], values);
    end
    foreach (values[index]) begin
      hot.push_back(flow_of[table_num][values[index]]);
    end
    hot.push_back(key_flow);
    values.delete();
    table_values(model.committed[$], table_num, values);
    foreach (values[index]) begin
      if (flow_of[table_num].exists(values[index])) begin
        warm.push_back(flow_of[table_num][values[index]]);
      end
    end
    values.delete();
    foreach (pair[index]) begin
      slots.residents(table_num, pair[index], values);
    end
    hot_permille  = 700;
    miss_permille = 20;
    set_kick_bound(KICK_BOUND_RESET);
    start_traffic();
    env.wait_cycles(100);
    insert = insert_cmd(table_num, key_flow);
    issue(insert);
    foreach (values[index]) begin
      cmd = delete_cmd(table_num, values[index]);
      issue(cmd);
      deletes.push_back(cmd);
      if (index == 0) begin
        cpu.read_reg(REG_STATE, state);
        queued = state[STATE_BUSY] && state[STATE_STATUS_LEVEL_LSB+:5] == 0 && !insert.done;
      end
    end
    settle();
    expect_code(insert, ST_OK);
    if (insert.status.code == ST_OK) begin
      slot = slots.slot_of(insert.status);
      check(slots.bucket_of(slot) inside {pair} && slots.last_moved, $sformatf(
            "table %0d: K written to row %0d way %0d slot %0d, not over a rule of its full buckets %0d and %0d",
            table_num,
            insert.status.row,
            insert.status.way,
            insert.status.slot,
            pair[0],
            pair[1]
            ));
      foreach (deletes[index]) begin
        expect_code(deletes[index], ST_OK);
        if (deletes[index].status.code != ST_OK || deletes[index].status.overflow) begin
          continue;
        end
        check(slots.slot_of(deletes[index].status) != slot, $sformatf(
              "table %0d: delete behind the insert cleared the slot the insert wrote (row %0d way %0d slot %0d)",
              table_num,
              insert.status.row,
              insert.status.way,
              insert.status.slot
              ));
        if (slots.last_moved && values[index] == slots.last_victim) begin
          check(deletes[index].status.way != insert.status.way, $sformatf(
                "table %0d: the moved rule was deleted in way %0d, the way it was moved from",
                table_num,
                deletes[index].status.way
                ));
          covered = 1'b1;
          env.vif.moved_rule_delete_count++;
        end
      end
    end
    env.wait_cycles(100);
    commit_now();
    env.wait_cycles(100);
    stop_traffic();
    drain();
  endtask

  // KICK INVARIANTS
  task automatic kick_invariants();
    int unsigned loaded_tables = 3;
    int unsigned rounds = 30;
    int unsigned placed;
    chn_tb_cmd failed;
    chn_tb_cmd cmd;
    key_t value;
    bit found;
    int unsigned table_num;
    int buckets[$];
    key_t values[$];
    int unsigned first_victims_before;
    longint unsigned probes_before;
    int unsigned inserts = 0;
    void'($value$plusargs("TABLES=%d", loaded_tables));
    void'($value$plusargs("ROUNDS=%d", rounds));
    if (loaded_tables > env.num_tables) begin
      loaded_tables = env.num_tables;
    end
    env.source.gap_permille = 0;
    env.sink.stall_permille = 200;
    cpu.wait_init();
    for (table_num = 0; table_num < loaded_tables; table_num++) begin
      issue(command(OP_SET_TUPLE, table_num, '0, flows.wide_desc()));
    end
    settle();

    // Load to 85% with no traffic
    for (table_num = 0; table_num < loaded_tables; table_num++) begin
      fill_until_fail(table_num, 1'b0, capacity() * 85 / 100, placed, failed);
      check(failed == null, $sformatf("table %0d: insert not placed at %0d rules", table_num, placed
            ));
    end
    commit_now();
    chn_tb_report::note($sformatf(
                        "kick_invariants: %0d tables loaded, %0d inserts with a first victim so far",
                        loaded_tables,
                        slots.first_victims
                        ));

    // Rounds of inserts, deletes and commits under back-to-back headers
    first_victims_before = slots.first_victims;
    probes_before = probes;
    aim(0, loaded_tables - 1);
    hot_permille  = 700;
    miss_permille = 50;
    start_traffic();
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned step = 0; step < 12; step++) begin
        table_num = $urandom_range(0, loaded_tables - 1);
        if (slots.count[table_num] < capacity() * 95 / 100 || $urandom_range(0, 2) == 0) begin
          issue(insert_cmd(table_num, flows.random_flow()));
          inserts++;
          // A delete right behind the insert, of a rule in a full bucket
          if ($urandom_range(0, 3) == 0) begin
            buckets.delete();
            values.delete();
            slots.full_buckets(table_num, buckets);
            if (buckets.size() != 0) begin
              slots.residents(table_num, buckets[$urandom_range(0, buckets.size()-1)], values);
            end
            if (values.size() != 0) begin
              issue(delete_cmd(table_num, values[$urandom_range(0, values.size()-1)]));
            end
          end
        end else begin
          value = committed_resident(table_num, found);
          if (found) begin
            issue(delete_cmd(table_num, value));
          end
        end
        if ($urandom_range(0, 5) == 0) begin
          issue(command(OP_COMMIT));
        end
      end
      issue(command(OP_COMMIT));
      settle();
      aim(0, loaded_tables - 1);
      if (round % 10 == 9) begin
        chn_tb_report::note($sformatf(
                            "kick_invariants: round %0d, loads %0d/%0d/%0d, %0d inserts with a first victim",
                            round,
                            slots.count[0],
                            slots.count[1%loaded_tables],
                            slots.count[2%loaded_tables],
                            slots.first_victims
                            ));
      end
    end
    stop_traffic();
    env.sink.stall_permille = 0;
    drain();

    // Every resident rule after all the moves
    for (table_num = 0; table_num < loaded_tables; table_num++) begin
      sweep_and_check(table_num, $sformatf("sweep t%0d", table_num));
    end
    quiesce();
    check(slots.first_victims > first_victims_before, "no insert under traffic took a cuckoo path");
    $display(
        "kick_invariants: %0d inserts under traffic, %0d with a first victim, %0d probes, %0d hot-set results",
        inserts, slots.first_victims - first_victims_before, probes - probes_before, tally_total(
        "hot"));
  endtask

  // UPDATE CORNERS
  task automatic update_corners();
    int unsigned base_table = 0;
    int unsigned bound_table = 1;
    int unsigned corner_table = 2;
    int unsigned placed;
    int unsigned placed_total;
    chn_tb_cmd failed;
    chn_tb_cmd cmd;
    chn_tb_cmd first;
    chn_tb_cmd second;
    flow_t flow;
    flow_t key_flow;
    key_t value;
    bit found;
    bit ready;
    bit moved_deleted;
    bit queued;
    int pair[2];
    int unsigned covered = 0;
    int unsigned generation_before;
    longint unsigned stall_end;
    desc_t wide;
    key_t values[$];
    env.source.gap_permille = 0;
    env.sink.stall_permille = 100;
    cpu.wait_init();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      issue(command(OP_SET_TUPLE, table_num, '0, flows.wide_desc()));
    end
    settle();
    fill_until_fail(base_table, 1'b0, capacity() / 2, placed, failed);
    commit_now();
    aim(base_table, base_table);
    start_traffic();

    // Back-to-back commits, then a commit behind every insert
    generation_before = model.resolved_commits();
    repeat (4) begin
      issue(command(OP_COMMIT));
    end
    settle();
    repeat (16) begin
      issue(insert_cmd(base_table, flows.random_flow()));
      issue(command(OP_COMMIT));
    end
    settle();
    check(model.resolved_commits() == generation_before + 20, "back-to-back commits lost");
    aim(base_table, base_table);
    env.wait_cycles(500);
    stop_traffic();
    drain();
    sweep_and_check(base_table, "sweep commits");

    // Insert failures at KICK_BOUND 0, then 1, then with the overflow full, then at 128
    set_kick_bound(0);
    fill_until_fail(bound_table, 1'b0, capacity(), placed, failed);
    placed_total = placed;
    check(failed != null && failed.status.code == ST_SPILLED,
          "KICK_BOUND 0: first failing insert not SPILLED");
    commit_now();
    $display("update_corners: KICK_BOUND 0, first failure after %0d rules", placed_total);
    sweep_and_check(bound_table, "sweep bound 0");
    set_kick_bound(1);
    fill_until_fail(bound_table, 1'b0, capacity(), placed, failed);
    placed_total += placed;
    check(failed != null && failed.status.code == ST_SPILLED,
          "KICK_BOUND 1: first failing insert not SPILLED");
    commit_now();
    $display("update_corners: KICK_BOUND 1, first failure at %0d rules", placed_total);
    sweep_and_check(bound_table, "sweep bound 1");
    wide = flows.wide_desc();
    while (model.free_overflow() != 0) begin
      issue(overflow_insert_cmd(wide, flows.random_flow(), 1, 1));
      settle();
    end
    fill_until_fail(bound_table, 1'b0, capacity(), placed, failed);
    placed_total += placed;
    check(failed != null && failed.status.code == ST_FULL,
          "overflow full: first failing insert not FULL");
    commit_now();
    sweep_and_check(bound_table, "sweep full");
    values.delete();
    foreach (model.pending.rules[index]) begin
      if (model.pending.rules[index].overflow && model.pending.rules[index].desc == wide) begin
        values.push_back(model.pending.rules[index].value);
      end
    end
    foreach (values[index]) begin
      issue(command(OP_OVF_DELETE, 0, values[index], wide));
    end
    commit_now();
    set_kick_bound(KICK_BOUND_RESET);
    fill_until_fail(bound_table, 1'b0, capacity(), placed, failed);
    placed_total += placed;
    check(failed != null, "KICK_BOUND 128: every insert placed");
    commit_now();
    $display("update_corners: KICK_BOUND 128, first failure at %0d rules (%s)", placed_total,
             failed == null ? "none" : code_name(failed.status.code));
    sweep_and_check(bound_table, "sweep bound 128");

    // Deletes pushed right behind an insert that has to move a rule of K's buckets
    for (
        int unsigned table_num = corner_table;
        table_num < corner_table + 3 && table_num < env.num_tables - 1 && covered == 0;
        table_num++
    ) begin
      learn_pair(table_num, key_flow, pair, ready);
      if (!ready) begin
        continue;
      end
      delete_behind_move(table_num, key_flow, pair, moved_deleted, queued);
      if (moved_deleted && queued) begin
        covered++;
      end
      $display(
          "update_corners: table %0d, K's buckets %0d and %0d full, moved rule deleted %0d, deletes queued while the insert ran %0d",
          table_num, pair[0], pair[1], moved_deleted, queued);
      sweep_and_check(table_num, $sformatf("sweep moved delete t%0d", table_num));
    end
    check(covered != 0, "no delete queued behind an insert met the rule that insert moved");
    $display("update_corners: %0d inserts with a delete behind them met a moved rule", covered);
    corner_table = env.num_tables - 1;

    // Sink stalled for thousands of cycles while commands run
    aim(base_table, base_table);
    env.sink.stall_permille = 0;
    start_traffic();
    env.wait_cycles(200);
    env.sink.stall_permille = 1000;
    stall_end = env.vif.cycle + 6000;
    repeat (3) begin
      repeat (4) begin
        issue(insert_cmd(base_table, flows.random_flow()));
      end
      value = committed_resident(base_table, found);
      if (found) begin
        issue(delete_cmd(base_table, value));
      end
      issue(command(OP_COMMIT));
      settle();
    end
    check(env.vif.cycle < stall_end, $sformatf(
          "commands under a stalled sink took until cycle %0d", env.vif.cycle));
    while (env.vif.cycle < stall_end) begin
      env.wait_cycles(1);
    end
    env.sink.stall_permille = 100;
    stop_traffic();
    drain();
    sweep_and_check(base_table, "sweep stall");

    // Delete and re-insert of one key before a commit, committed and uncommitted
    value = committed_resident(base_table, found);
    check(found, "no committed rule to re-insert");
    flow  = flow_of[base_table][value];
    first = insert_cmd(base_table, flow, 1'b0, 7, 7001);
    issue(delete_cmd(base_table, value));
    issue(first);
    flow = flows.random_flow();
    issue(insert_cmd(base_table, flow, 1'b0, 8, 8001));
    issue(delete_cmd(base_table, value_of(base_table, flow)));
    second = insert_cmd(base_table, flow, 1'b0, 9, 9001);
    issue(second);
    settle();
    expect_code(first, ST_OK);
    expect_code(second, ST_OK);
    commit_now();
    send(flows.header(flow_of[base_table][value], "reinsert"));
    send(flows.header(flow, "reinsert fresh"));
    drain();
    check(tally("reinsert", 7001) == 1, "committed key re-inserted: new rule not seen");
    check(tally("reinsert fresh", 9001) == 1, "uncommitted key re-inserted: new rule not seen");

    // Delete of an absent key under a broader overflow rule
    issue(command(OP_SET_TUPLE, corner_table, '0, make_desc(32, 0, 0, 0, 0, 2, 0)));
    flow = flows.random_flow();
    flow.ipv6 = 1'b0;
    flow.src_addr[ADDR_W-33:0] = '0;
    flow.dst_addr[ADDR_W-33:0] = '0;
    first = overflow_insert_cmd(make_desc(8, 0, 0, 0, 0, 2, 0), flow, 5, 5005);
    issue(first);
    commit_now();
    expect_code(first, ST_OK);
    second = delete_cmd(corner_table, flows.key(flow));
    issue(second);
    settle();
    expect_code(second, ST_ABSENT);
    commit_now();
    send(flows.header(flow, "covered"));
    drain();
    check(tally("covered", 5005) == 1, "overflow rule lost after a table delete of a covered key");

    // Set tuple on a table that holds rules
    cmd = insert_cmd(corner_table, flow, 1'b0, 6, 6006);
    issue(cmd);
    first = command(OP_SET_TUPLE, corner_table, '0, flows.wide_desc());
    issue(first);
    settle();
    expect_code(cmd, ST_OK);
    expect_code(first, ST_INVALID);
    commit_now();
    issue(delete_cmd(corner_table, value_of(corner_table, flow)));
    first = command(OP_SET_TUPLE, corner_table, '0, flows.wide_desc());
    issue(first);
    commit_now();
    expect_code(first, ST_INVALID);
    second = command(OP_SET_TUPLE, corner_table, '0, flows.wide_desc());
    issue(second);
    settle();
    expect_code(second, ST_OK);
    quiesce();
  endtask

  // DIRECTED TESTS FROM THE UPDATE PROTOCOL MODEL
  task automatic protocol_cases();
    desc_t overflow_desc = make_desc(32, 0, 0, 0, 0, 2, 0);
    flow_t rule_r;
    flow_t rule_s;
    flow_t key_flow;
    int known_bucket;
    bit ready;
    bit moved;
    bit moved_deleted;
    int unsigned moves = 0;
    chn_tb_cmd cmd;
    chn_tb_cmd first;
    chn_tb_cmd second;
    int unsigned placed;
    chn_tb_cmd failed;
    int buckets[$];
    key_t values[$];
    key_t value;
    int unsigned commits;
    logic [CSR_DATA_W-1:0] state;
    logic [3:0] cmd_level;
    logic [4:0] status_level;
    bit got;
    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    cpu.wait_init();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      issue(command(OP_SET_TUPLE, table_num, '0, flows.wide_desc()));
    end
    settle();

    // Commit drain, overflow
    rule_r = flows.random_flow();
    rule_s = flows.random_flow();
    rule_r.ipv6 = 1'b0;
    rule_s.ipv6 = 1'b0;
    rule_r.src_addr[ADDR_W-33:0] = '0;
    rule_s.src_addr[ADDR_W-33:0] = '0;
    rule_r.dst_addr[ADDR_W-33:0] = '0;
    rule_s.dst_addr[ADDR_W-33:0] = '0;
    issue(overflow_insert_cmd(overflow_desc, rule_r, 100, 101));
    commit_now();
    issue(command(OP_OVF_DELETE, 0, flows.key(rule_r), overflow_desc));
    issue(overflow_insert_cmd(overflow_desc, rule_s, 100, 102));
    settle();
    directed_traffic('{rule_r, rule_s}, '{"drain r", "drain s"});
    env.wait_cycles(60);
    commit_now();
    env.wait_cycles(100);
    stop_traffic();
    drain();
    check(tally("drain r", 101) != 0 && tally("drain r", -1) != 0 && tally("drain s", 102
          ) != 0 && tally("drain s", -1) != 0, $sformatf(
          "commit drain, overflow: R hit %0d missed %0d, S hit %0d missed %0d",
          tally(
              "drain r", 101
          ),
          tally(
              "drain r", -1
          ),
          tally(
              "drain s", 102
          ),
          tally(
              "drain s", -1
          )
          ));

    // Commit drain, clean
    key_flow = flows.random_flow();
    directed_traffic('{key_flow}, '{"clean"});
    env.wait_cycles(40);
    issue(command(OP_COMMIT));
    issue(insert_cmd(0, key_flow, 1'b0, 200, 201));
    issue(command(OP_COMMIT));
    settle();
    env.wait_cycles(100);
    stop_traffic();
    drain();
    check(tally("clean", 201) != 0 && tally("clean", -1) != 0, $sformatf(
          "commit drain, clean: K hit %0d missed %0d", tally("clean", 201), tally("clean", -1)));

    // Resident rules during moves, in three tables
    for (
        int unsigned table_num = 1; table_num <= 3 && table_num < env.num_tables; table_num++
    ) begin
      prepare_full_pair(table_num, key_flow, known_bucket, ready);
      insert_under_traffic(table_num, key_flow, known_bucket, 1'b0, moved, moved_deleted);
      if (moved) begin
        moves++;
      end
      sweep_and_check(table_num, $sformatf("sweep moves t%0d", table_num));
    end
    check(moves != 0, "resident rules during moves: no insert took a cuckoo path");
    $display("protocol_cases: %0d of the inserts under traffic moved a rule of K's bucket", moves);

    // Re-insert with new data
    key_flow = flows.random_flow();
    issue(insert_cmd(0, key_flow, 1'b0, 300, 301));
    commit_now();
    directed_traffic('{key_flow}, '{"reinsert"});
    env.wait_cycles(30);
    issue(delete_cmd(0, value_of(0, key_flow)));
    issue(insert_cmd(0, key_flow, 1'b0, 400, 401));
    env.wait_cycles(200);
    issue(command(OP_COMMIT));
    settle();
    env.wait_cycles(100);
    stop_traffic();
    drain();
    check(tally("reinsert", 301) != 0 && tally("reinsert", 401) != 0 && tally("reinsert", 301
          ) + tally("reinsert", 401) == tally_total("reinsert"), $sformatf(
          "re-insert with new data: i1 %0d, i2 %0d of %0d",
          tally(
              "reinsert", 301
          ),
          tally(
              "reinsert", 401
          ),
          tally_total(
              "reinsert"
          )
          ));

    // Duplicate across the overflow
    if (env.num_tables > 4) begin
      set_kick_bound(0);
      fill_until_fail(4, 1'b0, capacity(), placed, failed);
      check(failed != null && failed.status.code == ST_SPILLED,
            "duplicate across the overflow: K not spilled");
      if (failed != null && failed.status.code == ST_SPILLED) begin
        value = failed.key & desc_mask(model.table_desc[4]);
        key_flow = flow_of[4][value];
        commit_now();
        slots.full_buckets(4, buckets);
        foreach (buckets[index]) begin
          values.delete();
          slots.residents(4, buckets[index], values);
          if (values.size() != 0) begin
            issue(delete_cmd(4, values[0]));
          end
        end
        commit_now();
        set_kick_bound(KICK_BOUND_RESET);
        cmd = insert_cmd(4, key_flow, 1'b0, 500, 501);
        issue(cmd);
        settle();
        expect_code(cmd, ST_DUPLICATE);
        commit_now();
        send(flows.header(key_flow, "duplicate"));
        drain();
        check(fast.tally_source.exists("duplicate") && fast.tally_source["duplicate"].exists(
              OVERFLOW_SOURCE), "duplicate across the overflow: K not found in the overflow");
      end
    end

    // Sync ends
    set_kick_bound(KICK_BOUND_RESET);
    if (env.num_tables > 5) begin
      fill_until_fail(5, 1'b0, capacity() * 3 / 4, placed, failed);
      commit_now();
      repeat (capacity() / 8) begin
        value = committed_resident(5, ready);
        if (ready) begin
          issue(delete_cmd(5, value));
        end
        issue(insert_cmd(5, flows.random_flow()));
      end
      settle();
      cmd = command(OP_COMMIT);
      issue(cmd);
      first = insert_cmd(5, flows.random_flow());
      issue(first);
      settle();
      expect_code(cmd, ST_OK);
      expect_code(first, ST_OK);
      cpu.read_reg(REG_STATE, state);
      check(!state[STATE_BUSY] && state[7:4] == 4'd1, $sformatf(
            "sync ends: STATE %08h after the last status, engine not idle", state));
      sweep_and_check(5, "sweep sync");
    end

    // Status FIFO full: no status read while 26 commands are pushed
    begin
      chn_tb_cmd pushed[$];
      int unsigned table_num = env.num_tables - 1;
      for (int unsigned count = 0; count < 25; count++) begin
        do begin
          cpu.read_state(cmd_level, status_level);
        end while (cmd_level == CMD_FIFO_DEPTH);
        case (count % 5)
          0, 1, 2: cmd = insert_cmd(table_num, flows.random_flow());
          3: cmd = command(OP_TABLE_DELETE, table_num, flows.key(flows.random_flow()));
          default: cmd = command(OP_TABLE_INSERT, table_num, pushed[0].key, '0, 1, 1);
        endcase
        cpu.stage_and_push(cmd, RESP_OKAY);
        mine.push_back(cmd);
        pushed.push_back(cmd);
      end
      for (int attempt = 0; attempt < 2000; attempt++) begin
        cpu.read_reg(REG_STATE, state);
        if (state[STATE_CMD_LEVEL_LSB+:4] == CMD_FIFO_DEPTH &&
            state[STATE_STATUS_LEVEL_LSB+:5] == STATUS_FIFO_DEPTH && state[7:4] == 4'd8) begin
          break;
        end
      end
      check(
          state[STATE_CMD_LEVEL_LSB+:4] == CMD_FIFO_DEPTH &&
            state[STATE_STATUS_LEVEL_LSB+:5] == STATUS_FIFO_DEPTH && state[7:4] == 4'd8,
          $sformatf(
          "status FIFO full: STATE %08h, expected command level 8, status level 16, engine state 8",
          state
          ));
      cmd = command(OP_COMMIT);
      cpu.stage_and_push(cmd, RESP_SLVERR);
      for (int unsigned count = 0; count < 25; count++) begin
        cpu.collect(got);
        while (!got) begin
          env.wait_cycles(4);
          cpu.collect(got);
        end
      end
      note_done();
      foreach (pushed[index]) begin
        check(pushed[index].done, $sformatf("status FIFO full: command %0d has no status", index));
      end
      env.wait_cycles(200);
      cpu.collect(got);
      check(!got, "status FIFO full: a status after the 25th");
      cpu.read_reg(REG_STATE, state);
      commits = model.resolved_commits();
      check(state[STATE_GENERATION] == commits[0],
            "status FIFO full: the refused commit changed the generation");
    end
    quiesce();
  endtask

  // FILL TARGET
  task automatic fill_target();
    int unsigned placed;
    chn_tb_cmd   failed;
    int unsigned worst = capacity();
    cpu.wait_init();
    env.sink.stall_permille = 0;
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      issue(command(OP_SET_TUPLE, table_num, '0, flows.wide_desc()));
    end
    set_kick_bound(KICK_BOUND_RESET);
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      fill_until_fail(table_num, 1'b1, 2 * capacity(), placed, failed);
      $display("fill table %0d: %0d/%0d = %0d.%01d%% (%s after %0d probes, cycle %0d)", table_num,
               placed, capacity(), placed * 100 / capacity(), (placed * 1000 / capacity()) % 10,
               failed == null ? "no failure" : code_name(failed.status.code), probes,
               env.vif.cycle);
      check(failed != null, $sformatf("table %0d: no insert failed", table_num));
      check(placed * 10 >= capacity() * 9, $sformatf(
            "table %0d: fill %0d/%0d below 90%%", table_num, placed, capacity()));
      if (placed < worst) begin
        worst = placed;
      end
      commit_now();
      sweep_sample(table_num, 16);
      repeat (8) begin
        send(flows.header(misses[$urandom_range(0, misses.size()-1)], "miss"));
      end
    end
    quiesce();
    $display("fill_target: lowest fill %0d/%0d = %0d%% with %0d rows per way (figure)", worst,
             capacity(), worst * 100 / capacity(), env.rows_per_way);
  endtask

  task automatic sweep_sample(int unsigned table_num, int unsigned count);
    key_t values[$];
    table_values(model.committed[$], table_num, values);
    for (int unsigned index = 0; index < count && values.size() != 0; index++) begin
      send(flows.header(flow_of[table_num][values[$urandom_range(0, values.size()-1)]], "sample"));
    end
  endtask

  // INSERT RATE TARGET
  // Commands offered on a fixed schedule, with the cycles of their push and of their status
  // read, and the headers accepted when the status was read.
  chn_tb_cmd offered[$];
  longint unsigned offered_push[$];
  longint unsigned offered_done[$];
  int unsigned offered_headers[$];
  int unsigned stamped = 0;
  bit collecting = 1'b0;
  int unsigned peak_cmd_level = 0;

  task automatic read_levels(output int unsigned cmd_level, output int unsigned status_level);
    logic [3:0] cmd_field;
    logic [4:0] status_field;
    cpu.read_state(cmd_field, status_field);
    cmd_level = 32'(cmd_field);
    status_level = 32'(status_field);
    if (cmd_level > peak_cmd_level) begin
      peak_cmd_level = cmd_level;
    end
  endtask

  task automatic read_cmd_level(output int unsigned level);
    int unsigned status_level;
    read_levels(level, status_level);
  endtask

  // Pushes at once. A full command FIFO refuses the offer, which fails the test.
  task automatic offer(chn_tb_cmd cmd);
    int unsigned level;
    read_cmd_level(level);
    if (level >= CMD_FIFO_DEPTH) begin
      check(0, $sformatf("offer refused with the command FIFO full: %s", cmd.text()));
      return;
    end
    cpu.stage_and_push(cmd, RESP_OKAY);
    mine.push_back(cmd);
    offered.push_back(cmd);
    offered_push.push_back(env.vif.cycle);
    offered_done.push_back(0);
    offered_headers.push_back(0);
    read_cmd_level(level);
  endtask

  // Reads statuses as soon as STATE shows one, so a status is seen a few cycles after its push.
  task automatic collect_offered();
    int unsigned cmd_level;
    int unsigned status_level;
    bit got;
    while (collecting) begin
      read_levels(cmd_level, status_level);
      if (status_level == 0) begin
        env.wait_cycles(2);
        continue;
      end
      cpu.collect(got);
      while (stamped < offered.size() && offered[stamped].done) begin
        offered_done[stamped] = env.vif.cycle;
        offered_headers[stamped] = env.source.accepted;
        stamped++;
      end
    end
  endtask

  function string fraction(longint unsigned numerator, longint unsigned denominator,
                           int unsigned digits);
    longint unsigned scale = 1;
    string decimals;
    repeat (digits) scale *= 10;
    decimals = $sformatf("%0d", (numerator * scale / denominator) % scale);
    while (decimals.len() < int'(digits)) begin
      decimals = {"0", decimals};
    end
    return $sformatf("%0d.%s", numerator / denominator, decimals);
  endfunction

  task automatic insert_rate_target();
    int unsigned load = 85;
    int unsigned offers = 100;
    int unsigned period = 6000;
    int unsigned commit_every = 10;
    int unsigned placed;
    chn_tb_cmd failed;
    chn_tb_cmd cmd;
    key_t value;
    bit found;
    key_t values[$];
    int unsigned table_num;
    int unsigned quarter;
    int unsigned quarter_level[4];
    int unsigned quarter_backlog[4];
    int unsigned backlog_sum[4];
    int unsigned backlog_max[4];
    int unsigned backlog_samples[4];
    int inserts[$];  // positions of the inserts in offered
    longint unsigned window_start;
    longint unsigned schedule_end;
    longint unsigned window_end;
    int unsigned accepted_start;
    int unsigned accepted_end;
    longint unsigned probes_start;
    longint unsigned headers;
    longint unsigned insert_time;
    longint unsigned total_time = 0;
    longint unsigned longest = 0;
    longint unsigned latest_push = 0;
    int unsigned answered = 0;
    int unsigned completed = 0;
    int unsigned codes[8] = '{default: 0};
    void'($value$plusargs("OFFERS=%d", offers));
    if (offers < 4) begin
      offers = 4;
    end
    cpu.wait_init();
    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    for (table_num = 0; table_num < env.num_tables; table_num++) begin
      issue(command(OP_SET_TUPLE, table_num, '0, flows.wide_desc()));
    end
    set_kick_bound(KICK_BOUND_RESET);
    for (table_num = 0; table_num < env.num_tables; table_num++) begin
      fill_until_fail(table_num, 1'b1, capacity() * load / 100, placed, failed);
      check(failed == null, $sformatf(
            "preload: table %0d refused an insert at %0d rules", table_num, placed));
    end
    commit_now();
    for (table_num = 0; table_num < env.num_tables; table_num++) begin
      chn_tb_report::note(
          $sformatf(
          "preload: table %0d holds %0d of %0d", table_num, slots.count[table_num], capacity()));
    end

    // Headers: committed rules of every table and a few misses
    hot.delete();
    warm.delete();
    for (table_num = 0; table_num < env.num_tables; table_num++) begin
      values.delete();
      table_values(model.committed[$], table_num, values);
      repeat (64) begin
        hot.push_back(flow_of[table_num][values[$urandom_range(0, values.size()-1)]]);
      end
    end
    hot_permille = 900;
    miss_permille = 100;
    feed_depth = 64;
    start_traffic();
    env.wait_cycles(1000);

    // One insert per period, each with a delete in its table to hold the load, and a commit
    // every commit_every periods
    foreach (backlog_sum[index]) begin
      backlog_sum[index] = 0;
      backlog_max[index] = 0;
      backlog_samples[index] = 0;
    end
    collecting = 1'b1;
    fork
      collect_offered();
    join_none
    window_start   = env.vif.cycle;
    accepted_start = env.source.accepted;
    probes_start   = probes;
    peak_cmd_level = 0;
    for (int unsigned slot = 0; slot < offers; slot++) begin
      while (env.vif.cycle < window_start + slot * period) begin
        env.wait_cycles(1);
      end
      quarter = slot * 4 / offers;
      if (slot != 0 && quarter != (slot - 1) * 4 / offers) begin
        read_cmd_level(quarter_level[quarter-1]);
        quarter_backlog[quarter-1] = cpu.outstanding.size();
      end
      backlog_sum[quarter] += cpu.outstanding.size();
      backlog_samples[quarter]++;
      if (cpu.outstanding.size() > backlog_max[quarter]) begin
        backlog_max[quarter] = cpu.outstanding.size();
      end

      table_num = slot % env.num_tables;
      cmd = insert_cmd(table_num, flows.random_flow(), 1'b1);
      offer(cmd);
      if (offered.size() != 0 && offered[$] == cmd) begin
        inserts.push_back(offered.size() - 1);
      end
      if (env.vif.cycle - (window_start + slot * period) > latest_push) begin
        latest_push = env.vif.cycle - (window_start + slot * period);
      end
      value = committed_resident(table_num, found);
      if (found) begin
        offer(delete_cmd(table_num, value, 1'b1));
      end
      if (slot % commit_every == commit_every - 1) begin
        offer(command(OP_COMMIT));
      end
    end
    schedule_end = window_start + offers * period;
    while (env.vif.cycle < schedule_end) begin
      env.wait_cycles(1);
    end
    accepted_end = env.source.accepted;
    read_cmd_level(quarter_level[3]);
    quarter_backlog[3] = cpu.outstanding.size();
    while (stamped < offered.size()) begin
      env.wait_cycles(1);
    end
    collecting = 1'b0;
    window_end = schedule_end;
    if (offered_done[$] > window_end) begin
      window_end   = offered_done[$];
      accepted_end = offered_headers[$];
    end
    headers = accepted_end - accepted_start;
    env.wait_cycles(8);
    stop_traffic();
    quiesce();

    foreach (inserts[index]) begin
      cmd = offered[inserts[index]];
      if (!cmd.done) begin
        continue;
      end
      answered++;
      codes[cmd.status.code[2:0]]++;
      if (!(cmd.status.code inside {ST_OK, ST_SPILLED})) begin
        continue;
      end
      completed++;
      insert_time = offered_done[inserts[index]] - offered_push[inserts[index]];
      total_time += insert_time;
      if (insert_time > longest) begin
        longest = insert_time;
      end
    end
    $display(
        "insert_rate_target: %0d inserts offered, one per %0d cycles, to tables at %0d%% load, %0d pushed, %0d answered, %0d completed (OK %0d, SPILLED %0d), FULL %0d, with a delete each and a commit every %0d periods (figure)",
        offers, period, load, inserts.size(), answered, completed, codes[ST_OK[2:0]],
        codes[ST_SPILLED[2:0]], codes[ST_FULL[2:0]], commit_every);
    $display(
        "insert_rate_target: insert time from push to status read, mean %s cycles, longest %0d cycles; pushes at most %0d cycles into their period (figure)",
        fraction(total_time, completed == 0 ? 1 : completed, 1), longest, latest_push);
    $display(
        "insert_rate_target: window %0d cycles, the schedule of %0d periods and %0d cycles more to the last status, %s inserts completed per %0d cycles (figure)",
        window_end - window_start, offers, window_end - schedule_end, fraction(
        completed * period, window_end - window_start, 3), period);
    $display(
        "insert_rate_target: %0d headers accepted in the window, %s headers per cycle, target 595/600 = 0.9917 (figure)",
        headers, fraction(headers, window_end - window_start, 4));
    $display(
        "insert_rate_target: command FIFO peak level %0d of %0d; at the quarter ends FIFO levels %0d/%0d/%0d/%0d and backlogs %0d/%0d/%0d/%0d commands (figure)",
        peak_cmd_level, CMD_FIFO_DEPTH, quarter_level[0], quarter_level[1], quarter_level[2],
        quarter_level[3], quarter_backlog[0], quarter_backlog[1], quarter_backlog[2],
        quarter_backlog[3]);
    $display(
        "insert_rate_target: backlog before each offer, mean per quarter %s/%s/%s/%s, largest %0d/%0d/%0d/%0d; %0d probes in the window (figure)",
        fraction(backlog_sum[0], backlog_samples[0], 2), fraction(backlog_sum[1],
                                                                  backlog_samples[1], 2), fraction(
        backlog_sum[2], backlog_samples[2], 2), fraction(backlog_sum[3], backlog_samples[3], 2),
        backlog_max[0], backlog_max[1], backlog_max[2], backlog_max[3], probes - probes_start);

    check(completed == inserts.size() && inserts.size() == offers, $sformatf(
          "%0d of %0d offered inserts completed (OK or SPILLED), %0d answered, %0d FULL",
          completed,
          offers,
          answered,
          codes[ST_FULL[2:0]]
          ));
    check(headers * 600 >= (window_end - window_start) * 595, $sformatf(
          "%0d headers in %0d cycles is below 595/600", headers, window_end - window_start));

    // The backlog grows when the last quarter's mean is a whole command above the first's
    check(
        backlog_sum[3] * backlog_samples[0] < (backlog_sum[0] + backlog_samples[0]) *
              backlog_samples[3],
        "the command backlog grew over the run");
  endtask
endclass
