// COUNTER BLOCK
localparam logic [CSR_ADDR_W-1:0] REG_COUNT_HI = 12'h200;
localparam logic [CSR_ADDR_W-1:0] REG_OCCUPANCY = 12'h300;
localparam int unsigned COUNT_WORDS = 64;
localparam int unsigned COUNT_WORD_PKT = 1;
localparam int unsigned COUNT_WORD_MISS = 2;
localparam int unsigned COUNT_WORD_EXC = 8;
localparam int unsigned COUNT_WORD_MATCH = 16;
localparam int unsigned COUNT_WORD_SPILL = 48;

class chn_tb_ref_model;
  int unsigned num_tables;
  int unsigned rows_per_way;
  int unsigned overflow_entries;

  desc_t table_desc[MAX_TABLES];
  chn_tb_rule_list pending;
  chn_tb_rule_list committed[$];  // list seen after each commit, index 0 is the empty reset set
  logic [CSR_DATA_W-1:0] exc_action;

  // A deleted committed rule keeps its slot until the next commit. A rule
  // inserted and deleted again before a commit frees its slot at once.
  int unsigned overflow_release[$];
  int unsigned table_taken[MAX_TABLES];
  int unsigned table_release[MAX_TABLES];

  // COVERAGE COUNTS
  int unsigned code_count[8];
  int unsigned spilled_count;
  int unsigned decided_count[6];  // hits by the rule that decided them, see decided_by

  // COUNTER EVENTS
  // Expected result words in the order the sink took them, and the SPILLED statuses popped per
  // table. Words of the counter block are numbered from COUNT_HI at word 0.
  longint unsigned taken_cycle[$];
  result_t taken_result[$];
  int unsigned table_spills[MAX_TABLES];

  function new(int unsigned num_tables, int unsigned rows_per_way, int unsigned overflow_entries);
    this.num_tables = num_tables;
    this.rows_per_way = rows_per_way;
    this.overflow_entries = overflow_entries;
    reset();
  endfunction

  function void reset();
    chn_tb_rule_list empty = new();
    pending = new();
    committed.delete();
    committed.push_back(empty);
    exc_action = EXC_ACTION_RESET;
    foreach (table_desc[index]) begin
      table_desc[index] = '0;
      table_taken[index] = 0;
      table_release[index] = 0;
    end
    overflow_release.delete();
    foreach (code_count[index]) begin
      code_count[index] = 0;
    end
    spilled_count = 0;
    taken_cycle.delete();
    taken_result.delete();
    foreach (table_spills[index]) begin
      table_spills[index] = 0;
    end
  endfunction

  function int unsigned resolved_commits();
    return committed.size() - 1;
  endfunction

  function bit overflow_held(chn_tb_rule_list list, int unsigned entry);
    foreach (list.rules[index]) begin
      if (list.rules[index].overflow && list.rules[index].entry == entry) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit overflow_released(int unsigned entry);
    foreach (overflow_release[index]) begin
      if (overflow_release[index] == entry) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit overflow_taken(int unsigned entry);
    return overflow_held(pending, entry) || overflow_released(entry);
  endfunction

  function int unsigned free_overflow();
    int unsigned count = 0;
    for (int unsigned entry = 0; entry < overflow_entries; entry++) begin
      if (!overflow_taken(entry)) begin
        count++;
      end
    end
    return count;
  endfunction

  function int unsigned table_capacity();
    return WAYS * SLOTS_PER_ROW * rows_per_way;
  endfunction

  // STATUS CHECKS
  local function void fail(chn_tb_cmd cmd, status_t status, string why);
    chn_tb_report::error($sformatf("status of %s: %s (status %08h %s)", cmd.text(), why, status,
                                   code_name(status.code)));
  endfunction

  local function void expect_code(chn_tb_cmd cmd, status_t status, logic [3:0] code);
    if (status.code != code) begin
      fail(cmd, status, $sformatf("expected %s", code_name(code)));
    end
  endfunction

  local function void expect_no_location(chn_tb_cmd cmd, status_t status);
    if (status.overflow || status.way || status.slot != 0 || status.row != 0) begin
      fail(cmd, status, "location must be zero");
    end
  endfunction

  // The table field is the command's table for the table commands, else zero.
  local function void expect_table_field(chn_tb_cmd cmd, status_t status);
    if (cmd.opcode inside {OP_TABLE_INSERT, OP_TABLE_DELETE, OP_SET_TUPLE}) begin
      if (status.table_num != cmd.table_num) begin
        fail(cmd, status, "table field differs from the command's table");
      end
    end else if (status.table_num != 0) begin
      fail(cmd, status, "table field set for a command without a table");
    end
  endfunction

  local function void expect_table_location(chn_tb_cmd cmd, status_t status);
    if (status.overflow || 32'(status.row) >= rows_per_way) begin
      fail(cmd, status, "expected a table location in the command's table");
    end
  endfunction

  local function void expect_overflow_location(chn_tb_cmd cmd, status_t status, int entry);
    if (!status.overflow || 32'(status.row) >= overflow_entries) begin
      fail(cmd, status, "expected an overflow location");
    end else if (entry >= 0 && 32'(status.row) != entry) begin
      fail(cmd, status, $sformatf("expected overflow entry %0d", entry));
    end
  endfunction

  local function void add_rule(bit overflow, int unsigned table_num, int unsigned entry, desc_t desc,
                               chn_tb_cmd cmd);
    model_rule_t rule;
    rule.overflow = overflow;
    rule.table_num = table_num;
    rule.entry = entry;
    rule.desc = desc;
    rule.mask = desc_mask(desc);
    rule.value = cmd.key & rule.mask;
    rule.rule_priority = cmd.rule_priority;
    rule.rule_index = cmd.rule_index;
    rule.fresh = 1'b1;
    rule.spilled = overflow && cmd.opcode == OP_TABLE_INSERT;
    pending.rules.push_back(rule);
  endfunction

  local function void take_overflow(chn_tb_cmd cmd, status_t status);
    int unsigned entry = 32'(status.row);
    if (entry >= overflow_entries) begin
      return;
    end
    if (overflow_held(pending, entry)) begin
      fail(cmd, status, $sformatf("overflow entry %0d holds a pending rule", entry));
    end else if (overflow_released(entry) && overflow_held(committed[$], entry)) begin
      fail(cmd, status, $sformatf("overflow entry %0d still holds a committed rule deleted since the last commit",
                                  entry));
    end
  endfunction

  local function void release_overflow(model_rule_t rule);
    if (!rule.fresh) begin
      overflow_release.push_back(rule.entry);
    end
  endfunction

  // Applies a command with the status the block returned, checking every field the
  // specification fixes.
  function void apply(chn_tb_cmd cmd, status_t status);
    int unsigned table_num = 32'(cmd.table_num);
    key_t value;
    int found;

    if (status.reserved != 0) begin
      fail(cmd, status, "reserved bits set");
    end
    expect_table_field(cmd, status);
    code_count[status.code[2:0]]++;

    case (cmd.opcode)

      OP_TABLE_INSERT: begin
        if (table_num >= num_tables) begin
          expect_code(cmd, status, ST_INVALID);
          expect_no_location(cmd, status);
          return;
        end
        value = cmd.key & desc_mask(table_desc[table_num]);
        if (pending.find_table(table_num, value) >= 0 ||
            pending.find_overflow(table_desc[table_num], value) >= 0) begin
          expect_code(cmd, status, ST_DUPLICATE);
          expect_no_location(cmd, status);
          return;
        end
        case (status.code)
          ST_OK: begin
            expect_table_location(cmd, status);
            if (table_taken[table_num] >= table_capacity()) begin
              fail(cmd, status, "OK on a table with every slot taken");
            end
            table_taken[table_num]++;
            add_rule(1'b0, table_num, 0, table_desc[table_num], cmd);
          end
          ST_SPILLED: begin
            expect_overflow_location(cmd, status, -1);
            take_overflow(cmd, status);
            add_rule(1'b1, table_num, 32'(status.row), table_desc[table_num], cmd);
            spilled_count++;
            table_spills[table_num]++;
          end
          ST_FULL: begin
            expect_no_location(cmd, status);
            if (free_overflow() != 0) begin
              fail(cmd, status, $sformatf("FULL while %0d overflow entries are free", free_overflow()));
            end
          end
          default: fail(cmd, status, "expected OK, SPILLED or FULL");
        endcase
      end

      OP_TABLE_DELETE: begin
        if (table_num >= num_tables) begin
          expect_code(cmd, status, ST_INVALID);
          expect_no_location(cmd, status);
          return;
        end
        value = cmd.key & desc_mask(table_desc[table_num]);
        found = pending.find_table(table_num, value);
        if (found >= 0) begin
          expect_code(cmd, status, ST_OK);
          expect_table_location(cmd, status);
          if (pending.rules[found].fresh) begin
            table_taken[table_num]--;
          end else begin
            table_release[table_num]++;
          end
          pending.rules.delete(found);
          return;
        end
        found = pending.find_overflow(table_desc[table_num], value);
        if (found >= 0) begin
          expect_code(cmd, status, ST_OK);
          expect_overflow_location(cmd, status, pending.rules[found].entry);
          release_overflow(pending.rules[found]);
          pending.rules.delete(found);
          return;
        end
        expect_code(cmd, status, ST_ABSENT);
        expect_no_location(cmd, status);
      end

      OP_OVF_INSERT: begin
        if (!desc_legal(cmd.desc)) begin
          expect_code(cmd, status, ST_INVALID);
          expect_no_location(cmd, status);
          return;
        end
        value = cmd.key & desc_mask(cmd.desc);
        if (pending.find_overflow(cmd.desc, value) >= 0) begin
          expect_code(cmd, status, ST_DUPLICATE);
          expect_no_location(cmd, status);
        end else if (free_overflow() == 0) begin
          expect_code(cmd, status, ST_FULL);
          expect_no_location(cmd, status);
        end else begin
          expect_code(cmd, status, ST_OK);
          expect_overflow_location(cmd, status, -1);
          if (status.code == ST_OK) begin
            take_overflow(cmd, status);
            add_rule(1'b1, 0, 32'(status.row), cmd.desc, cmd);
          end
        end
      end

      OP_OVF_DELETE: begin
        if (!desc_legal(cmd.desc)) begin
          expect_code(cmd, status, ST_INVALID);
          expect_no_location(cmd, status);
          return;
        end
        value = cmd.key & desc_mask(cmd.desc);
        found = pending.find_overflow(cmd.desc, value);
        if (found >= 0) begin
          expect_code(cmd, status, ST_OK);
          expect_overflow_location(cmd, status, pending.rules[found].entry);
          release_overflow(pending.rules[found]);
          pending.rules.delete(found);
        end else begin
          expect_code(cmd, status, ST_ABSENT);
          expect_no_location(cmd, status);
        end
      end

      OP_SET_TUPLE: begin
        if (table_num >= num_tables || !desc_legal(cmd.desc) || pending.table_holds(table_num) ||
            committed[$].table_holds(table_num)) begin
          expect_code(cmd, status, ST_INVALID);
        end else begin
          expect_code(cmd, status, ST_OK);
          table_desc[table_num] = cmd.desc;
        end
        expect_no_location(cmd, status);
      end

      OP_COMMIT: begin
        expect_code(cmd, status, ST_OK);
        expect_no_location(cmd, status);
        foreach (pending.rules[index]) begin
          pending.rules[index].fresh = 1'b0;
        end
        committed.push_back(pending.copy());
        overflow_release.delete();
        foreach (table_release[index]) begin
          table_taken[index] -= table_release[index];
          table_release[index] = 0;
        end
      end

      default: begin
        expect_code(cmd, status, ST_INVALID);
        expect_no_location(cmd, status);
      end
    endcase
  endfunction

  // LOOKUP
  static function bit better(model_rule_t a, model_rule_t b);
    int unsigned source_a = a.overflow ? OVERFLOW_SOURCE : a.table_num;
    int unsigned source_b = b.overflow ? OVERFLOW_SOURCE : b.table_num;
    if (a.rule_priority != b.rule_priority) begin
      return a.rule_priority > b.rule_priority;
    end
    if (a.rule_index != b.rule_index) begin
      return a.rule_index < b.rule_index;
    end
    if (source_a != source_b) begin
      return source_a < source_b;
    end
    return a.entry < b.entry;
  endfunction

  function result_t expected(int unsigned epoch, key_t key, logic [2:0] exc_class,
                             logic [CSR_DATA_W-1:0] action_reg);
    result_t result = '0;
    chn_tb_rule_list list = committed[epoch];
    int best = -1;
    result.generation = epoch[0];
    result.exc_class = exc_class;
    if (exc_class != 0) begin
      result.action = action_reg[2*exc_class+:2];
    end
    if (result.action != ACTION_CLASSIFY) begin
      return result;
    end
    foreach (list.rules[index]) begin
      if ((key & list.rules[index].mask) == list.rules[index].value) begin
        if (best < 0 || better(list.rules[index], list.rules[best])) begin
          best = index;
        end
      end
    end
    if (best >= 0) begin
      result.hit = 1'b1;
      result.rule_index = list.rules[best].rule_index;
      result.rule_priority = list.rules[best].rule_priority;
      result.source = list.rules[best].overflow ? 5'(OVERFLOW_SOURCE) : 5'(list.rules[best].table_num);
    end
    return result;
  endfunction

  // TIE-BREAKS
  // The first rule that tells the winner from the best other matching rule: 0 no other rule
  // matched, 1 priority, 2 rule index, 3 table number, 4 table over overflow, 5 overflow entry.
  static function int unsigned decided_by(model_rule_t best, model_rule_t second);
    if (best.rule_priority != second.rule_priority) return 1;
    if (best.rule_index != second.rule_index) return 2;
    if (!best.overflow && !second.overflow) return 3;
    if (!best.overflow) return 4;
    return 5;
  endfunction

  function void count_decision(int unsigned epoch, key_t key);
    chn_tb_rule_list list = committed[epoch];
    int best = -1;
    int second = -1;
    foreach (list.rules[index]) begin
      if ((key & list.rules[index].mask) != list.rules[index].value) begin
        continue;
      end
      if (best < 0 || better(list.rules[index], list.rules[best])) begin
        second = best;
        best = index;
      end else if (second < 0 || better(list.rules[index], list.rules[second])) begin
        second = index;
      end
    end
    if (best >= 0) begin
      decided_count[second < 0 ? 0 : decided_by(list.rules[best], list.rules[second])]++;
    end
  endfunction

  // COUNTERS
  function void count_result(longint unsigned cycle, result_t result);
    taken_cycle.push_back(cycle);
    taken_result.push_back(result);
  endfunction

  static function bit counts(int unsigned word, result_t result);
    if (word == COUNT_WORD_PKT) begin
      return 1'b1;
    end
    if (word == COUNT_WORD_MISS) begin
      return result.action == ACTION_CLASSIFY && !result.hit;
    end
    if (word >= COUNT_WORD_EXC && word < COUNT_WORD_EXC + 8) begin
      return 32'(result.exc_class) == word - COUNT_WORD_EXC;
    end
    if (word >= COUNT_WORD_MATCH && word <= COUNT_WORD_MATCH + OVERFLOW_SOURCE) begin
      return result.hit && 32'(result.source) == word - COUNT_WORD_MATCH;
    end
    return 1'b0;
  endfunction

  // Value of a counter word for a read whose address handshake is in cycle before_cycle. The
  // spill counters give the statuses popped so far, whatever the cycle.
  function longint unsigned counter(int unsigned word, longint unsigned before_cycle);
    longint unsigned total = 0;
    if (word >= COUNT_WORD_SPILL) begin
      return (word - COUNT_WORD_SPILL < num_tables) ? longint'(table_spills[word-COUNT_WORD_SPILL]) : 0;
    end
    foreach (taken_cycle[index]) begin
      if (taken_cycle[index] >= before_cycle) begin
        break;
      end
      if (counts(word, taken_result[index])) begin
        total++;
      end
    end
    return total;
  endfunction

  // Occupied slots of a table, or of the overflow array for table_num 16.
  function int unsigned occupancy(int unsigned table_num);
    if (table_num == OVERFLOW_SOURCE) begin
      return overflow_entries - free_overflow();
    end
    return (table_num < num_tables) ? table_taken[table_num] : 0;
  endfunction
endclass
