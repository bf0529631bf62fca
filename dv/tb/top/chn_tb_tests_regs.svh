// COUNTING SCOREBOARD
// Each result is counted with the word expected for the epoch the scoreboard matched, so the
// counter model takes nothing from the design.
class chn_tb_count_scoreboard extends chn_tb_fast_scoreboard;
  function new(virtual chn_tb_if vif, chn_tb_ref_model model, mailbox#(chn_tb_header) accepted_box,
               mailbox#(chn_tb_result_item) result_box);
    super.new(vif, model, accepted_box, result_box);
  endfunction

  // Indexed scoreboard loop, every checked result counted
  task run();
    chn_tb_header header;
    chn_tb_result_item item;
    forever begin
      result_box.get(item);
      if (accepted_box.try_get(header) == 0) begin
        chn_tb_report::error($sformatf(
                             "result %016h taken in cycle %0d with no header outstanding",
                             item.data,
                             item.taken_cycle
                             ));
        continue;
      end
      check_latency(header, item);
      while (model.resolved_commits() < header.epoch_high) begin
        @(posedge vif.clk);
      end
      check_fast(header, item);
      model.count_result(item.taken_cycle, expected_fast(
                         last_epoch, header.key, header.exc_class, header.exc_action));
      checked++;
    end
  endtask
endclass

// COUNTER DEPOSITS
// A count near a carry is written straight into a counter's two halves, whose names come from
// the register declarations of the counter unit, and into the CSR checker's model of the same
// counter. No event may be in flight. These are the counter words that exist at every size.
`define CHN_TB_COUNT_DEPOSIT(word) \
  begin \
    chn_tb_top.u_dut.u_csr.u_counters.g_count[word].g_built.low_q <= value[COUNT_HALF_W-1:0]; \
    chn_tb_top.u_dut.u_csr.u_counters.g_count[word].g_built.high_q <= \
        value[COUNT_BITS-1:COUNT_HALF_W]; \
    chn_tb_top.u_dut.u_csr.u_counters.g_count[word].g_built.carry_q <= 1'b0; \
  end

class chn_tb_regs_test extends chn_tb_exc_test;
  localparam int unsigned COUNT_BITS = 48;
  localparam int unsigned COUNT_HALF_W = COUNT_BITS / 2;
  localparam longint unsigned COUNT_MASK = (64'd1 << COUNT_BITS) - 1;

  chn_tb_count_scoreboard counted;

  typedef struct {
    int unsigned word;
    longint unsigned cycle;  // read address handshake
    logic [CSR_DATA_W-1:0] low;
    logic [CSR_DATA_W-1:0] high;
    bit high_read;
    longint unsigned high_cycle;  // handshake of the COUNT_HI read
  } counter_read_t;

  // PORT MONITOR STATE
  bit watch_release = 1'b0;
  longint unsigned release_cycle;  // first clock edge with rst_n high after a reset
  longint first_tready_cycle = -1;
  bit first_tready_offered;
  longint first_irq_cycle = -1;
  bit irq_low_window = 1'b0;  // IRQ_ENABLE is zero
  int unsigned irq_low_cycles = 0;
  int unsigned reset_cycles_checked = 0;
  bit trace[longint unsigned];  // irq by clock edge during a collision trial

  // COUNTER CHECK FIGURES
  int unsigned counter_reads = 0;
  int unsigned edge_reads = 0;  // a result taken in the cycle of the read handshake
  int unsigned spill_reads = 0;
  int unsigned spill_open_reads = 0;  // the ports left a SPILLED status open between counted and not
  int unsigned count_hi_reads = 0;
  int unsigned torn_pairs = 0;  // COUNT_HI read after bits [47:32] had moved on
  int unsigned occupancy_reads = 0;

  // SPILL PUSHES
  // Cycles of the SPILLED statuses at the engine's status handshake, by table. They only steer
  // and count the cover points of reads around a push, and no expected value uses them.
  longint unsigned spill_push_cycle[MAX_TABLES][$];

  // Deposited counters: the count a word reads is its event count plus this, modulo 2^48.
  longint unsigned count_offset[int unsigned];

  function new(chn_tb_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "counters", "irq_pending", "reset_midtraffic": ;
      default: begin
        super.run(name);
        return;
      end
    endcase
    env.test_name = name;
    counted = new(env.vif, model, env.source.accepted_box, env.sink.result_box);
    fast = counted;
    env.scoreboard = counted;
    env.reset();
    fork
      env.source.run();
      counted.run();
      env.watchdog();
      port_monitor();
      status_monitor();
    join_none
    env.start_sink();
    repeat (64) begin
      misses.push_back(flows.random_flow());
    end
    case (name)
      "counters": counters();
      "irq_pending": irq_pending();
      default: reset_midtraffic();
    endcase
    env.finish();
  endtask

  // PORT MONITOR
  function void check_ports_in_reset(string when);
    if (env.vif.s_hdr_tready !== 1'b0 || env.vif.s_axil_awready !== 1'b0 ||
        env.vif.s_axil_wready !== 1'b0 || env.vif.s_axil_arready !== 1'b0 ||
        env.vif.m_res_tvalid !== 1'b0 || env.vif.s_axil_bvalid !== 1'b0 ||
        env.vif.s_axil_rvalid !== 1'b0) begin
      chn_tb_report::error($sformatf(
                           "%s: a port takes or offers a transfer %s (tready %b awready %b wready %b arready %b res_tvalid %b bvalid %b rvalid %b)",
                           env.test_name,
                           when,
                           env.vif.s_hdr_tready,
                           env.vif.s_axil_awready,
                           env.vif.s_axil_wready,
                           env.vif.s_axil_arready,
                           env.vif.m_res_tvalid,
                           env.vif.s_axil_bvalid,
                           env.vif.s_axil_rvalid
                           ));
    end
  endfunction

  task port_monitor();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n === 1'b0) begin
        check_ports_in_reset("in reset");
        reset_cycles_checked++;
      end else if (watch_release && env.vif.cycle >= release_cycle) begin
        if (first_tready_cycle < 0 && env.vif.s_hdr_tready === 1'b1) begin
          first_tready_cycle   = longint'(env.vif.cycle);
          first_tready_offered = env.vif.s_hdr_tvalid === 1'b1;
          if (first_tready_offered) begin
            env.vif.tready_rise_offered_count++;
          end
        end
        if (first_irq_cycle < 0 && env.vif.irq === 1'b1) begin
          first_irq_cycle = longint'(env.vif.cycle);
        end
      end
      if (irq_low_window) begin
        irq_low_cycles++;
        if (env.vif.irq !== 1'b0) begin
          chn_tb_report::error($sformatf(
                               "%s: irq %b while IRQ_ENABLE is zero", env.test_name, env.vif.irq));
        end
      end
    end
  endtask

  task status_monitor();
    status_t status;
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) begin
        foreach (spill_push_cycle[table_num]) begin
          spill_push_cycle[table_num].delete();
        end
        count_offset.delete();
        continue;
      end
      if (chn_tb_top.u_dut.eng_csr_sts_valid === 1'b1 &&
          chn_tb_top.u_dut.csr_eng_sts_ready === 1'b1) begin
        status = 32'(chn_tb_top.u_dut.eng_csr_sts);
        if (status.code == ST_SPILLED) begin
          foreach (spill_push_cycle[table_num]) begin
            if (table_num != status.table_num && spill_push_cycle[table_num].size() != 0) begin
              env.vif.second_spill_table_count++;
              break;
            end
          end
          spill_push_cycle[status.table_num].push_back(env.vif.cycle);
        end
      end
    end
  endtask

  // GENERAL HELPERS
  function logic [CSR_DATA_W-1:0] params_value();
    return {
      8'(PIPELINE_DEPTH), 8'(env.overflow_entries), 8'($clog2(env.rows_per_way)), 8'(env.num_tables)
    };
  endfunction

  task automatic drain_all();
    env.wait_source_idle();
    cpu.sync();
    while (counted.checked + env.dropped < env.source.accepted) begin
      @(posedge env.vif.clk);
    end
  endtask

  task automatic quiesce_all();
    drain_all();
    env.wait_cycles(100);
    require(env.sink.taken + env.dropped == env.source.accepted, $sformatf(
            "%s: %0d results and %0d dropped for %0d accepted headers",
            env.test_name,
            env.sink.taken,
            env.dropped,
            env.source.accepted
            ));
  endtask

  task automatic random_exc_action();
    logic [CSR_DATA_W-1:0] value = {16'h0, 16'($urandom) & 16'hFFFC};
    cpu.write_reg(REG_EXC_ACTION, value);
  endtask

  // COUNTER READS
  function void all_words(ref int unsigned words[$]);
    words.delete();
    for (int unsigned word = 1; word < COUNT_WORDS; word++) begin
      words.push_back(word);
    end
    words.shuffle();
  endfunction

  function void some_words(int unsigned count, ref int unsigned words[$]);
    all_words(words);
    while (words.size() > count) begin
      void'(words.pop_back());
    end
    words.push_back(COUNT_WORD_PKT);
  endfunction

  function bit taken_in(longint unsigned cycle);
    foreach (model.taken_cycle[index]) begin
      if (model.taken_cycle[index] == cycle) begin
        return 1'b1;
      end
      if (model.taken_cycle[index] > cycle) begin
        return 1'b0;
      end
    end
    return 1'b0;
  endfunction

  // COUNT_HI is read after most words, at once, after a wait while the counter moves, or after
  // reads of OCCUPANCY, STATE or COUNT_HI, none of which may change it.
  task automatic read_counters(int unsigned words[$], ref counter_read_t reads[$]);
    logic [CSR_DATA_W-1:0] other;
    foreach (words[index]) begin
      counter_read_t entry;
      entry.word = words[index];
      cpu.read_reg(REG_COUNT_HI + 12'(4 * words[index]), entry.low);
      entry.cycle = cpu.read_address_cycle;
      entry.high_read = 1'b1;
      case ($urandom_range(
          0, 4
      ))
        0: entry.high_read = 1'b0;
        1: env.wait_cycles($urandom_range(1, 60));
        2: cpu.read_reg(REG_OCCUPANCY + 12'(4 * $urandom_range(0, 16)), other);
        3: begin
          cpu.read_reg(REG_STATE, other);
          cpu.read_reg(REG_COUNT_HI, other);
        end
        default: ;
      endcase
      if (entry.high_read) begin
        cpu.read_reg(REG_COUNT_HI, entry.high);
        entry.high_cycle = cpu.read_address_cycle;
      end
      reads.push_back(entry);
    end
  endtask

  // EXPECTED COUNTS
  // SPILLED statuses of a table that a read with its address handshake in the given cycle must
  // count (low) and may count (high). Each status counts from the cycle of its push, which the
  // ports bound only between the reads that found it absent and present. A table insert whose
  // status is not yet read may be SPILLED.
  function void spill_bounds(int unsigned table_num, longint unsigned cycle,
                             output int unsigned low, output int unsigned high);
    chn_tb_cmd cmd;
    low  = 0;
    high = 0;
    if (table_num >= env.num_tables) begin
      return;
    end
    foreach (cpu.table_inserts[index]) begin
      cmd = cpu.table_inserts[index];
      if (32'(cmd.table_num) != table_num || (cmd.done && cmd.status.code != ST_SPILLED)) begin
        continue;
      end
      if (cmd.done && cycle >= cmd.present_from) begin
        low++;
        high++;
      end else if (cycle > cmd.absent_through) begin
        high++;
      end
    end
  endfunction

  // Events before the cycle of a read handshake. A spill counter is known exactly only with no
  // table insert open around that cycle.
  function longint unsigned event_count(int unsigned word, longint unsigned cycle);
    int unsigned low;
    int unsigned high;
    if (word >= COUNT_WORD_SPILL) begin
      spill_bounds(word - COUNT_WORD_SPILL, cycle, low, high);
      if (low != high) begin
        chn_tb_report::error($sformatf(
                             "%s: spill counter word %0d needed with %0d SPILLED statuses open",
                             env.test_name,
                             word,
                             high - low
                             ));
      end
      return longint'(low);
    end
    return model.counter(word, cycle);
  endfunction

  function longint unsigned expected_count(int unsigned word, longint unsigned cycle);
    longint unsigned total = event_count(word, cycle);
    if (count_offset.exists(word)) begin
      total += count_offset[word];
    end
    return total & COUNT_MASK;
  endfunction

  // A spill counter read, with COUNT_HI when it was read, less the deposited offset must lie in
  // the bounds.
  function void compare_spill(counter_read_t read, string when);
    int unsigned low;
    int unsigned high;
    longint unsigned count_mask = read.high_read ? COUNT_MASK : 64'hFFFF_FFFF;
    longint unsigned seen = read.high_read ? 64'({read.high[15:0], read.low}) : 64'(read.low);
    string part = "";
    spill_bounds(read.word - COUNT_WORD_SPILL, read.cycle, low, high);
    if (count_offset.exists(read.word)) begin
      seen -= count_offset[read.word];
    end
    seen &= count_mask;
    if (!read.high_read) begin
      part = " in its low word";
    end
    if (seen < longint'(low) || seen > longint'(high)) begin
      chn_tb_report::error($sformatf(
                           "%s: spill counter word %03h read in cycle %0d %s counts %0d SPILLED statuses%s, expected %0d to %0d",
                           env.test_name,
                           REG_COUNT_HI + 12'(4 * read.word),
                           read.cycle,
                           when,
                           seen,
                           part,
                           low,
                           high
                           ));
    end
    if (read.high_read) begin
      count_hi_reads++;
    end
    if (high != low) begin
      spill_open_reads++;
    end
    spill_reads++;
  endfunction

  task automatic compare_counters(counter_read_t reads[$], string when);
    longint unsigned last = 0;
    longint unsigned want;
    longint unsigned later;
    foreach (reads[index]) begin
      if (reads[index].cycle > last) begin
        last = reads[index].cycle;
      end
      if (reads[index].high_read && reads[index].high_cycle > last) begin
        last = reads[index].high_cycle;
      end
    end
    while (!(counted.checked == env.sink.taken && env.vif.cycle > last) &&
           !(model.taken_cycle.size() != 0 && model.taken_cycle[$] >= last)) begin
      @(posedge env.vif.clk);
    end
    foreach (reads[index]) begin
      counter_reads++;
      if (reads[index].word >= COUNT_WORD_SPILL) begin
        compare_spill(reads[index], when);
        continue;
      end
      want = expected_count(reads[index].word, reads[index].cycle);
      if (reads[index].low !== want[CSR_DATA_W-1:0]) begin
        chn_tb_report::error($sformatf(
                             "%s: counter word %03h read in cycle %0d %s is %08h, expected %08h (count %012h)",
                             env.test_name,
                             REG_COUNT_HI + 12'(4 * reads[index].word),
                             reads[index].cycle,
                             when,
                             reads[index].low,
                             want[CSR_DATA_W-1:0],
                             want
                             ));
      end
      if (reads[index].high_read) begin
        count_hi_reads++;
        if (reads[index].high[15:0] !== want[COUNT_BITS-1:CSR_DATA_W]) begin
          chn_tb_report::error($sformatf(
                               "%s: COUNT_HI read in cycle %0d after word %03h reads %04h, expected %04h (count %012h at the word's read) %s",
                               env.test_name,
                               reads[index].high_cycle,
                               REG_COUNT_HI + 12'(4 * reads[index].word),
                               reads[index].high[15:0],
                               want[COUNT_BITS-1:CSR_DATA_W],
                               want,
                               when
                               ));
        end
        later = expected_count(reads[index].word, reads[index].high_cycle);
        if (later[COUNT_BITS-1:CSR_DATA_W] != want[COUNT_BITS-1:CSR_DATA_W]) begin
          torn_pairs++;
        end
      end
      if (reads[index].word == COUNT_WORD_PKT && taken_in(reads[index].cycle)) begin
        edge_reads++;
      end
    end
  endtask

  task automatic check_counters(int unsigned words[$], string when);
    counter_read_t reads[$];
    read_counters(words, reads);
    compare_counters(reads, when);
  endtask

  // Counter sums, read with no traffic
  task automatic check_counter_sums(string when);
    logic [CSR_DATA_W-1:0] value;
    longint unsigned packets;
    longint unsigned classes = 0;
    longint unsigned misses_read;
    longint unsigned match_sum = 0;
    longint unsigned other_actions = 0;
    cpu.read_reg(REG_COUNT_HI + 12'(4 * COUNT_WORD_PKT), value);
    packets = longint'(value);
    cpu.read_reg(REG_COUNT_HI + 12'(4 * COUNT_WORD_MISS), value);
    misses_read = longint'(value);
    for (int unsigned word = COUNT_WORD_EXC; word < COUNT_WORD_EXC + 8; word++) begin
      cpu.read_reg(REG_COUNT_HI + 12'(4 * word), value);
      classes += longint'(value);
    end
    for (
        int unsigned word = COUNT_WORD_MATCH; word <= COUNT_WORD_MATCH + OVERFLOW_SOURCE; word++
    ) begin
      cpu.read_reg(REG_COUNT_HI + 12'(4 * word), value);
      match_sum += longint'(value);
    end
    foreach (model.taken_result[index]) begin
      if (model.taken_result[index].action != ACTION_CLASSIFY) begin
        other_actions++;
      end
    end
    require(
        classes == packets, $sformatf(
        "%s: EXC_COUNT sum %0d differs from PKT_COUNT %0d %s", env.test_name, classes, packets, when
        ));
    require(packets == misses_read + match_sum + other_actions, $sformatf(
            "%s: PKT_COUNT %0d is not MISS_COUNT %0d + MATCH_COUNT sum %0d + %0d other actions %s",
            env.test_name,
            packets,
            misses_read,
            match_sum,
            other_actions,
            when
            ));
  endtask

  // Occupancy, with no command outstanding
  task automatic check_occupancy(string when);
    logic [CSR_DATA_W-1:0] value;
    require(cpu.outstanding.size() == 0, $sformatf(
            "%s: occupancy read with commands outstanding", env.test_name));
    for (int unsigned source = 0; source <= OVERFLOW_SOURCE; source++) begin
      cpu.read_reg(REG_OCCUPANCY + 12'(4 * source), value);
      if (value[11:0] !== 12'(model.occupancy(source))) begin
        chn_tb_report::error($sformatf(
                             "%s: OCCUPANCY %03h reads %0d, expected %0d %s",
                             env.test_name,
                             REG_OCCUPANCY + 12'(4 * source),
                             value[11:0],
                             model.occupancy(
                                 source
                             ),
                             when
                             ));
      end
    end
    expect_reg(REG_OCCUPANCY + 12'h44, '1, 32'h0, "word past the overflow occupancy");
    occupancy_reads++;
  endtask

  function void counter_figures(string name);
    $display(
        "%s: %0d counter reads compared (%0d with a result taken in the handshake cycle, %0d spill reads, %0d of them with a SPILLED status that the ports left open), %0d COUNT_HI reads (%0d after bits 47..32 had moved on), %0d occupancy checks",
        name, counter_reads, edge_reads, spill_reads, spill_open_reads, count_hi_reads, torn_pairs,
        occupancy_reads);
  endfunction

  function void event_figures(string name);
    int unsigned classes[8] = '{default: 0};
    int unsigned sources[17] = '{default: 0};
    int unsigned actions[4] = '{default: 0};
    int unsigned misses_seen = 0;
    string text = "";
    foreach (model.taken_result[index]) begin
      classes[model.taken_result[index].exc_class]++;
      actions[model.taken_result[index].action]++;
      if (model.taken_result[index].hit) begin
        sources[model.taken_result[index].source]++;
      end else if (model.taken_result[index].action == ACTION_CLASSIFY) begin
        misses_seen++;
      end
    end
    $display(
        "%s: %0d results counted, %0d misses, classes %0d %0d %0d %0d %0d %0d %0d %0d, actions %0d %0d %0d %0d",
        name, model.taken_result.size(), misses_seen, classes[0], classes[1], classes[2],
        classes[3], classes[4], classes[5], classes[6], classes[7], actions[0], actions[1],
        actions[2], actions[3]);
    foreach (sources[index]) begin
      text = {text, $sformatf(" %0d", sources[index])};
    end
    $display("%s: matches by source%s", name, text);
    text = "";
    for (int unsigned table_num = 0; table_num < env.num_tables; table_num++) begin
      text = {text, $sformatf(" %0d", model.table_spills[table_num])};
    end
    $display("%s: spills by table%s", name, text);
  endfunction

  // COUNTERS
  // Headers aimed at the spill tables hit the rules resident there or spilled from them.
  function chn_tb_header counter_header(int unsigned spill_tables[$]);
    model_rule_t targets[$];
    chn_tb_rule_list list = model.committed[$];
    model_rule_t rule;
    int unsigned pick = $urandom_range(0, 99);
    if (pick < 10) begin
      return stimulus.random_corrupt();
    end
    if (pick < 25) begin
      foreach (list.rules[index]) begin
        if ((list.rules[index].table_num == spill_tables[0] ||
             list.rules[index].table_num == spill_tables[1]) &&
            (!list.rules[index].overflow || list.rules[index].spilled)) begin
          targets.push_back(list.rules[index]);
        end
      end
      if (targets.size() != 0) begin
        rule = targets[$urandom_range(0, targets.size()-1)];
        return stimulus.ipv4(
            {
              rule.value[KEY_W-1-:20], 12'($urandom)
            },
            $urandom,
            rule.overflow ? "spilled" : "spill table"
        );
      end
    end
    return mixed_header();
  endfunction

  function key_t prefix_key();
    key_t key = '0;
    key[KEY_W-1-:20] = 20'($urandom);
    return key;
  endfunction

  task automatic spill_insert(int unsigned table_num);
    push(OP_TABLE_INSERT, table_num, prefix_key(), '0, stimulus.random_priority(),
         stimulus.random_rule_index());
  endtask

  // Inserts with no moves allowed until each spill table has spilled twice.
  task automatic fill_spills(int unsigned spill_tables[$]);
    int unsigned limit = 3 * model.table_capacity();
    cpu.write_reg(REG_KICK_BOUND, 0);
    foreach (spill_tables[index]) begin
      for (
          int unsigned count = 0;
          count < limit && model.table_spills[spill_tables[index]] < 2 && model.free_overflow() > 4;
          count++
      ) begin
        spill_insert(spill_tables[index]);
        if (count % 16 == 15) begin
          cpu.sync();
        end
      end
      cpu.sync();
    end
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
  endtask

  task automatic counter_round_commands(int unsigned spill_tables[$]);
    repeat ($urandom_range(
        0, 2
    )) begin
      random_delete(1'b0);
    end
    repeat ($urandom_range(
        0, 2
    )) begin
      random_delete(1'b1);
    end
    repeat ($urandom_range(
        1, 3
    )) begin
      random_table_insert($urandom_range(0, env.num_tables - 3));
    end
    repeat ($urandom_range(
        2, 6
    )) begin
      spill_insert(spill_tables[$urandom_range(0, 1)]);
    end
    if (model.free_overflow() > 4 && $urandom_range(0, 1) == 0) begin
      narrow_overflow_insert();
    end
  endtask

  // Descriptors with at least an 8-bit address prefix, so that random headers mostly miss.
  function desc_t narrow_desc();
    desc_t desc;
    do begin
      desc = stimulus.random_desc();
    end while (desc.src_addr_len < 8 && desc.dst_addr_len < 8);
    return desc;
  endfunction

  task automatic narrow_overflow_insert();
    desc_t desc = narrow_desc();
    push(OP_OVF_INSERT, 0, stimulus.rule_key(pool_key(), desc), desc, stimulus.random_priority(),
         stimulus.random_rule_index());
  endtask

  task automatic keep_sending(int unsigned depth, int unsigned spill_tables[$]);
    while (env.source.queued - env.source.accepted < depth) begin
      send(counter_header(spill_tables));
    end
  endtask

  // HIGH COUNTS
  function bit depositable(int unsigned word);
    return word inside {COUNT_WORD_PKT, COUNT_WORD_MISS, [COUNT_WORD_EXC : COUNT_WORD_EXC + 7],
                        [COUNT_WORD_MATCH : COUNT_WORD_MATCH + 3], COUNT_WORD_MATCH + OVERFLOW_SOURCE,
                        [COUNT_WORD_SPILL : COUNT_WORD_SPILL + 3]} &&
        (word < COUNT_WORD_SPILL || word - COUNT_WORD_SPILL < env.num_tables);
  endfunction

  function void write_counter(int unsigned word, logic [COUNT_BITS-1:0] value);
    case (word)
      1:  `CHN_TB_COUNT_DEPOSIT(1)
      2:  `CHN_TB_COUNT_DEPOSIT(2)
      8:  `CHN_TB_COUNT_DEPOSIT(8)
      9:  `CHN_TB_COUNT_DEPOSIT(9)
      10: `CHN_TB_COUNT_DEPOSIT(10)
      11: `CHN_TB_COUNT_DEPOSIT(11)
      12: `CHN_TB_COUNT_DEPOSIT(12)
      13: `CHN_TB_COUNT_DEPOSIT(13)
      14: `CHN_TB_COUNT_DEPOSIT(14)
      15: `CHN_TB_COUNT_DEPOSIT(15)
      16: `CHN_TB_COUNT_DEPOSIT(16)
      17: `CHN_TB_COUNT_DEPOSIT(17)
      18: `CHN_TB_COUNT_DEPOSIT(18)
      19: `CHN_TB_COUNT_DEPOSIT(19)
      32: `CHN_TB_COUNT_DEPOSIT(32)
      48: `CHN_TB_COUNT_DEPOSIT(48)
      49: `CHN_TB_COUNT_DEPOSIT(49)
      50: `CHN_TB_COUNT_DEPOSIT(50)
      51: `CHN_TB_COUNT_DEPOSIT(51)
      default: begin
        chn_tb_report::error($sformatf("%s: no deposit for counter word %0d", env.test_name, word));
        return;
      end
    endcase
    chn_tb_top.u_dut.u_csr.u_checker.model_count_q[word] <= value;
  endfunction

  // Waits until no result or status is in flight, so that no event reaches a counter after the
  // deposit that the testbench counted before it.
  task automatic settle_counters();
    drain_all();
    env.wait_cycles(8);
    require(env.vif.m_res_tvalid !== 1'b1 && cpu.outstanding.size() == 0, $sformatf(
            "%s: events in flight at a counter deposit", env.test_name));
  endtask

  task automatic deposit(int unsigned word, longint unsigned value);
    @(negedge env.vif.clk);
    write_counter(word, COUNT_BITS'(value));
    count_offset[word] = value - event_count(word, env.vif.cycle + 1);
  endtask

  // A count whose bits from width up are random and which is lead events short of the next
  // multiple of 2^width.
  function longint unsigned below_boundary(int unsigned width, int unsigned lead);
    longint unsigned upper = {$urandom, $urandom};
    if (width < COUNT_BITS) begin
      upper = (upper >> width) << width;
    end else begin
      upper = 0;
    end
    return (upper + (64'd1 << width) - longint'(lead)) & COUNT_MASK;
  endfunction

  // Counts just below 2^24, 2^32, 2^40 and 2^48 are carried across the boundary by back-to-back
  // results while PKT_COUNT and COUNT_HI are read. Each trial puts the crossing one cycle later
  // than the last, until reads have had their handshake in the cycle of the crossing result
  // (left out) and in each of the two cycles after it, and a COUNT_HI read has come after bits
  // [47:32] moved on.
  task automatic high_counts(int unsigned spill_tables[$]);
    int unsigned widths[4] = '{24, 32, 40, 48};
    int unsigned side_words[$];
    int unsigned seen[3];
    int unsigned torn;
    int unsigned trials;
    int unsigned lead;
    int unsigned base;
    int unsigned taken_end;
    int unsigned side;
    longint unsigned crossing;
    longint unsigned value;
    longint delta;
    logic [CSR_DATA_W-1:0] other;
    counter_read_t reads[$];
    counter_read_t entry;
    bit done;

    for (int unsigned word = 1; word < COUNT_WORDS; word++) begin
      if (word != COUNT_WORD_PKT && word < COUNT_WORD_SPILL && depositable(word)) begin
        side_words.push_back(word);
      end
    end
    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    env.sink.long_stall_ppm = 0;
    foreach (widths[width_index]) begin
      seen = '{0, 0, 0};
      torn = 0;
      done = 1'b0;
      for (trials = 0; trials < 64 && !done; trials++) begin
        settle_counters();
        lead  = 30 + trials;
        base  = model.taken_cycle.size();
        value = below_boundary(widths[width_index], lead);
        deposit(COUNT_WORD_PKT, value);
        side_words.shuffle();
        for (int unsigned index = 0; index < 3; index++) begin
          deposit(side_words[index], below_boundary(
                  widths[$urandom_range(0, 3)], $urandom_range(1, 40)));
        end

        taken_end = env.sink.taken + lead + 40;
        for (int unsigned count = 0; count < lead + 40; count++) begin
          send(counter_header(spill_tables));
        end
        reads.delete();
        while (env.sink.taken < taken_end) begin
          side = $urandom_range(0, 7);
          entry.word = (side == 7) ? side_words[$urandom_range(0, 2)] : COUNT_WORD_PKT;
          cpu.read_reg(REG_COUNT_HI + 12'(4 * entry.word), entry.low);
          entry.cycle = cpu.read_address_cycle;
          entry.high_read = side > 3;
          if (side == 5) begin
            env.wait_cycles($urandom_range(1, 8));
          end else if (side == 6) begin
            cpu.read_reg(REG_OCCUPANCY + 12'(4 * $urandom_range(0, 16)), other);
          end
          if (entry.high_read) begin
            cpu.read_reg(REG_COUNT_HI, entry.high);
            entry.high_cycle = cpu.read_address_cycle;
          end
          reads.push_back(entry);
        end
        drain_all();
        compare_counters(reads, $sformatf("across 2^%0d", widths[width_index]));

        // Reads around the result that reached the boundary
        crossing = model.taken_cycle[base+lead-1];
        foreach (reads[index]) begin
          if (reads[index].word != COUNT_WORD_PKT) begin
            continue;
          end
          delta = longint'(reads[index].cycle) - longint'(crossing);
          if (delta >= 0 && delta <= 2) begin
            seen[int'(delta)]++;
            env.vif.cover_count_carry(widths[width_index], int'(delta));
          end
          if (reads[index].high_read && reads[index].cycle <= crossing &&
              reads[index].high_cycle > crossing && widths[width_index] >= CSR_DATA_W) begin
            torn++;
            env.vif.cover_count_hi_carry(widths[width_index]);
          end
        end
        done = seen[0] != 0 && seen[1] != 0 && seen[2] != 0 &&
            (torn != 0 || widths[width_index] < CSR_DATA_W);
      end
      $display(
          "counters: across 2^%0d in %0d trials, %0d/%0d/%0d PKT_COUNT reads with the handshake 0/1/2 cycles after the crossing result, %0d COUNT_HI reads after the crossing for a word read before it",
          widths[width_index], trials, seen[0], seen[1], seen[2], torn);
      require(done, $sformatf(
              "counters: reads never met the crossing of 2^%0d at every phase", widths[width_index]
              ));
    end
  endtask

  task automatic read_spill_word(int unsigned word, ref counter_read_t reads[$]);
    counter_read_t entry;
    entry.word = word;
    cpu.read_reg(REG_COUNT_HI + 12'(4 * word), entry.low);
    entry.cycle = cpu.read_address_cycle;
    entry.high_read = $urandom_range(0, 3) == 0;
    if (entry.high_read) begin
      cpu.read_reg(REG_COUNT_HI, entry.high);
      entry.high_cycle = cpu.read_address_cycle;
    end
    reads.push_back(entry);
  endtask

  // SPILL COUNT READS AROUND A SPILL
  // A key whose buckets are full spills at every insert while KICK_BOUND is 0, and its delete
  // frees the overflow entry again. SPILL_COUNT is read over and over while each insert runs,
  // until reads have had their handshake in the cycle of the push and in the cycle after it.
  // Both are checked against the port bounds, which leave one read around each push open.
  task automatic spill_race(int unsigned table_num);
    int unsigned word = COUNT_WORD_SPILL + table_num;
    int unsigned same = 0;
    int unsigned next = 0;
    int unsigned attempts = 0;
    longint unsigned push_cycle;
    logic [3:0] cmd_level;
    logic [4:0] status_level;
    key_t value;
    bit found = 1'b0;
    chn_tb_cmd cmd;
    counter_read_t reads[$];
    model_rule_t rule;

    // The spills need one free overflow entry. At 16 entries the rounds before can leave the
    // array full, so one overflow rule is deleted then, and its entry frees at the commit.
    if (model.free_overflow() == 0) begin
      foreach (model.pending.rules[index]) begin
        if (model.pending.rules[index].overflow) begin
          rule = model.pending.rules[index];
          push(OP_OVF_DELETE, 0, stimulus.rule_key(rule.value, rule.desc), rule.desc);
          break;
        end
      end
      commit();
    end
    cpu.write_reg(REG_KICK_BOUND, 0);
    require(model.free_overflow() != 0, "counters: no free overflow entry for the spill reads");
    for (int unsigned count = 0; count < 3 * model.table_capacity() && !found; count++) begin
      cmd = command(OP_TABLE_INSERT, table_num, prefix_key(), '0, 5, 5);
      cpu.push(cmd);
      cpu.sync();
      if (cmd.status.code == ST_SPILLED) begin
        value = cmd.key;
        found = 1'b1;
      end
    end
    require(found, $sformatf("counters: no insert into table %0d spilled", table_num));
    if (!found) begin
      return;
    end
    if (depositable(word)) begin
      settle_counters();
      deposit(word, below_boundary(CSR_DATA_W, 2));
    end

    while (attempts < 120 && (same < 2 || next < 2)) begin
      attempts++;
      cmd = command(OP_TABLE_DELETE, table_num, value);
      cpu.push(cmd);
      cpu.sync();
      expect_code(cmd, ST_OK);
      reads.delete();
      cmd = command(OP_TABLE_INSERT, table_num, value, '0, 5, 5);
      cpu.push(cmd);
      env.wait_cycles($urandom_range(0, 7));

      // SPILL_COUNT and STATE in turn until STATE shows the status, then once before its pop
      // and once after it
      do begin
        read_spill_word(word, reads);
        cpu.read_state(cmd_level, status_level);
      end while (status_level == 0);
      read_spill_word(word, reads);
      cpu.sync();
      read_spill_word(word, reads);
      expect_code(cmd, ST_SPILLED);
      if (cmd.status.code != ST_SPILLED) begin
        break;
      end
      compare_counters(reads, "around a spill");
      push_cycle = spill_push_cycle[table_num][$];
      foreach (reads[index]) begin
        if (reads[index].cycle == push_cycle) begin
          same++;
          env.vif.spill_read_at_push_count++;
        end else if (reads[index].cycle == push_cycle + 1) begin
          next++;
          env.vif.spill_read_after_push_count++;
        end
      end
    end
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
    $display(
        "counters: %0d spills of table %0d under SPILL_COUNT reads, %0d reads in the cycle of the push and %0d in the cycle after it",
        attempts, table_num, same, next);
    require(same != 0 && next != 0, $sformatf(
            "counters: no SPILL_COUNT read in the cycle of a spill push (%0d) or after it (%0d)",
            same,
            next
            ));
  endtask

  task automatic counters();
    int unsigned burst = 2500;
    int unsigned spill_tables[$];
    int unsigned words[$];
    int unsigned rounds = 0;
    int unsigned kick_bounds[4] = '{0, 0, 2, 128};

    env.source.gap_permille = 100;
    env.sink.stall_permille = 100;
    env.sink.long_stall_ppm = 40;
    cpu.wait_init();
    all_words(words);
    check_counters(words, "after initialization");
    check_occupancy("after initialization");

    // Rules, and spills in two tables
    fill_pool(48);
    spill_tables = {env.num_tables - 1, env.num_tables - 2};
    for (int unsigned table_num = 0; table_num < env.num_tables - 2; table_num++) begin
      push(OP_SET_TUPLE, table_num, '0, narrow_desc());
    end
    foreach (spill_tables[index]) begin
      push(OP_SET_TUPLE, spill_tables[index], '0, make_desc(20, 0));
    end
    for (int unsigned table_num = 0; table_num < env.num_tables - 2; table_num++) begin
      repeat ($urandom_range(3, 10)) begin random_table_insert(table_num);
          end
    end
    repeat (env.overflow_entries / 4) begin
      narrow_overflow_insert();
    end
    cpu.sync();
    fill_spills(spill_tables);
    random_exc_action();
    commit();
    check_occupancy("before traffic");
    all_words(words);
    check_counters(words, "before traffic");

    // Traffic with gaps and stalls, and updates under it
    for (rounds = 0; rounds < 20; rounds++) begin
      keep_sending(300, spill_tables);
      env.wait_cycles($urandom_range(50, 300));
      counter_round_commands(spill_tables);
      some_words(12, words);
      check_counters(words, "under traffic");
      cpu.sync();
      check_occupancy("after a round of commands");
      if (rounds % 3 == 2) begin
        commit();
        check_occupancy("after a commit");
      end
      cpu.write_reg(REG_KICK_BOUND, kick_bounds[$urandom_range(0, 3)]);
    end
    drain_all();
    all_words(words);
    check_counters(words, "after the first traffic phase");
    check_counter_sums("after the first traffic phase");

    // Back-to-back headers with the sink always ready, so that reads meet results in their cycle
    random_exc_action();
    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    env.sink.long_stall_ppm = 0;
    for (int unsigned count = 0; count < burst; count++) begin
      send(counter_header(spill_tables));
    end
    env.wait_cycles(100);
    while (!env.source.idle()) begin
      words = {COUNT_WORD_PKT, COUNT_WORD_EXC, COUNT_WORD_MISS};
      check_counters(words, "under back-to-back traffic");
    end
    quiesce_all();
    all_words(words);
    check_counters(words, "at the end");
    check_counter_sums("at the end");
    check_occupancy("at the end");

    // Spills and carries under counter reads
    spill_race(spill_tables[0]);
    check_occupancy("after the spill reads");
    high_counts(spill_tables);
    settle_counters();
    all_words(words);
    check_counters(words, "after the high counts");

    require(edge_reads != 0, "counters: no counter read met a result taken in its handshake cycle");
    require(model.table_spills[spill_tables[0]] != 0 && model.table_spills[spill_tables[1]] != 0,
            "counters: a spill table never spilled");
    $display("counters: %0d rounds of commands under traffic, %0d commits", rounds,
             env.epochs.done);
    event_figures("counters");
    counter_figures("counters");
  endtask

  // IRQ_PENDING
  task automatic expect_pending_bits(logic [2:0] value, string when);
    logic [CSR_DATA_W-1:0] data;
    cpu.read_reg(REG_IRQ_PENDING, data);
    if (data !== 32'(value)) begin
      chn_tb_report::error($sformatf(
                           "irq_pending: IRQ_PENDING %08h %s, expected %03b", data, when, value));
    end
  endtask

  // The irq-low window opens three cycles after the write of zero, so that it never covers an
  // enable still on its way to irq.
  task automatic set_enable(logic [2:0] enable);
    irq_low_window = 1'b0;
    cpu.write_reg(REG_IRQ_ENABLE, 32'(enable));
    if (enable == 0) begin
      env.wait_cycles(3);
      irq_low_window = 1'b1;
    end
  endtask

  task automatic clear_causes();
    bit got;
    cpu.sync();
    do begin
      cpu.collect(got);
    end while (got);
    cpu.write_reg(REG_IRQ_PENDING, 32'h6);
  endtask

  function chn_tb_cmd full_cmd();
    return command(OP_OVF_INSERT, 0, ipv4_key(32'h0B00_0000), make_desc(24, 0), 1, 1);
  endfunction

  task automatic cause(int unsigned bit_index);
    chn_tb_cmd cmd;
    case (bit_index)
      IRQ_FULL: begin
        cmd = full_cmd();
        cpu.push(cmd);
        cpu.sync();
        expect_code(cmd, ST_FULL);
      end
      IRQ_INVALID: begin
        cmd = command(4'd0);
        cpu.push(cmd);
        cpu.sync();
        expect_code(cmd, ST_INVALID);
      end
      default: begin
        cpu.push(command(OP_TABLE_DELETE, 0, ipv4_key($urandom)));
        wait_status_level();
      end
    endcase
  endtask

  task automatic fill_overflow();
    for (int unsigned entry = 0; entry < env.overflow_entries; entry++) begin
      push(OP_OVF_INSERT, 0, ipv4_key(32'h0A00_0000 + (entry << 8)), make_desc(24, 0), 1, 1);
    end
    cpu.sync();
    require(model.free_overflow() == 0, "irq_pending: overflow array not full");
  endtask

  // Every pending state against every enable
  task automatic pending_matrix();
    int unsigned states[$];
    int unsigned enables[$];
    logic [2:0] pending;
    logic [2:0] enable;
    logic [CSR_DATA_W-1:0] data;
    for (int unsigned value = 0; value < 8; value++) begin
      states.push_back(value);
    end
    states.shuffle();
    foreach (states[state_index]) begin
      pending = 3'(states[state_index]);
      set_enable(3'b000);
      clear_causes();
      if (pending[IRQ_FULL]) cause(IRQ_FULL);
      if (pending[IRQ_INVALID]) cause(IRQ_INVALID);
      if (pending[IRQ_STATUS_AVAILABLE]) cause(IRQ_STATUS_AVAILABLE);
      expect_pending_bits(pending, "after its causes with every enable off");
      enables.delete();
      for (int unsigned value = 0; value < 8; value++) begin
        enables.push_back(value);
      end
      enables.shuffle();
      foreach (enables[enable_index]) begin
        enable = 3'(enables[enable_index]);
        set_enable(enable);
        env.wait_cycles(3);
        if (env.vif.irq !== |(pending & enable)) begin
          chn_tb_report::error(
              $sformatf(
              "irq_pending: irq %b with pending %03b and enable %03b", env.vif.irq, pending, enable
              ));
        end
        cpu.read_reg(REG_IRQ_ENABLE, data);
        require(data == 32'(enable), $sformatf(
                "irq_pending: IRQ_ENABLE reads %08h after a write of %03b", data, enable));
        expect_pending_bits(pending, $sformatf("with enable %03b", enable));
      end
      set_enable(3'b000);

      // Writes that clear nothing
      cpu.write_reg(REG_IRQ_PENDING, 32'h0);
      expect_pending_bits(pending, "after a write of zero");
      cpu.write_reg(REG_IRQ_PENDING, 32'h1);
      expect_pending_bits(pending, "after a write of one to status available");
      cpu.write_reg(REG_IRQ_PENDING, 32'hFFFF_FFF8);
      expect_pending_bits(pending, "after a write of ones above bit 2");
      cpu.write_reg(REG_IRQ_PENDING, 32'h6, 4'b1110);
      expect_pending_bits(pending, "after a write of 6 with byte lane 0 off");

      // One bit at a time
      if (pending[IRQ_FULL]) begin
        cpu.write_reg(REG_IRQ_PENDING, 32'h2);
        pending[IRQ_FULL] = 1'b0;
        expect_pending_bits(pending, "after FULL was cleared");
      end
      if (pending[IRQ_INVALID]) begin
        cpu.write_reg(REG_IRQ_PENDING, 32'h4);
        pending[IRQ_INVALID] = 1'b0;
        expect_pending_bits(pending, "after INVALID was cleared");
      end
    end
  endtask

  // COLLISION TRIALS
  // The command that raises the bit is queued behind a commit, so that its status comes late
  // enough for a clear to meet it. For status available the commit's own status raises it, and
  // the clear is a STATUS_POP read.
  task automatic collision_trial(int unsigned bit_index, int offset, int unsigned window,
                                 output int rise, output int pulse, output bit held,
                                 output longint unsigned clear_cycle);
    process recorder;
    chn_tb_cmd cmd;
    longint unsigned anchor;
    logic [CSR_DATA_W-1:0] data;
    logic [3:0] cmd_level;
    logic [4:0] status_level;
    bit got = 1'b0;

    clear_causes();
    set_enable(3'(1 << bit_index));
    env.wait_cycles(8);
    trace.delete();
    fork
      begin
        recorder = process::self();
        forever begin
          @(posedge env.vif.clk);
          trace[env.vif.cycle] = env.vif.irq;
        end
      end
    join_none

    cpu.responses_at_once = 1'b1;
    cpu.stage_and_push(command(OP_COMMIT), RESP_OKAY);
    if (bit_index != IRQ_STATUS_AVAILABLE) begin
      cmd = (bit_index == IRQ_FULL) ? full_cmd() : command(4'd0);
      cpu.stage_and_push(cmd, RESP_OKAY);
    end
    cpu.responses_at_once = 1'b0;
    anchor = cpu.write_handshake_cycle;
    clear_cycle = 0;
    if (offset >= 0) begin
      while (env.vif.cycle + 1 < anchor + longint'(offset)) begin
        @(posedge env.vif.clk);
      end
      if (bit_index == IRQ_STATUS_AVAILABLE) begin
        cpu.collect(got);
        clear_cycle = cpu.read_address_cycle;
      end else begin
        cpu.write_reg(REG_IRQ_PENDING, 32'(1 << bit_index));
        clear_cycle = cpu.write_handshake_cycle;
      end
      if (clear_cycle != anchor + longint'(offset)) begin
        chn_tb_report::error(
            $sformatf(
            "irq_pending: clear handshake at anchor + %0d, wanted %0d", clear_cycle - anchor, offset
            ));
      end
    end
    while (env.vif.cycle < anchor + window) begin
      @(posedge env.vif.clk);
    end
    recorder.kill();

    // Final state of the bit
    if (bit_index == IRQ_STATUS_AVAILABLE) begin
      cpu.read_state(cmd_level, status_level);
      held = status_level != 0;
      if (held == got) begin
        chn_tb_report::error($sformatf(
                             "irq_pending: STATUS_POP at anchor + %0d %s the status and %0d remain",
                             offset,
                             got ? "popped" : "did not pop",
                             status_level
                             ));
      end
    end else begin
      cpu.read_reg(REG_IRQ_PENDING, data);
      held = data[bit_index];
    end

    // Rise and pulse from the trace
    rise  = -1;
    pulse = 0;
    for (longint unsigned cycle = anchor; cycle < anchor + window; cycle++) begin
      if (trace.exists(cycle) && trace[cycle]) begin
        if (rise < 0) begin
          rise = int'(cycle - anchor);
        end
        pulse++;
      end else if (rise >= 0) begin
        break;
      end
    end
    set_enable(3'b000);
  endtask

  // The status can come a few cycles later from one trial to the next, so each trial is judged
  // by its clear relative to its own rise of irq. irq must rise in every trial, because a clear
  // in the cycle of the set loses to it and any later clear leaves the bit set for a cycle.
  task automatic collision_sweep(int unsigned bit_index, string name);
    int rise;
    int pulse;
    bit held;
    longint unsigned clear_cycle;
    int set_offset;
    int step;
    int rise_low = -1;
    int rise_high = -1;
    int first_clear = 0;
    int last_held = 0;
    bit cleared_seen = 1'b0;
    bit held_seen = 1'b0;
    bit bad_order = 1'b0;
    bit held_at[int];  // by step plus STEP_BIAS, which keeps the keys positive and in order
    int pulse_at[int];
    localparam int STEP_BIAS = 1000;
    int unsigned window = 4000;
    int unsigned trials = 0;

    collision_trial(bit_index, -1, window, rise, pulse, held, clear_cycle);
    if (rise < 0 || !held) begin
      chn_tb_report::error(
          $sformatf("irq_pending: %s without a clear rose at %0d, held %0d", name, rise, held));
      return;
    end
    set_offset = rise;

    // Each trial aims at a step not yet seen, from the rise of the trial before
    while (trials < 60) begin
      step = -6;
      while (step <= 3 && held_at.exists(
          step + STEP_BIAS
      )) begin
        step++;
      end
      if (step > 3) begin
        break;
      end
      window = 32'(set_offset + 64);
      collision_trial(bit_index, set_offset + step, window, rise, pulse, held, clear_cycle);
      trials++;
      if (rise < 0) begin
        chn_tb_report::error($sformatf(
                             "irq_pending: %s never rose with the clear at anchor + %0d, so a clear removed a set in its own cycle",
                             name,
                             set_offset + step
                             ));
        break;
      end
      if (rise_low < 0 || rise < rise_low) begin
        rise_low = rise;
      end
      if (rise > rise_high) begin
        rise_high = rise;
      end
      if (held != (rise + pulse >= int'(window))) begin
        chn_tb_report::error($sformatf(
                             "irq_pending: %s bit %0d after a clear at anchor + %0d but irq high for %0d cycles",
                             name,
                             held,
                             set_offset + step,
                             pulse
                             ));
      end
      step = set_offset + step - rise + STEP_BIAS;
      set_offset = rise;
      if (held_at.exists(
              step
          ) && (held_at[step] != held || (!held && pulse_at[step] != pulse))) begin
        chn_tb_report::error($sformatf(
                             "irq_pending: %s differs between two clears %0d cycles from the rise",
                             name,
                             step - STEP_BIAS
                             ));
      end
      held_at[step]  = held;
      pulse_at[step] = pulse;
    end

    // Held up to a step, then cleared after one cycle, two cycles and so on
    foreach (held_at[key]) begin
      if (held_at[key]) begin
        bad_order |= cleared_seen;
        last_held = key;
        held_seen = 1'b1;
      end else if (!cleared_seen) begin
        cleared_seen = 1'b1;
        first_clear  = key;
      end
      if (!held_at[key] && held_seen && bit_index != IRQ_STATUS_AVAILABLE &&
          pulse_at[key] != key - last_held) begin
        chn_tb_report::error($sformatf(
                             "irq_pending: %s set for %0d cycles by a clear %0d cycles after the last one that left it set",
                             name,
                             pulse_at[key],
                             key - last_held
                             ));
      end
    end
    require(!bad_order, $sformatf(
            "irq_pending: %s held after a clear that came earlier had cleared it", name));
    require(held_seen && cleared_seen && first_clear == last_held + 1, $sformatf(
            "irq_pending: %s sweep did not cross the set cycle (last held %0d, first cleared %0d)",
            name,
            last_held,
            first_clear
            ));
    $display(
        "irq_pending: %s rose %0d to %0d cycles after the anchor in %0d trials, a clear handshake %0d cycles before the rise left it set, one %0d cycles before cleared it after %0d cycle",
        name, rise_low, rise_high, trials, STEP_BIAS - last_held, STEP_BIAS - first_clear,
        cleared_seen ? pulse_at[first_clear] : 0);
  endtask

  task automatic irq_pending();
    cpu.wait_init();
    require(env.vif.irq === 1'b0, "irq_pending: irq high after reset");
    expect_pending_bits(3'b000, "after reset");
    fill_overflow();
    pending_matrix();
    clear_causes();

    // Status available clears only with the last status
    set_enable(3'b001);
    cause(IRQ_STATUS_AVAILABLE);
    cause(IRQ_STATUS_AVAILABLE);
    expect_pending_bits(3'b001, "with two statuses waiting");
    begin
      bit got;
      cpu.collect(got);
      env.wait_cycles(3);
      require(got && env.vif.irq === 1'b1, "irq_pending: irq fell with one status left");
      expect_pending_bits(3'b001, "with one status left");
      cpu.collect(got);
      env.wait_cycles(3);
      require(got && env.vif.irq === 1'b0, "irq_pending: irq high after the last status was read");
      expect_pending_bits(3'b000, "after the last status was read");
    end
    set_enable(3'b000);

    collision_sweep(IRQ_INVALID, "INVALID");
    collision_sweep(IRQ_FULL, "FULL");
    collision_sweep(IRQ_STATUS_AVAILABLE, "status available");
    clear_causes();
    $display("irq_pending: %0d cycles with IRQ_ENABLE zero and irq low, %0d commands, %0d commits",
             irq_low_cycles, cpu.pushed, env.epochs.done);
  endtask

  // RESET
  // The push held across the release finds the staging registers at zero, so it is opcode 0 with
  // tag 0 and must come back INVALID.
  task automatic accesses_across_release(output logic [CSR_DATA_W-1:0] state);
    chn_tb_cmd first = command(4'd0);
    longint aw_cycle = -1;
    longint w_cycle = -1;
    longint ar_cycle = -1;
    bit b_seen = 1'b0;
    bit r_seen = 1'b0;
    logic [1:0] bresp;
    logic [1:0] rresp;
    int unsigned waited = 0;

    first.tag = 8'd0;
    cpu.outstanding.push_back(first);
    cpu.bus.get(1);
    env.vif.s_axil_awvalid = 1'b1;
    env.vif.s_axil_awaddr  = REG_CMD_PUSH;
    env.vif.s_axil_wvalid  = 1'b1;
    env.vif.s_axil_wdata   = 32'h1;
    env.vif.s_axil_wstrb   = 4'hF;
    env.vif.s_axil_bready  = 1'b1;
    env.vif.s_axil_arvalid = 1'b1;
    env.vif.s_axil_araddr  = REG_STATE;
    env.vif.s_axil_rready  = 1'b1;
    env.release_reset();
    release_cycle = env.vif.cycle;
    first_tready_cycle = -1;
    first_irq_cycle = -1;
    watch_release = 1'b1;

    while (!(b_seen && r_seen) && waited < 64) begin
      @(posedge env.vif.clk);
      waited++;
      if (aw_cycle < 0 && env.vif.s_axil_awready === 1'b1) begin
        aw_cycle = longint'(env.vif.cycle);
        env.vif.s_axil_awvalid <= 1'b0;
      end
      if (w_cycle < 0 && env.vif.s_axil_wready === 1'b1) begin
        w_cycle = longint'(env.vif.cycle);
        env.vif.s_axil_wvalid <= 1'b0;
      end
      if (ar_cycle < 0 && env.vif.s_axil_arready === 1'b1) begin
        ar_cycle = longint'(env.vif.cycle);
        env.vif.s_axil_arvalid <= 1'b0;
      end
      if (!b_seen && aw_cycle >= 0 && w_cycle >= 0 && longint'(env.vif.cycle) > aw_cycle &&
          longint'(env.vif.cycle) > w_cycle && env.vif.s_axil_bvalid === 1'b1) begin
        b_seen = 1'b1;
        bresp  = env.vif.s_axil_bresp;
        env.vif.s_axil_bready <= 1'b0;
      end
      if (!r_seen && ar_cycle >= 0 && longint'(env.vif.cycle) > ar_cycle &&
          env.vif.s_axil_rvalid === 1'b1) begin
        r_seen = 1'b1;
        state  = env.vif.s_axil_rdata;
        rresp  = env.vif.s_axil_rresp;
        env.vif.s_axil_rready <= 1'b0;
      end
    end
    cpu.pushed++;
    cpu.bus.put(1);

    if (!(b_seen && r_seen)) begin
      chn_tb_report::error($sformatf(
                           "%s: accesses held across the release got no response (aw %0d w %0d ar %0d)",
                           env.test_name,
                           aw_cycle,
                           w_cycle,
                           ar_cycle
                           ));
      return;
    end
    $display(
        "%s: after the release, write handshake in cycle %0d and %0d, read handshake in cycle %0d",
        env.test_name, aw_cycle - longint'(release_cycle), w_cycle - longint'(release_cycle),
        ar_cycle - longint'(release_cycle));
    require(
        aw_cycle - longint'(release_cycle) <= 3 && w_cycle - longint'(release_cycle) <= 3 &&
            ar_cycle - longint'(release_cycle) <= 3,
        $sformatf("%s: AXI4-Lite ready more than three cycles after the release", env.test_name));
    require(bresp == RESP_OKAY && rresp == RESP_OKAY, $sformatf(
            "%s: responses %0d and %0d to the first accesses", env.test_name, bresp, rresp));
    require(
        !state[STATE_INIT_DONE] && state[7:4] == 4'd0 && !state[STATE_BUSY] &&
            state[STATE_STATUS_LEVEL_LSB+:5] == 0 && !state[STATE_GENERATION],
        $sformatf("%s: STATE %08h in the first cycle after reset", env.test_name, state));
  endtask

  // STATE during initialization
  task automatic poll_initialization(int unsigned commands, output int unsigned polls);
    logic [CSR_DATA_W-1:0] state;
    polls = 0;
    forever begin
      cpu.read_reg(REG_STATE, state);
      if (state[STATE_INIT_DONE]) begin
        break;
      end
      polls++;
      if (first_tready_cycle >= 0 && first_tready_cycle <= longint'(cpu.read_address_cycle)) begin
        chn_tb_report::error($sformatf(
                             "%s: s_hdr_tready high in cycle %0d, before STATE showed the initialization done",
                             env.test_name,
                             first_tready_cycle - longint'(release_cycle)
                             ));
      end
      if (state[7:4] != 4'd0 || state[STATE_BUSY] || state[STATE_STATUS_LEVEL_LSB+:5] != 0 ||
          32'(state[STATE_CMD_LEVEL_LSB+:4]) != commands) begin
        chn_tb_report::error($sformatf(
                             "%s: STATE %08h during initialization with %0d commands pushed",
                             env.test_name,
                             state,
                             commands
                             ));
      end
    end
  endtask

  task automatic reset_and_check(string when);
    logic [CSR_DATA_W-1:0] state;
    logic [CSR_DATA_W-1:0] value;
    int unsigned polls;
    int unsigned commands = 1;
    int unsigned words[$];
    chn_tb_cmd set_cmd;
    bit pending_in_init = 1'b0;

    watch_release = 1'b0;
    env.assert_reset();
    #1;
    check_ports_in_reset("just after rst_n fell");
    counted.indexes.delete();
    env.sink.stall_permille = 0;
    env.sink.long_stall_ppm = 0;
    if (env.source.idle()) begin
      send(stimulus.random_valid());
    end
    env.wait_cycles($urandom_range(2, 12));
    accesses_across_release(state);

    // While the tables initialize
    cpu.read_reg(REG_IRQ_ENABLE, value);
    require(value[2:0] == 3'b000, $sformatf("%s: IRQ_ENABLE %08h after reset", env.test_name, value
            ));
    cpu.read_reg(REG_IRQ_PENDING, value);
    cpu.read_reg(REG_STATE, state);
    if (!state[STATE_INIT_DONE]) begin
      pending_in_init = 1'b1;
      require(value[2:0] == 3'b000, $sformatf(
              "%s: IRQ_PENDING %08h after reset", env.test_name, value));
    end
    expect_reg(REG_CMD_DESC_LO, '1, 32'h0, "CMD_DESC_LO after reset");
    expect_reg(REG_CMD_DESC_HI, '1, 32'h0, "CMD_DESC_HI after reset");
    expect_reg(REG_CMD_CTRL, '1, 32'h0, "CMD_CTRL after reset");
    cpu.write_reg(REG_IRQ_ENABLE, 32'h1);
    set_cmd = command(OP_SET_TUPLE, env.num_tables - 1, '0, make_desc(16, 16));
    cpu.stage_and_push(set_cmd, RESP_OKAY);
    commands++;
    poll_initialization(commands, polls);
    cpu.sync();
    expect_code(set_cmd, ST_OK);
    env.wait_cycles(4);
    require(first_tready_cycle >= longint'(release_cycle + env.rows_per_way), $sformatf(
            "%s: s_hdr_tready high %0d cycles after the release, initialization takes %0d",
            env.test_name,
            first_tready_cycle - longint'(release_cycle),
            env.rows_per_way
            ));
    require(first_tready_offered, $sformatf(
            "%s: no header offered when s_hdr_tready rose", env.test_name));
    require(first_irq_cycle >= longint'(release_cycle + env.rows_per_way), $sformatf(
            "%s: status available raised %0d cycles after the release, during initialization",
            env.test_name,
            first_irq_cycle - longint'(release_cycle)
            ));
    $display(
        "%s (%s): %0d cycles in reset checked, s_hdr_tready rose %0d cycles after the release, first status %0d cycles after, %0d STATE reads during initialization",
        env.test_name, when, reset_cycles_checked, first_tready_cycle - longint'(release_cycle),
        first_irq_cycle - longint'(release_cycle), polls);

    // Reset values
    expect_reg(REG_ID, '1, ID_VALUE, "ID after reset");
    expect_reg(REG_PARAMS, '1, params_value(), "PARAMS after reset");
    expect_reg(REG_STATE, '1, 32'h0000_0011, "STATE after reset and two statuses read");
    expect_reg(REG_KICK_BOUND, '1, KICK_BOUND_RESET, "KICK_BOUND after reset");
    expect_reg(REG_EXC_ACTION, '1, EXC_ACTION_RESET, "EXC_ACTION after reset");
    expect_reg(REG_IRQ_PENDING, '1, 32'h4, "IRQ_PENDING after reset and one INVALID status");
    expect_reg(REG_IRQ_ENABLE, '1, 32'h1, "IRQ_ENABLE after the write of 1");
    expect_reg(REG_STATUS_POP, '1, 32'h0, "STATUS_POP after reset and two statuses read");
    for (int unsigned index = 0; index < CMD_KEY_WORDS; index++) begin
      expect_reg(REG_CMD_KEY0 + 12'(4 * index), '1, 32'h0, $sformatf("CMD_KEY%0d after reset", index
                 ));
    end
    expect_reg(REG_CMD_RULE, '1, 32'h0, "CMD_RULE after reset");
    for (int unsigned table_num = 0; table_num < MAX_TABLES; table_num++) begin
      expect_reg(REG_TABLE_DESC + 12'(8 * table_num), '1, model.table_desc[table_num][31:0],
                 $sformatf("TABLE_DESC %0d low word after reset", table_num));
      expect_reg(REG_TABLE_DESC + 12'(8 * table_num + 4), '1, {
                 28'h0, model.table_desc[table_num][DESC_W-1:32]}, $sformatf(
                 "TABLE_DESC %0d high word after reset", table_num));
    end
    expect_reg(REG_COUNT_HI, '1, 32'h0, "COUNT_HI after reset");
    cpu.write_reg(REG_IRQ_PENDING, 32'h4);
    env.wait_cycles(3);
    require(env.vif.irq === 1'b0, $sformatf("%s: irq high after reset with no status", env.test_name
            ));
    all_words(words);
    check_counters(words, {"after reset ", when});
    check_occupancy({"after reset ", when});
    if (!pending_in_init) begin
      chn_tb_report::note($sformatf(
                          "%s: initialization ended before IRQ_PENDING was read", env.test_name));
    end
  endtask

  // Rules from before the reset
  task automatic check_tables_empty(model_rule_t old_rules[$], desc_t old_desc[MAX_TABLES],
                                    string when);
    bit used[MAX_TABLES];
    flow_t old_flows[$];
    int unsigned reinserted = 0;
    chn_tb_cmd cmd;
    foreach (used[index]) begin
      used[index] = 1'b0;
    end
    foreach (old_rules[index]) begin
      if (!old_rules[index].overflow) begin
        used[old_rules[index].table_num] = 1'b1;
      end
    end
    for (int unsigned table_num = 0; table_num < env.num_tables - 1; table_num++) begin
      if (used[table_num]) begin
        cmd = command(OP_SET_TUPLE, table_num, '0, old_desc[table_num]);
        cpu.push(cmd);
        cpu.sync();
        expect_code(cmd, ST_OK);
      end
    end

    // Headers of the old rules miss while nothing is committed
    foreach (old_rules[index]) begin
      if (!old_rules[index].overflow && flow_of[old_rules[index].table_num].exists(
              old_rules[index].value
          )) begin
        old_flows.push_back(flow_of[old_rules[index].table_num][old_rules[index].value]);
      end
    end
    old_flows.shuffle();
    while (old_flows.size() > 64) begin
      void'(old_flows.pop_back());
    end
    foreach (old_flows[index]) begin
      send(flows.header(old_flows[index], "old rule"));
    end
    drain_all();

    fill_overflow();
    foreach (old_rules[index]) begin
      if (!old_rules[index].overflow && old_rules[index].table_num < env.num_tables - 1 &&
          reinserted < 64) begin
        cmd = command(
            OP_TABLE_INSERT,
            old_rules[index].table_num,
            old_rules[index].value,
            '0,
            32'(old_rules[index].rule_priority),
            32'(old_rules[index].rule_index)
        );
        cpu.push(cmd);
        reinserted++;
      end
    end
    cpu.sync();
    commit();
    foreach (old_flows[index]) begin
      send(flows.header(old_flows[index], "reinserted rule"));
    end
    drain_all();
    check_occupancy({"after rules were inserted again ", when});
    $display("%s (%s): %0d old headers sent before and after %0d rules were inserted again",
             env.test_name, when, old_flows.size(), reinserted);
  endtask

  function void table_rules(int unsigned table_num, ref model_rule_t rules[$]);
    foreach (model.pending.rules[index]) begin
      if (!model.pending.rules[index].overflow && model.pending.rules[index].table_num == table_num) begin
        rules.push_back(model.pending.rules[index]);
      end
    end
  endfunction

  // Table load in permille
  task automatic load_table(int unsigned table_num, int unsigned permille);
    int unsigned target = model.table_capacity() * permille / 1000;
    int unsigned guard = 0;
    while (model.table_taken[table_num] < target && guard < 4 * model.table_capacity()) begin
      repeat (8) begin
        cpu.push(insert_cmd(table_num, flows.random_flow(), 1'b1));
        guard++;
      end
      cpu.sync();
    end
  endtask

  task automatic command_stream(int unsigned table_num);
    model_rule_t rules[$];
    forever begin
      if ($urandom_range(0, 5) == 0) begin
        rules.delete();
        table_rules(table_num, rules);
        if (rules.size() != 0) begin
          cpu.push(delete_cmd(table_num, rules[$urandom_range(0, rules.size()-1)].value, 1'b1));
        end
      end
      cpu.push(insert_cmd(table_num, flows.random_flow(), 1'b1));
    end
  endtask

  function void aim_at(int unsigned table_num);
    model_rule_t rules[$];
    hot.delete();
    warm.delete();
    table_rules(table_num, rules);
    foreach (rules[index]) begin
      if (flow_of[table_num].exists(rules[index].value)) begin
        hot.push_back(flow_of[table_num][rules[index].value]);
      end
    end
  endfunction

  task automatic reset_midtraffic();
    int unsigned kick_table = 0;
    int unsigned other_table = 1;
    int unsigned attempts = 0;
    int unsigned words[$];
    model_rule_t old_rules[$];
    desc_t old_desc[MAX_TABLES];
    logic [CSR_DATA_W-1:0] state;
    logic [3:0] state_seen;
    process stream;
    int unsigned in_flight;
    bit results_waiting;
    bit header_offered;
    chn_tb_cmd cmd;

    env.source.gap_permille = 50;
    env.sink.stall_permille = 50;
    cpu.wait_init();

    // RESET ALONE
    push(OP_SET_TUPLE, kick_table, '0, make_desc(32, 0));
    push(OP_SET_TUPLE, other_table, '0, flows.wide_desc());
    repeat (24) begin
      cpu.push(insert_cmd(kick_table, flows.random_flow(), 1'b1));
      cpu.push(insert_cmd(other_table, flows.random_flow(), 1'b1));
    end
    fill_overflow();
    cmd = full_cmd();
    cpu.push(cmd);
    cpu.push(command(4'd0));
    cpu.sync();
    expect_code(cmd, ST_FULL);
    commit();
    cpu.write_reg(REG_KICK_BOUND, 7);
    random_exc_action();
    cpu.write_reg(REG_IRQ_ENABLE, 32'h7);
    for (int unsigned index = 0; index < STAGE_WORDS; index++) begin
      cpu.write_reg(REG_CMD_KEY0 + 12'(4 * index), $urandom);
    end
    cpu.forget_staging();
    aim_at(kick_table);
    repeat (300) begin
      send(next_header());
    end
    drain_all();
    cpu.push(command(OP_TABLE_DELETE, kick_table, ipv4_key(32'h0102_0304)));
    wait_status_level();
    env.wait_cycles(3);
    require(env.vif.irq === 1'b1, "reset_midtraffic: irq low before the reset");
    old_rules = model.committed[$].rules;
    old_desc  = model.table_desc;
    reset_and_check("alone");
    check_tables_empty(old_rules, old_desc, "alone");

    // RESET UNDER TRAFFIC
    // A table at 90% load takes inserts under back-to-back headers, which gives long kick paths.
    cmd = command(OP_SET_TUPLE, kick_table + 2, '0, make_desc(32, 0));
    cpu.push(cmd);
    cpu.sync();
    expect_code(cmd, ST_OK);
    kick_table = kick_table + 2;
    cpu.write_reg(REG_KICK_BOUND, KICK_BOUND_RESET);
    load_table(kick_table, 900);
    cpu.write_reg(REG_KICK_BOUND, 100);
    random_exc_action();
    cpu.write_reg(REG_IRQ_ENABLE, 32'h7);
    cpu.push(command(4'd0));
    commit();
    aim_at(kick_table);
    hot_permille = 800;
    miss_permille = 100;
    env.source.gap_permille = 0;
    env.sink.stall_permille = 0;
    start_traffic();
    env.wait_cycles(500);
    fork
      begin
        stream = process::self();
        command_stream(kick_table);
      end
    join_none

    state_seen = 4'd0;
    while (attempts < 200) begin
      attempts++;
      for (int unsigned poll = 0; poll < 1000; poll++) begin
        cpu.read_reg(REG_STATE, state);
        if (state[7:4] inside {4'd3, 4'd4}) begin
          break;
        end
      end
      env.sink.stall_permille = 1000;
      env.wait_cycles($urandom_range(6, 30));
      cpu.read_reg(REG_STATE, state);
      if (state[7:4] inside {4'd3, 4'd4}) begin
        state_seen = state[7:4];
        break;
      end
      env.sink.stall_permille = 0;
      env.wait_cycles($urandom_range(20, 200));
    end
    require(state_seen != 0, "reset_midtraffic: no kick search or move seen before the reset");
    stream.kill();
    in_flight = env.source.accepted - env.sink.taken;
    results_waiting = env.vif.m_res_tvalid === 1'b1 && env.vif.m_res_tready !== 1'b1;
    header_offered = env.vif.s_hdr_tvalid === 1'b1;
    $display(
        "reset_midtraffic: reset with engine state %0d, %0d commands in the FIFO, %0d outstanding in the CPU model, %0d headers without a result, results waiting %0d, header offered %0d, after %0d attempts",
        state_seen, state[STATE_CMD_LEVEL_LSB+:4], cpu.outstanding.size(), in_flight,
        results_waiting, header_offered, attempts);
    require(
        state[STATE_CMD_LEVEL_LSB+:4] != 0 && in_flight != 0 && results_waiting && header_offered,
        "reset_midtraffic: not everything was in flight at the reset");
    if (state_seen != 0) begin
      env.vif.reset_in_kick_count++;
    end
    if (state[STATE_CMD_LEVEL_LSB+:4] != 0 && in_flight != 0 && results_waiting && header_offered)
    begin
      env.vif.reset_in_flight_count++;
    end
    old_rules = model.committed[$].rules;
    old_desc  = model.table_desc;
    reset_and_check("under traffic");
    stop_traffic();
    check_tables_empty(old_rules, old_desc, "under traffic");

    // Traffic after the reset with updates under it
    aim_at(kick_table);
    start_traffic();
    repeat (20) begin
      env.wait_cycles($urandom_range(50, 200));
      repeat (4) begin
        cpu.push(insert_cmd(kick_table, flows.random_flow(), 1'b1));
      end
      commit();
      aim_at(kick_table);
    end
    stop_traffic();
    quiesce_all();
    all_words(words);
    check_counters(words, "after traffic that followed the reset");
    check_counter_sums("after traffic that followed the reset");
    check_occupancy("at the end");
    $display("reset_midtraffic: %0d headers dropped by the resets, %0d results checked",
             env.dropped, counted.checked);
    counter_figures("reset_midtraffic");
  endtask
endclass
