typedef logic [KEY_W+16+14-1:0] entry_content_t;  // masked value, priority, rule index

class chn_tb_elephant_test extends chn_tb_update_test;
  localparam int unsigned BACKUP_PRIORITY = 1;
  localparam int unsigned BACKUP_INDEX = 16002;

  // ELEPHANT
  int unsigned elephant_table = 0;
  flow_t elephant;
  key_t elephant_value;
  int unsigned elephant_index;
  int elephant_bucket = -1;
  int elephant_written = -1;  // bucket of the last write of the elephant's entry
  entry_content_t elephant_content;
  bit elephant_buckets[MAX_TABLES][int];  // buckets the elephant's lookups read
  bit neighbours[key_t];  // values seen in the elephant's bucket, the elephant's own left out

  // ENGINE WRITES
  bit running = 1'b0;  // elephant headers back to back
  bit written[MAX_TABLES][entry_content_t];
  int unsigned entry_writes = 0;
  int unsigned moves = 0;
  int unsigned elephant_moves = 0;
  int unsigned row_writes = 0;
  int unsigned sync_row_writes = 0;

  // COMMANDS DRIVEN
  int unsigned inserts = 0;
  int unsigned reinserts = 0;
  int unsigned deletes = 0;
  int unsigned commits = 0;
  int unsigned bucket_statuses = 0;

  function new(chn_tb_env env);
    super.new(env);
  endfunction

  virtual function bit owns(string name);
    return name == "elephant_kicks" || super.owns(name);
  endfunction

  virtual task run_owned(string name);
    if (name == "elephant_kicks") begin
      elephant_kicks();
    end else begin
      super.run_owned(name);
    end
  endtask

  // ENGINE WRITE MONITOR
  function bit elephant_row(logic [7:0] row);
    int bucket;
    for (int unsigned table_num = 0; table_num < MAX_TABLES; table_num++) begin
      if (elephant_buckets[table_num].first(bucket)) begin
        do begin
          if (bucket % int'(env.rows_per_way) == int'(row)) begin
            return 1'b1;
          end
        end while (elephant_buckets[table_num].next(
            bucket
        ));
      end
    end
    return 1'b0;
  endfunction

  // An entry written a second time is a cuckoo copy, because every insert of this test writes
  // a value and rule index pair of its own.
  task write_monitor();
    chn_acl_pkg::chn_tbl_wr_t write;
    entry_content_t content;
    int bucket;
    bit copy;
    forever begin
      @(negedge env.vif.clk);
      write = chn_tb_top.u_dut.eng_tbl_wr;
      if (write.en !== 1'b1) begin
        continue;
      end
      bucket = int'(write.way) * int'(env.rows_per_way) + int'(write.row);
      if (running && write.sync && elephant_row(write.row)) begin
        sync_row_writes++;
      end
      if (running && !write.sync && elephant_buckets[write.table_id].exists(bucket)) begin
        row_writes++;
      end
      if (write.sync || !write.entry_en) begin
        continue;
      end

      // Entry writes
      content = {write.entry.key, write.entry.prio, write.entry.rule};
      copy = write.valid_en == 2'b11 && written[write.table_id].exists(content);
      written[write.table_id][content] = 1'b1;
      if (32'(write.table_id) == elephant_table && content == elephant_content) begin
        elephant_buckets[elephant_table][bucket] = 1'b1;
        elephant_written = bucket;
      end
      if (!running) begin
        continue;
      end
      entry_writes++;
      if (copy) begin
        moves++;
        if (32'(write.table_id) == elephant_table && content == elephant_content) begin
          elephant_moves++;
          env.vif.elephant_move_count++;
        end
      end
    end
  endtask

  // HELPERS
  function void note_bucket(int unsigned table_num, chn_tb_cmd cmd);
    if (cmd.done && cmd.status.code == ST_OK) begin
      elephant_buckets[table_num][slots.bucket_of(slots.slot_of(cmd.status))] = 1'b1;
    end
  endfunction

  // A spilled insert is deleted again so that the overflow never fills.
  task automatic take_back(chn_tb_cmd cmd);
    if (cmd.status.code == ST_SPILLED) begin
      issue(delete_cmd(32'(cmd.table_num), cmd.key & desc_mask(model.table_desc[cmd.table_num])));
      if (running) begin
        deletes++;
      end
    end
  endtask

  task automatic top_up(int unsigned table_num, int unsigned target,
                        int unsigned most_refused = 16);
    chn_tb_cmd batch[$];
    int unsigned refused = 0;
    while (slots.count[table_num] < target && refused < most_refused) begin
      batch.delete();
      repeat (8) begin
        batch.push_back(insert_cmd(table_num, flows.random_flow()));
        issue(batch[$]);
      end
      settle();
      foreach (batch[index]) begin
        if (batch[index].status.code != ST_OK) begin
          refused++;
          take_back(batch[index]);
        end
      end
    end
    settle();
    check(slots.count[table_num] >= target, $sformatf(
          "table %0d holds %0d rules, %0d wanted", table_num, slots.count[table_num], target));
  endtask

  // A committed rule of the table that is neither the elephant's nor in avoid
  function key_t other_resident(int unsigned table_num, ref bit avoid[key_t], output bit found);
    key_t value;
    for (int attempt = 0; attempt < 16; attempt++) begin
      value = committed_resident(table_num, found);
      if (found && !avoid.exists(
              value
          ) && !(table_num == elephant_table && value == elephant_value)) begin
        return value;
      end
    end
    found = 1'b0;
    return '0;
  endfunction

  // ROUNDS UNDER THE ELEPHANT
  function bit in_elephant_bucket(key_t value);
    return slots.where[elephant_table].exists(value) && slots.where[elephant_table][value] >= 0 &&
        slots.bucket_of(slots.where[elephant_table][value]) == elephant_bucket;
  endfunction

  // Deletes each committed neighbour inside (or outside) the elephant's bucket and puts it
  // back at once with a new rule index.
  task automatic cycle_neighbours(bit in_bucket, ref chn_tb_cmd round_cmds[$]);
    chn_tb_cmd cmd;
    int position;
    foreach (neighbours[value]) begin
      position = model.committed[$].find_table(elephant_table, value);
      if (position < 0 || model.pending.find_table(
              elephant_table, value
          ) < 0 || in_elephant_bucket(
              value
          ) != in_bucket) begin
        continue;
      end
      cmd = delete_cmd(elephant_table, value);
      issue(cmd);
      round_cmds.push_back(cmd);
      cmd = insert_cmd(
          elephant_table,
          flow_of[elephant_table][value],
          1'b0,
          -1,
          (32'(model.committed[$].rules[position].rule_index) + 1) % (1 << RULE_INDEX_W)
      );
      issue(cmd);
      round_cmds.push_back(cmd);
      deletes++;
      inserts++;
      reinserts++;
    end
  endtask

  task automatic finish_round(ref chn_tb_cmd round_cmds[$]);
    chn_tb_cmd cmd;
    issue(command(OP_COMMIT));
    commits++;
    settle();
    foreach (round_cmds[index]) begin
      cmd = round_cmds[index];
      if (cmd.status.code == ST_OK && !cmd.status.overflow && slots.bucket_of(
              slots.slot_of(cmd.status)
          ) == elephant_bucket) begin
        bucket_statuses++;
        neighbours[cmd.key&desc_mask(model.table_desc[elephant_table])] = 1'b1;
      end
      if (cmd.opcode == OP_TABLE_INSERT) begin
        take_back(cmd);
      end
    end
    round_cmds.delete();
  endtask

  // The neighbours in the elephant's bucket are deleted and put back first. Their old slots
  // stay held until the commit, so the bucket is full and each of these inserts has to kick.
  // After the commit the neighbours that were kicked elsewhere are put back the same way, and
  // they refill the slots the commit freed in the elephant's bucket.
  task automatic churn(int unsigned rounds, int unsigned fresh);
    chn_tb_cmd round_cmds[$];
    chn_tb_cmd cmd;
    bit avoid[key_t];
    key_t value;
    bit found;
    for (int unsigned round = 0; round < rounds; round++) begin
      cycle_neighbours(1'b1, round_cmds);

      // Fresh rules, and as many committed ones taken out
      avoid = neighbours;
      repeat (fresh) begin
        cmd = insert_cmd(elephant_table, flows.random_flow());
        issue(cmd);
        round_cmds.push_back(cmd);
        inserts++;
        value = other_resident(elephant_table, avoid, found);
        if (found) begin
          cmd = delete_cmd(elephant_table, value);
          issue(cmd);
          round_cmds.push_back(cmd);
          avoid[value] = 1'b1;
          deletes++;
        end
      end
      finish_round(round_cmds);

      cycle_neighbours(1'b0, round_cmds);
      finish_round(round_cmds);
    end
  endtask

  // KICKS THROUGH THE ELEPHANT'S BUCKET
  // Both buckets of K are full and every rule in them is known, the elephant's among them, so
  // K's insert has to move one of them and its status names the rule. K is taken out, that rule
  // is deleted and put back (its held copy keeps its other bucket full, so it mostly returns to
  // the slot it left), and a bucket of K still short of a rule is refilled with fresh rules.
  // This repeats until a status shows that K took the elephant's slot, or the elephant's entry
  // was copied further along the path.
  int unsigned kick_attempts = 0;
  int unsigned kick_restores = 0;
  int unsigned kick_refills  = 0;

  // Fresh rules with no moves allowed until one lands in the bucket, the others taken out again
  task automatic refill(int unsigned table_num, int bucket);
    chn_tb_cmd batch[$];
    int unsigned tries = 0;
    int landed;
    set_kick_bound(0);
    while (slots.filled(
        table_num, bucket
    ) < SLOTS_PER_ROW && tries < 64 * env.rows_per_way) begin
      batch.delete();
      repeat (8) begin
        batch.push_back(insert_cmd(table_num, flows.random_flow()));
        issue(batch[$]);
        tries++;
      end
      settle();
      foreach (batch[index]) begin
        landed = -1;
        if (batch[index].status.code == ST_OK) begin
          landed = slots.bucket_of(slots.slot_of(batch[index].status));
        end
        if (batch[index].status.code inside {ST_OK, ST_SPILLED} && landed != bucket) begin
          issue(delete_cmd(table_num, batch[index].key & desc_mask(model.table_desc[table_num])));
        end
      end
      settle();
    end
    check(slots.filled(table_num, bucket) == SLOTS_PER_ROW, $sformatf(
          "bucket %0d of table %0d not refilled after %0d tries", bucket, table_num, tries));
    set_kick_bound(KICK_BOUND_RESET);
  endtask

  task automatic kick_elephant(flow_t key_flow, int pair[2], int unsigned most_attempts);
    chn_tb_cmd insert;
    chn_tb_cmd cmd;
    key_t victim;
    int victim_bucket;
    int position;
    int elephant_slot;
    while (elephant_moves == 0 && kick_attempts < most_attempts) begin
      // A path longer than one move can take a rule out of the other bucket for good
      foreach (pair[index]) begin
        if (slots.filled(elephant_table, pair[index]) < SLOTS_PER_ROW) begin
          refill(elephant_table, pair[index]);
          commit_now();
          commits++;
          kick_refills++;
        end
      end
      kick_attempts++;
      elephant_slot = slots.where[elephant_table][elephant_value];
      insert = insert_cmd(elephant_table, key_flow);
      issue(insert);
      inserts++;
      settle();
      if (insert.status.code != ST_OK) begin
        check(0, $sformatf(
              "K not placed with both its buckets full (%s)", code_name(insert.status.code)));
        return;
      end
      victim_bucket = slots.bucket_of(slots.slot_of(insert.status));
      check(victim_bucket inside {pair} && slots.last_moved, $sformatf(
            "K written to bucket %0d, not over a rule of its full buckets %0d and %0d",
            victim_bucket,
            pair[0],
            pair[1]
            ));
      if (!slots.last_moved) begin
        return;
      end
      victim = slots.last_victim;
      if (slots.slot_of(insert.status) == elephant_slot) begin
        check(elephant_moves != 0,
              "K took the elephant's slot and no copy of the elephant was written");
      end
      if (elephant_moves != 0) begin
        break;
      end

      // K out, and the moved rule back into the slot it left
      set_kick_bound(0);
      issue(delete_cmd(elephant_table, value_of(elephant_table, key_flow)));
      deletes++;
      position = model.pending.find_table(elephant_table, victim);
      if (position < 0 || !flow_of[elephant_table].exists(victim)) begin
        check(0, "the rule K moved is not a rule of the table");
        return;
      end
      cmd = delete_cmd(elephant_table, victim);
      issue(cmd);
      deletes++;
      issue(insert_cmd(
            elephant_table,
            flow_of[elephant_table][victim],
            1'b0,
            -1,
            (32'(model.pending.rules[position].rule_index) + 1) % (1 << RULE_INDEX_W)
            ));
      inserts++;
      reinserts++;
      issue(command(OP_COMMIT));
      commits++;
      settle();
      kick_restores++;
      set_kick_bound(KICK_BOUND_RESET);
    end
    $display(
        "elephant_kicks: K inserted %0d times into its full buckets before its path moved the elephant's rule, %0d moved rules put back, %0d buckets refilled (figure)",
        kick_attempts, kick_restores, kick_refills);
  endtask

  // COPY UNDER ITS OWN LOOKUP
  // A fresh rule X goes into two full buckets with a kick bound of one, and only one rule V of
  // those buckets has room in its other bucket. Every insert of X therefore spills or moves V.
  // V's headers run back to back, and its copy lands in its other bucket beside the rule in slot
  // 0 there. The copy carries both of V's generation bits, so the header hits it in the cycle it
  // lands, unlike a fresh entry.
  bit copy_watching = 1'b0;
  key_t copy_value;
  int copy_slot = -1;
  bit copy_met_header = 1'b0;
  longint unsigned collisions_start = 0;

  // Bucket of a masked value in one way, from the H3 columns of the table
  function int bucket_in_way(key_t value, int unsigned way);
    logic [7:0] row = '0;
    for (int unsigned bit_index = 0; bit_index < $clog2(env.rows_per_way); bit_index++) begin
      row[bit_index] = ^(value & chn_h3_pkg::H3_COLUMN[elephant_table][way][bit_index]);
    end
    return int'(way * env.rows_per_way) + int'(row);
  endfunction

  function int other_bucket(key_t value, int bucket);
    return bucket_in_way(value, bucket < int'(env.rows_per_way) ? 1 : 0);
  endfunction

  function bit bucket_full(int bucket);
    return slots.filled(elephant_table, bucket) == SLOTS_PER_ROW;
  endfunction

  task copy_watch();
    chn_acl_pkg::chn_tbl_wr_t write;
    while (copy_watching) begin
      @(negedge env.vif.clk);
      write = chn_tb_top.u_dut.eng_tbl_wr;
      if (write.en === 1'b1 && !write.sync && write.entry_en &&
          32'(write.table_id) == elephant_table && write.entry.key == copy_value) begin
        copy_slot = int'(write.slot);
        @(negedge env.vif.clk);
        copy_met_header = chn_tb_top.u_dut.hash_tbl_meta_s19.valid === 1'b1 &&
            chn_tb_top.u_dut.hash_tbl_row_s19[elephant_table][write.way] == write.row;
      end
    end
  endtask

  task automatic copy_under_lookup(int pair[2]);
    key_t sources[int];  // full bucket to its one rule with room in the other way
    bit closed[int];  // full buckets with no rule that has room in the other way
    key_t residents[$];
    key_t movable;
    int unsigned room;
    bit model_agrees = 1'b1;
    flow_t key_flow;
    key_t value;
    key_t victim;
    int buckets[2];
    bit found = 1'b0;
    bit moved = 1'b0;
    chn_tb_cmd insert;
    int unsigned attempts = 0;

    // Candidate buckets, from the slot map, which is exact while no rule of the table has moved
    for (int bucket = 0; bucket < int'(WAYS * env.rows_per_way); bucket++) begin
      if (!bucket_full(bucket) || bucket inside {pair}) begin
        continue;
      end
      residents.delete();
      slots.residents(elephant_table, bucket, residents);
      room = 0;
      foreach (residents[index]) begin
        if (bucket_in_way(residents[index], bucket / int'(env.rows_per_way)) != bucket) begin
          model_agrees = 1'b0;
        end
        if (!bucket_full(other_bucket(residents[index], bucket))) begin
          room++;
          movable = residents[index];
        end
      end
      if (room == 0) begin
        closed[bucket] = 1'b1;
      end else if (room == 1 && movable != elephant_value &&
                   flow_of[elephant_table].exists(movable) &&
                   slots.at[elephant_table].exists(other_bucket(movable, bucket) * SLOTS_PER_ROW)) begin
        sources[bucket] = movable;
      end
    end
    check(model_agrees, "a rule's status names a bucket that its hash does not give");

    // X with one bucket of each kind
    for (int unsigned tries = 0; tries < 4096 && !found; tries++) begin
      key_flow = flows.random_flow();
      value = value_of(elephant_table, key_flow);
      buckets = '{bucket_in_way(value, 0), bucket_in_way(value, 1)};
      foreach (buckets[index]) begin
        if (!found && sources.exists(buckets[index]) && closed.exists(buckets[1-index])) begin
          victim = sources[buckets[index]];
          found = 1'b1;
        end
      end
    end
    check(found, $sformatf("no fresh rule with buckets in %0d sources and %0d closed buckets",
                           sources.size(), closed.size()));
    if (!found) begin
      return;
    end

    directed_traffic('{flow_of[elephant_table][victim]}, '{"copy"});
    set_kick_bound(1);
    copy_value = victim;
    copy_watching = 1'b1;
    fork
      copy_watch();
    join_none
    while (!moved && attempts < 64) begin
      attempts++;
      insert = insert_cmd(elephant_table, key_flow);
      issue(insert);
      settle();
      moved = insert.status.code == ST_OK;
      take_back(insert);
    end
    stop_traffic();
    drain();
    copy_watching = 1'b0;
    set_kick_bound(KICK_BOUND_RESET);
    commit_now();
    $display(
        "elephant_kicks: insert %0d of X moved V, V's copy landed in slot %0d of bucket %0d, read by a header of V in that cycle %0d (figure)",
        attempts, copy_slot, other_bucket(victim, slots.bucket_of(slots.slot_of(insert.status))),
        copy_met_header);
    check(moved && slots.last_moved && slots.last_victim == victim, $sformatf(
          "X did not move V in %0d inserts (%s)", attempts, code_name(insert.status.code)));
    check(copy_met_header && copy_slot > 0, $sformatf(
          "V's copy in slot %0d was not read by a header of V in the cycle it landed", copy_slot));
  endtask

  // COLLISION CHECK
  function void check_collisions();
    longint unsigned collisions;
    collisions = chn_tb_top.u_dut.u_write_forward_checker.lookup_collisions - collisions_start;
    $display("elephant_kicks: %0d lookup reads met an engine write of the same row (figure)",
             collisions);
    check(row_writes + sync_row_writes != 0, "no engine write met a row the elephant reads");
    check(collisions != 0, "no lookup read met an engine write of the same row");
  endfunction

  // ELEPHANT FLOW THROUGH KICK PATHS
  task automatic elephant_kicks();
    int unsigned load = 92;
    int unsigned rounds = 24;
    int unsigned fresh = 3;
    int unsigned most_attempts = 96;
    chn_tb_cmd backup;
    flow_t key_flow;
    int pair[2];
    bit ready;
    key_t residents[$];
    int position;
    int unsigned accepted_start;
    int unsigned accepted_ready;
    int unsigned headers;
    int unsigned first_victims_start;
    void'($value$plusargs("LOAD=%d", load));
    void'($value$plusargs("ROUNDS=%d", rounds));
    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    cpu.wait_init();
    fork
      write_monitor();
    join_none
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      issue(command(OP_SET_TUPLE, table_num, '0, flows.wide_desc()));
    end
    settle();

    // A key K with both buckets full of known rules, the elephant one of them
    learn_pair(elephant_table, key_flow, pair, ready);
    if (!ready) begin
      quiesce();
      return;
    end
    position = -1;
    foreach (pair[bucket]) begin
      residents.delete();
      slots.residents(elephant_table, pair[bucket], residents);
      foreach (residents[index]) begin
        if (position < 0) begin
          position = model.pending.find_table(elephant_table, residents[index]);
          if (32'(model.pending.rules[position].rule_priority) <= BACKUP_PRIORITY ||
              32'(model.pending.rules[position].rule_index) == BACKUP_INDEX) begin
            position = -1;
          end else begin
            elephant_bucket = pair[bucket];
          end
        end
      end
    end
    check(position >= 0, "no rule of K's buckets can be the elephant");
    if (position < 0) begin
      quiesce();
      return;
    end
    elephant_value = model.pending.rules[position].value;
    elephant = flow_of[elephant_table][elephant_value];
    elephant_index = 32'(model.pending.rules[position].rule_index);
    elephant_content = {
      elephant_value, 16'(model.pending.rules[position].rule_priority), 14'(elephant_index)
    };
    elephant_buckets[elephant_table][elephant_bucket] = 1'b1;

    // Lower-priority rule for the same key in a second table
    backup = insert_cmd(1, elephant, 1'b0, BACKUP_PRIORITY, BACKUP_INDEX);
    issue(backup);
    settle();
    expect_code(backup, ST_OK);
    note_bucket(1, backup);

    // Near the limit with no moves, so both of K's buckets keep their known rules, and the other
    // tables half full
    set_kick_bound(0);
    top_up(elephant_table, capacity() * load / 100, 8 * capacity());
    set_kick_bound(KICK_BOUND_RESET);
    for (int unsigned table_num = 1; table_num < env.num_tables; table_num++) begin
      top_up(table_num, capacity() / 2);
    end
    commit_now();
    $display(
        "elephant_kicks: table %0d holds %0d of %0d rules, K's buckets %0d and %0d full, the elephant's rule (index %0d) in bucket %0d (way %0d, row %0d)",
        elephant_table, slots.count[elephant_table], capacity(), pair[0], pair[1], elephant_index,
        elephant_bucket, elephant_bucket / int'(env.rows_per_way),
        elephant_bucket % int'(env.rows_per_way));

    copy_under_lookup(pair);

    // Elephant with the sink always ready: K until its path moves the elephant, then the
    // neighbours of the elephant's new bucket are churned; then with the sink stalled at random
    collisions_start = chn_tb_top.u_dut.u_write_forward_checker.lookup_collisions;
    first_victims_start = slots.first_victims;
    accepted_start = env.source.accepted;
    directed_traffic('{elephant}, '{"elephant"});
    running = 1'b1;
    kick_elephant(key_flow, pair, most_attempts);
    if (elephant_written >= 0) begin
      elephant_bucket = elephant_written;
    end
    residents.delete();
    slots.residents(elephant_table, elephant_bucket, residents);
    foreach (residents[index]) begin
      if (residents[index] != elephant_value) begin
        neighbours[residents[index]] = 1'b1;
      end
    end
    churn(rounds / 2, fresh);
    accepted_ready = env.source.accepted - accepted_start;
    env.sink.stall_permille = 300;
    churn(rounds - rounds / 2, fresh);
    running = 1'b0;
    stop_traffic();
    env.sink.stall_permille = 0;
    drain();
    headers = env.source.accepted - accepted_start;

    $display(
        "elephant_kicks: %0d elephant headers (%0d with the sink ready), %0d hit the elephant's rule, %0d mismatches (figure)",
        headers, accepted_ready, tally("elephant", int'(elephant_index)), headers - tally_total(
        "elephant"));
    $display(
        "elephant_kicks: %0d rounds, %0d inserts (%0d rules put back), %0d deletes, %0d commits, %0d statuses in the elephant's bucket, %0d inserts with a first victim (figure)",
        rounds, inserts, reinserts, deletes, commits, bucket_statuses,
        slots.first_victims - first_victims_start);
    $display(
        "elephant_kicks: %0d entry writes, %0d cuckoo moves, %0d of the elephant's rule, %0d writes and %0d sync writes to its rows while it ran (figure)",
        entry_writes, moves, elephant_moves, row_writes, sync_row_writes);
    check(headers != 0 && tally("elephant", int'(elephant_index)) == headers, $sformatf(
          "%0d of %0d elephant headers hit the elephant's rule",
          tally(
              "elephant", int'(elephant_index)
          ),
          headers
          ));
    check(elephant_moves != 0, "no kick path moved the elephant's rule");
    check(bucket_statuses != 0, "no command wrote the elephant's bucket");
    check_collisions();

    // Every rule of the table after the moves
    sweep_and_check(elephant_table, "sweep");
    quiesce();
  endtask
endclass
