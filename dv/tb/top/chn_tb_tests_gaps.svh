// EXACT-EPOCH SCOREBOARD
// A commit flips G between two header acceptances, so the generation bits of the results in
// header order step once per commit. The scoreboard follows the steps and checks each result
// against the one epoch they give, then checks that every step lies inside the window that the
// ports allow for its commit.
class chn_tb_gap_scoreboard extends chn_tb_fast_scoreboard;
  // Two flips are at least the drain of 21 cycles and the sync apart, so headers accepted closer
  // together than this see every flip as a change of the generation bit.
  localparam longint unsigned FLIP_SPACING = 22;

  bit exact = 1'b0;
  int unsigned exact_epoch = 0;
  longint unsigned push_cycle[$];  // CMD_PUSH handshake of commit k at index k - 1

  // PER-HEADER RECORDS
  longint unsigned accept_log[$];
  longint unsigned valid_log[$];
  longint unsigned taken_log[$];
  longint stall_log[$];
  int unsigned epoch_log[$];

  // FIGURES
  int unsigned differs_previous = 0;  // result of the epoch before would differ
  int unsigned differs_same_parity = 0;  // another epoch of the range with the same parity would differ

  function new(virtual chn_tb_if vif, chn_tb_ref_model model,
               mailbox #(chn_tb_header) accepted_box, mailbox #(chn_tb_result_item) result_box);
    super.new(vif, model, accepted_box, result_box);
  endfunction

  task run();
    chn_tb_header header;
    chn_tb_result_item item;
    forever begin
      result_box.get(item);
      if (accepted_box.try_get(header) == 0) begin
        chn_tb_report::error($sformatf("result %016h taken in cycle %0d with no header outstanding",
                                       item.data, item.taken_cycle));
        continue;
      end
      check_latency(header, item);
      accept_log.push_back(header.accept_cycle);
      valid_log.push_back(item.first_valid_cycle);
      taken_log.push_back(item.taken_cycle);
      stall_log.push_back(item.last_stall_cycle);
      if (exact) begin
        check_exact(header, item);
      end else begin
        while (model.resolved_commits() < header.epoch_high) begin
          @(posedge vif.clk);
        end
        check_fast(header, item);
        epoch_log.push_back(last_epoch);
      end
      checked++;
    end
  endtask

  static function bit same_match(result_t a, result_t b);
    a.generation = 1'b0;
    b.generation = 1'b0;
    return a == b;
  endfunction

  function void window_error(chn_tb_header header, int unsigned epoch, string why);
    chn_tb_report::error($sformatf("header %0d (%s) accepted in cycle %0d, epochs %0d..%0d: epoch %0d %s",
                                   header.serial, header.kind, header.accept_cycle,
                                   header.epoch_low, header.epoch_high, epoch, why));
  endfunction

  task check_exact(chn_tb_header header, chn_tb_result_item item);
    result_t seen = item.data;
    result_t want;
    result_t other;
    int unsigned epoch = exact_epoch + 32'(seen.generation != exact_epoch[0]);
    string options = "";

    // Two flips between neighbours would leave the generation bit unchanged
    if (accept_log.size() > 1 &&
        header.accept_cycle - accept_log[accept_log.size()-2] >= FLIP_SPACING &&
        header.epoch_high >= exact_epoch + 2) begin
      window_error(header, epoch, $sformatf("follows a gap of %0d cycles with %0d commits open",
                                            header.accept_cycle - accept_log[accept_log.size()-2],
                                            header.epoch_high - exact_epoch));
    end

    // Port window of the step
    while (push_cycle.size() < epoch && epoch <= header.epoch_high) begin
      @(posedge vif.clk);
    end
    if (epoch > header.epoch_high) begin
      window_error(header, epoch, "seen before its commit was pushed");
    end else if (epoch != 0 && push_cycle[epoch-1] >= header.accept_cycle) begin
      window_error(header, epoch, $sformatf("seen by a header accepted before the CMD_PUSH handshake of cycle %0d",
                                            push_cycle[epoch-1]));
    end
    if (epoch < header.epoch_low) begin
      window_error(header, epoch, $sformatf("seen after the status of commit %0d was read",
                                            header.epoch_low));
    end
    if (epoch > header.epoch_high) begin
      exact_epoch = epoch;
      epoch_log.push_back(epoch);
      return;
    end

    while (model.resolved_commits() < epoch) begin
      @(posedge vif.clk);
    end
    want = expected_fast(epoch, header.key, header.exc_class, header.exc_action);
    if (checked % 256 == 0) begin
      other = model.expected(epoch, header.key, header.exc_class, header.exc_action);
      cross_checks++;
      if (other != want) begin
        chn_tb_report::error($sformatf("indexed lookup %s differs from the linear lookup %s",
                                       result_text(want), result_text(other)));
      end
    end

    // Results that only this epoch gives
    if (epoch != 0) begin
      other = expected_fast(epoch - 1, header.key, header.exc_class, header.exc_action);
      if (!same_match(other, want)) begin
        differs_previous++;
      end
    end
    for (int unsigned candidate = header.epoch_low; candidate <= header.epoch_high &&
         candidate <= model.resolved_commits(); candidate++) begin
      if (candidate != epoch && candidate[0] == epoch[0]) begin
        other = expected_fast(candidate, header.key, header.exc_class, header.exc_action);
        if (other != want) begin
          differs_same_parity++;
          break;
        end
      end
    end

    if (want != seen) begin
      if (epoch != 0) begin
        options = $sformatf("\n    epoch %0d: %s", epoch - 1, result_text(
                            expected_fast(epoch - 1, header.key, header.exc_class, header.exc_action)));
      end
      chn_tb_report::error($sformatf("header %0d (%s) accepted in cycle %0d, epochs %0d..%0d, exact epoch %0d, class %0d, key %077h\n    seen:     %s\n    expected: %s%s",
                                     header.serial, header.kind, header.accept_cycle,
                                     header.epoch_low, header.epoch_high, epoch,
                                     header.exc_class, header.key, result_text(seen),
                                     result_text(want), options));
    end

    exact_epoch = epoch;
    epoch_log.push_back(epoch);
    last_epoch = (epoch == 0) ? 0 : epoch - 1;
    release_indexes();
    if (seen.hit) begin
      hits++;
    end
    if (seen.exc_class != 0) begin
      exceptions++;
    end
    generation_count[seen.generation]++;
    if (seen.generation != last_generation) begin
      vif.generation_switch_count++;
    end
    last_generation = seen.generation;
    if (header.epoch_high != header.epoch_low) begin
      open_ranges++;
    end
  endtask
endclass

class chn_tb_gaps_test extends chn_tb_toggle_test;
  localparam int unsigned MOST_AHEAD = CREDIT_LIMIT - 1;
  localparam int unsigned BURST = 40;
  localparam int unsigned STATE_CHECKED_PERCENT = 98;  // STATE reads of commit_exact with headers around them

  chn_tb_gap_scoreboard gap;
  int unsigned since_commit = 0;  // commands pushed since the last commit
  int unsigned empty_commits = 0;

  // FLAG RULE
  int unsigned flag_table;
  bit flag_held = 1'b0;
  bit flag_in_table;
  key_t flag_key;
  desc_t flag_desc;
  int unsigned flag_index = 0;

  // STATE READS
  typedef struct {
    longint unsigned address_cycle;
    longint unsigned data_cycle;
    bit generation;
  } state_read_t;
  state_read_t state_reads[$];
  bit polling = 1'b0;
  bit streaming_pool = 1'b0;

  function new(chn_tb_env env);
    super.new(env);
  endfunction

  task run(string name);
    if (!(name inside {"commit_exact", "sink_stall_bound"})) begin
      super.run(name);
      return;
    end
    env.test_name = name;
    gap = new(env.vif, model, env.source.accepted_box, env.sink.result_box);
    fast = gap;
    env.scoreboard = gap;
    env.reset();
    fork
      env.source.run();
      env.sink.run();
      gap.run();
      env.watchdog();
    join_none
    if (name == "commit_exact") begin
      commit_exact();
    end else begin
      sink_stall_bound();
    end
    env.finish();
  endtask

  // ---------------------------------------------------------------------------
  // COMMIT EXACT
  // ---------------------------------------------------------------------------
  task automatic push_commit();
    empty_commits += 32'(since_commit == 0);
    since_commit = 0;
    cpu.push(command(OP_COMMIT));
    gap.push_cycle.push_back(cpu.write_handshake_cycle);
  endtask

  // Rules of the pool keys below the flag's priority
  function int unsigned capped_priority();
    int unsigned value = stimulus.random_priority();
    return (value == 'hFFFF) ? 'hFFFE : value;
  endfunction

  task automatic random_change();
    int unsigned overflow_rules = 0;
    desc_t exact_desc = make_desc(128, 128, 16, 16, 8, 2, 10);
    since_commit++;
    foreach (model.pending.rules[index]) begin
      overflow_rules += 32'(model.pending.rules[index].overflow);
    end
    case ($urandom_range(0, 4))
      0: begin
        if (overflow_rules < env.overflow_entries - 16) begin
          push(OP_OVF_INSERT, 0, pool_key(), exact_desc, capped_priority(),
               stimulus.random_rule_index());
        end else begin
          random_delete(1'b1);
        end
      end
      1: random_delete(1'b1);
      2: random_delete(1'b0);
      default: begin
        push(OP_TABLE_INSERT, $urandom_range(0, flag_table - 1), pool_key(), '0, capped_priority(),
             stimulus.random_rule_index());
      end
    endcase
  endtask

  // The flag is a broad rule at the top priority with a new rule index in every swap, so the
  // headers that it covers before or after a swap tell the two epochs apart.
  task automatic swap_flag();
    if (flag_held) begin
      if (flag_in_table) begin
        push(OP_TABLE_DELETE, flag_table, flag_key);
      end else begin
        push(OP_OVF_DELETE, 0, flag_key, flag_desc);
      end
      since_commit++;
    end
    flag_held = $urandom_range(0, 4) != 0;
    if (!flag_held) begin
      return;
    end
    flag_in_table = $urandom_range(0, 1) == 0;
    flag_key = pool_key();
    flag_index = (flag_index + $urandom_range(1, 100)) % (1 << RULE_INDEX_W);
    if (flag_in_table) begin
      push(OP_TABLE_INSERT, flag_table, flag_key, '0, 'hFFFF, flag_index);
    end else begin
      flag_desc = make_desc($urandom_range(1, 2), $urandom_range(0, 1));
      push(OP_OVF_INSERT, 0, flag_key, flag_desc, 'hFFFF, flag_index);
    end
    since_commit++;
  endtask

  task automatic poll_state();
    logic [CSR_DATA_W-1:0] state;
    logic [1:0] resp;
    state_read_t read;
    while (polling) begin
      cpu.read(REG_STATE, state, resp);
      require(resp == RESP_OKAY, $sformatf("commit_exact: STATE read answered %0d", resp));
      read.address_cycle = cpu.read_address_cycle;
      read.data_cycle = cpu.read_data_cycle;
      read.generation = state[STATE_GENERATION];
      state_reads.push_back(read);
      env.wait_cycles($urandom_range(1, 4));
    end
  endtask

  task automatic feed_pool();
    while (streaming_pool) begin
      while (env.source.queued - env.source.accepted < 16) begin
        send(mixed_header());
      end
      @(posedge env.vif.clk);
    end
  endtask

  // Epoch of the last header accepted before cycle, or of the first accepted after it
  function int epoch_before(longint unsigned cycle);
    int found = -1;
    foreach (gap.accept_log[index]) begin
      if (gap.accept_log[index] >= cycle) begin
        break;
      end
      found = int'(gap.epoch_log[index]);
    end
    return found;
  endfunction

  function int epoch_after(longint unsigned cycle);
    foreach (gap.accept_log[index]) begin
      if (gap.accept_log[index] > cycle) begin
        return int'(gap.epoch_log[index]);
      end
    end
    return -1;
  endfunction

  // A STATE read samples G in some cycle from its address handshake to its data, so G must be
  // the parity of an epoch from the last header before that span to the first header after it.
  // A read with no header on one side cannot be checked.
  function void check_state_reads(ref int unsigned checked, ref int unsigned pinned);
    int low;
    int high;
    bit found;
    checked = 0;
    pinned = 0;
    foreach (state_reads[index]) begin
      low = epoch_before(state_reads[index].address_cycle);
      high = epoch_after(state_reads[index].data_cycle);
      if (low < 0 || high < 0) begin
        continue;
      end
      checked++;
      found = 1'b0;
      for (int epoch = low; epoch <= high; epoch++) begin
        found |= (epoch[0] == state_reads[index].generation);
      end
      if (low == high) begin
        pinned++;
      end
      if (!found) begin
        chn_tb_report::error($sformatf("STATE read in cycles %0d..%0d gives G=%0d, headers around it have epochs %0d..%0d",
                                       state_reads[index].address_cycle,
                                       state_reads[index].data_cycle,
                                       state_reads[index].generation, low, high));
      end
    end
  endfunction

  task automatic commit_exact();
    int unsigned rounds = 60;
    int unsigned back_to_back = 0;
    int unsigned behind = 0;
    int unsigned checked_reads;
    int unsigned pinned_reads;
    int unsigned flip_delay_min = '1;
    int unsigned flip_delay_max = 0;
    int unsigned delay;
    int unsigned first;
    logic [CSR_DATA_W-1:0] state;

    env.source.gap_permille = 30;
    env.sink.stall_permille = 20;
    cpu.wait_init();
    fill_pool(12);
    random_tuples();
    flag_table = env.num_tables - 1;
    push(OP_SET_TUPLE, flag_table, '0, make_desc(1, 1));
    for (int unsigned table_num = 0; table_num < flag_table; table_num++) begin
      repeat (2) begin
        push(OP_TABLE_INSERT, table_num, pool_key(), '0, capped_priority(),
             stimulus.random_rule_index());
      end
    end
    repeat (8) begin
      random_change();
    end
    swap_flag();
    cpu.sync();
    gap.exact = 1'b1;
    push_commit();
    cpu.sync();

    streaming_pool = 1'b1;
    polling = 1'b1;
    fork
      feed_pool();
      poll_state();
    join_none
    env.wait_cycles(100);

    // Rounds of changes and commits at random offsets in the header stream
    for (int unsigned round = 0; round < rounds; round++) begin
      if ($urandom_range(0, 4) != 0) begin
        swap_flag();
        repeat ($urandom_range(0, 4)) begin
          random_change();
        end
      end
      env.wait_cycles($urandom_range(0, 40));
      push_commit();
      case ($urandom_range(0, 3))
        0: begin
          repeat ($urandom_range(1, 2)) begin
            push_commit();
          end
          back_to_back++;
        end
        1: begin
          swap_flag();
          push_commit();
          back_to_back++;
        end
        2: begin
          swap_flag();
          repeat ($urandom_range(0, 3)) begin
            random_change();
          end
          behind++;
        end
        default: ;
      endcase
      if ($urandom_range(0, 2) == 0) begin
        cpu.sync();
      end
      env.wait_cycles($urandom_range(0, 150));
    end
    cpu.sync();
    env.wait_cycles(200);
    streaming_pool = 1'b0;
    polling = 1'b0;
    env.quiesce();

    // Whole-run checks
    cpu.read_reg(REG_STATE, state);
    require(state[STATE_GENERATION] == env.epochs.done[0],
            $sformatf("commit_exact: G=%0d after %0d commits", state[STATE_GENERATION],
                      env.epochs.done));
    require(gap.exact_epoch == env.epochs.done,
            $sformatf("commit_exact: the results step through %0d epochs for %0d commits",
                      gap.exact_epoch, env.epochs.done));
    check_state_reads(checked_reads, pinned_reads);
    require(checked_reads * 100 >= state_reads.size() * STATE_CHECKED_PERCENT && checked_reads != 0,
            $sformatf("commit_exact: %0d of %0d STATE reads had headers on both sides, fewer than %0d%%",
                      checked_reads, state_reads.size(), STATE_CHECKED_PERCENT));
    first = 0;
    foreach (gap.epoch_log[index]) begin
      if (index != 0 && gap.epoch_log[index] != gap.epoch_log[index-1]) begin
        delay = 32'(gap.accept_log[index] - gap.push_cycle[gap.epoch_log[index]-1]);
        flip_delay_min = (delay < flip_delay_min) ? delay : flip_delay_min;
        flip_delay_max = (delay > flip_delay_max) ? delay : flip_delay_max;
        first++;
      end
    end
    require(gap.differs_previous * 5 >= gap.checked,
            $sformatf("commit_exact: only %0d of %0d results tell their epoch from the one before",
                      gap.differs_previous, gap.checked));
    require(back_to_back != 0 && behind != 0, "commit_exact: a round shape never ran");
    $display("commit_exact: %0d commits (%0d rounds with back-to-back commits, %0d with commands behind the commit, %0d commits with nothing pending), %0d results checked",
             env.epochs.done, back_to_back, behind, empty_commits, gap.checked);
    $display("commit_exact: %0d results differ from the epoch before, %0d from another epoch of the same generation in their port range",
             gap.differs_previous, gap.differs_same_parity);
    $display("commit_exact: %0d flips seen in the results, first new-generation header %0d to %0d cycles after the CMD_PUSH handshake (figure)",
             first, flip_delay_min, flip_delay_max);
    $display("commit_exact: %0d STATE reads, %0d of them checked against the headers around them, %0d with no flip in their span",
             state_reads.size(), checked_reads, pinned_reads);
  endtask

  // ---------------------------------------------------------------------------
  // SINK STALL BOUND
  // ---------------------------------------------------------------------------
  // Offers count headers from the pool at the next clock edge, and releases the sink at the same
  // edge when free_sink is set.
  task automatic offer(int unsigned count, bit free_sink);
    chn_tb_header header;
    @(negedge env.vif.clk);
    for (int unsigned index = 0; index < count; index++) begin
      header = pool[$urandom_range(0, pool.size() - 1)].copy();
      header.kind = "pool";
      send(header);
    end
    if (free_sink) begin
      env.sink.stall_permille = 0;
    end
  endtask

  task automatic stall_sink();
    @(negedge env.vif.clk);
    env.sink.stall_permille = 1000;
    env.wait_cycles(2);
  endtask

  task automatic wait_drained();
    env.wait_source_idle();
    while (env.sink.taken != env.source.accepted) begin
      @(posedge env.vif.clk);
    end
  endtask

  // One stall: ahead headers accepted behind a stalled sink, then a burst offered at the edge
  // that releases the sink, wait cycles after the last of them was accepted.
  task automatic stall_round(int unsigned ahead, int unsigned wait_after, int unsigned burst,
                             ref int unsigned first_serial[$]);
    wait_drained();
    stall_sink();
    offer(ahead, 1'b0);
    env.wait_source_idle();
    env.wait_cycles(wait_after);
    first_serial.push_back(env.source.queued);
    offer(burst, 1'b1);
    wait_drained();
  endtask

  task automatic sink_stall_bound();
    int unsigned first_serial[$];
    int unsigned full_serial[$];
    int unsigned ready_hist[int unsigned];
    int unsigned all_hist[int unsigned];
    int unsigned latency;
    int unsigned ahead;
    int unsigned most_seen = 0;
    int unsigned at_most_ahead = 0;
    int unsigned max_at_most_ahead = 0;
    int unsigned max_ready = 0;
    int unsigned slower_than_queue = 0;
    longint unsigned queue_valid;
    int unsigned oldest;
    string line;

    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    env.sink.long_stall_ppm = 0;
    cpu.wait_init();
    fill_pool(32);
    random_tuples();
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      repeat (3) begin
        random_table_insert(table_num);
      end
    end
    repeat (8) begin
      random_overflow_insert();
    end
    commit();

    // The most results ahead, at every release phase from a full queue to a full pipeline
    for (int unsigned wait_after = 0; wait_after <= PIPELINE_DEPTH + 8; wait_after++) begin
      stall_round(MOST_AHEAD, wait_after, BURST, full_serial);
    end
    foreach (full_serial[index]) begin
      first_serial.push_back(full_serial[index]);
    end

    // Fewer results ahead
    for (int unsigned count = 1; count < MOST_AHEAD; count += 3) begin
      stall_round(count, $urandom_range(0, PIPELINE_DEPTH + 4), BURST, first_serial);
    end

    // Source held valid through stalls of every length up to past the credit limit
    for (int unsigned length = 1; length <= CREDIT_LIMIT + 12; length++) begin
      wait_drained();
      offer(BURST, 1'b0);
      env.wait_cycles($urandom_range(0, 8));
      stall_sink();
      env.wait_cycles(length);
      @(negedge env.vif.clk);
      env.sink.stall_permille = 0;
      wait_drained();
    end

    // Single-cycle stalls in a stream
    offer(3000, 1'b0);
    env.sink.stall_permille = 150;
    env.wait_source_idle();
    env.sink.stall_permille = 0;
    env.quiesce();

    // Results ahead of each header when it was accepted, latencies, histograms
    oldest = 0;
    foreach (gap.accept_log[index]) begin
      while (oldest < index && gap.taken_log[oldest] < gap.accept_log[index]) begin
        oldest++;
      end
      ahead = index - oldest;
      latency = 32'(gap.valid_log[index] - gap.accept_log[index]);
      most_seen = (ahead > most_seen) ? ahead : most_seen;
      all_hist[latency]++;
      if (ahead > MOST_AHEAD) begin
        chn_tb_report::error($sformatf("header %0d accepted in cycle %0d with %0d results ahead, credit limit %0d",
                                       index, gap.accept_log[index], ahead, CREDIT_LIMIT));
      end
      queue_valid = gap.accept_log[index] + 64'(PIPELINE_DEPTH);
      if (index != 0 && gap.taken_log[index-1] + 1 > queue_valid) begin
        queue_valid = gap.taken_log[index-1] + 1;
      end
      if (gap.valid_log[index] > queue_valid) begin
        slower_than_queue++;
      end
      if (gap.stall_log[index] >= longint'(gap.accept_log[index])) begin
        continue;
      end
      ready_hist[latency]++;
      max_ready = (latency > max_ready) ? latency : max_ready;
      if (latency > SPEC_LATENCY_BOUND) begin
        chn_tb_report::error($sformatf("header %0d accepted in cycle %0d: latency %0d with the sink ready, bound %0d",
                                       index, gap.accept_log[index], latency, SPEC_LATENCY_BOUND));
      end
      if (ahead == MOST_AHEAD) begin
        at_most_ahead++;
        max_at_most_ahead = (latency > max_at_most_ahead) ? latency : max_at_most_ahead;
      end
    end

    // Every release of a full credit count must put a header with the sink ready behind it
    foreach (full_serial[index]) begin
      oldest = full_serial[index];
      require(gap.stall_log[oldest] < longint'(gap.accept_log[oldest]),
              $sformatf("sink_stall_bound: release %0d, header %0d saw a stall in its life", index,
                        oldest));
    end
    require(at_most_ahead >= full_serial.size(),
            $sformatf("sink_stall_bound: %0d headers with the sink ready and %0d results ahead, %0d releases",
                      at_most_ahead, MOST_AHEAD, full_serial.size()));
    require(max_ready >= PIPELINE_DEPTH, "sink_stall_bound: no header had the sink ready");

    line = "";
    foreach (ready_hist[value]) begin
      line = {line, $sformatf(" %0d:%0d", value, ready_hist[value])};
    end
    $display("sink_stall_bound: latency histogram with the sink ready (cycles:headers)%s (figure)",
             line);
    line = "";
    foreach (all_hist[value]) begin
      line = {line, $sformatf(" %0d:%0d", value, all_hist[value])};
    end
    $display("sink_stall_bound: latency histogram of every header (cycles:headers)%s", line);
    $display("sink_stall_bound: %0d headers with %0d results ahead and the sink ready, highest latency %0d, bound %0d (figure)",
             at_most_ahead, MOST_AHEAD, max_at_most_ahead, SPEC_LATENCY_BOUND);
    $display("sink_stall_bound: most results ahead of a header %0d, %0d results later than an in-order queue without bubbles",
             most_seen, slower_than_queue);
  endtask
endclass
