// FLOWS
typedef struct packed {
  logic                 ipv6;
  logic [ADDR_W-1:0]    src_addr;
  logic [ADDR_W-1:0]    dst_addr;
  logic [7:0]           protocol;
  logic [L4_W-1:0]      src_port;
  logic [L4_W-1:0]      dst_port;
  logic [IN_PORT_W-1:0] in_port;
} flow_t;

class chn_tb_flows;
  chn_tb_stimulus stimulus;
  chn_tb_header built[flow_t];

  function new(chn_tb_stimulus stimulus);
    this.stimulus = stimulus;
  endfunction

  function flow_t random_flow();
    flow_t flow;
    flow.ipv6 = 1'($urandom_range(0, 1));
    flow.src_addr = {$urandom, $urandom, $urandom, $urandom};
    flow.dst_addr = {$urandom, $urandom, $urandom, $urandom};
    if (!flow.ipv6) begin
      flow.src_addr[ADDR_W-33:0] = '0;
      flow.dst_addr[ADDR_W-33:0] = '0;
    end
    flow.protocol = $urandom_range(0, 1) ? chn_frame_pkg::PROTO_TCP : chn_frame_pkg::PROTO_UDP;
    flow.src_port = L4_W'($urandom);
    flow.dst_port = L4_W'($urandom);
    flow.in_port = IN_PORT_W'($urandom);
    return flow;
  endfunction

  function key_t key(flow_t flow);
    key_t value = '0;
    value[SRC_ADDR_LSB+:ADDR_W] = flow.src_addr;
    value[DST_ADDR_LSB+:ADDR_W] = flow.dst_addr;
    value[SRC_L4_LSB+:L4_W] = flow.src_port;
    value[DST_L4_LSB+:L4_W] = flow.dst_port;
    value[PROTOCOL_LSB+:PROTOCOL_W] = flow.protocol;
    value[FAMILY_LSB+:FAMILY_W] = flow.ipv6 ? FAMILY_IPV6 : FAMILY_IPV4;
    value[IN_PORT_LSB+:IN_PORT_W] = flow.in_port;
    return value;
  endfunction

  // Frames are built once per flow and copied for every send.
  function chn_tb_header header(flow_t flow, string kind);
    chn_tb_header made;
    chn_frame_pkg::chn_frame frame;
    if (!built.exists(flow)) begin
      frame = stimulus.frame;
      frame.set_defaults();
      frame.ether_type = flow.ipv6 ? chn_frame_pkg::ETHERTYPE_IPV6 : chn_frame_pkg::ETHERTYPE_IPV4;
      frame.src_addr = flow.src_addr;
      frame.dst_addr = flow.dst_addr;
      frame.protocol = flow.protocol;
      frame.src_port = flow.src_port;
      frame.dst_port = flow.dst_port;
      made = stimulus.from_frame("flow", flow.in_port);
      if (made.exc_class != 0 || made.key != key(flow)) begin
        chn_tb_report::error($sformatf("flow frame parses to class %0d key %077h, expected key %077h",
                                       made.exc_class, made.key, key(flow)));
      end
      built[flow] = made;
    end
    made = built[flow].copy();
    made.kind = kind;
    return made;
  endfunction

  // Prefixes long enough that random flows never collide in a table.
  function desc_t wide_desc();
    int unsigned addr_lengths[5] = '{0, 16, 32, 64, 128};
    int unsigned l4_lengths[3] = '{0, 8, 16};
    desc_t desc;
    desc.src_addr_len = 8'($urandom_range(24, 128));
    desc.dst_addr_len = 8'(addr_lengths[$urandom_range(0, 4)]);
    desc.src_l4_len = 5'(l4_lengths[$urandom_range(0, 2)]);
    desc.dst_l4_len = 5'(l4_lengths[$urandom_range(0, 2)]);
    desc.protocol_len = $urandom_range(0, 1) ? 4'd8 : 4'd0;
    desc.family_len = 2'($urandom_range(0, 2));
    desc.in_port_len = 4'($urandom_range(0, 10));
    return desc;
  endfunction
endclass

// SLOT MAP
// Table contents as the statuses tell them. A rule moved by a cuckoo path is known to have left
// the slot the new rule took, and its new slot stays unknown until a delete reports it.
class chn_tb_slot_map;
  int unsigned rows_per_way;
  key_t at[MAX_TABLES][int];  // slot to value
  bit held[MAX_TABLES][int];  // committed rule deleted since the last commit
  int where[MAX_TABLES][key_t];  // value to slot, -1 after a move
  bit fresh[MAX_TABLES][key_t];  // inserted since the last commit
  int unsigned count[MAX_TABLES];  // pending rules in the table
  int unsigned first_victims = 0;
  key_t last_victim;
  bit last_moved;

  function new(int unsigned rows_per_way);
    this.rows_per_way = rows_per_way;
    foreach (count[index]) begin
      count[index] = 0;
    end
  endfunction

  function int slot_of(status_t status);
    return (int'(status.way) * int'(rows_per_way) + int'(status.row)) * SLOTS_PER_ROW +
        int'(status.slot);
  endfunction

  function int bucket_of(int slot);
    return slot / SLOTS_PER_ROW;
  endfunction

  function int unsigned filled(int unsigned table_num, int bucket);
    int unsigned total = 0;
    for (int slot = bucket * SLOTS_PER_ROW; slot < (bucket + 1) * SLOTS_PER_ROW; slot++) begin
      if (at[table_num].exists(slot)) begin
        total++;
      end
    end
    return total;
  endfunction

  // Values in a bucket, held slots left out.
  function void residents(int unsigned table_num, int bucket, ref key_t values[$]);
    for (int slot = bucket * SLOTS_PER_ROW; slot < (bucket + 1) * SLOTS_PER_ROW; slot++) begin
      if (at[table_num].exists(slot) && !held[table_num].exists(slot)) begin
        values.push_back(at[table_num][slot]);
      end
    end
  endfunction

  function void full_buckets(int unsigned table_num, ref int buckets[$]);
    for (int bucket = 0; bucket < int'(WAYS * rows_per_way); bucket++) begin
      if (filled(table_num, bucket) == SLOTS_PER_ROW) begin
        buckets.push_back(bucket);
      end
    end
  endfunction

  local function void forget(int unsigned table_num, key_t value);
    int slot;
    if (where[table_num].exists(value)) begin
      slot = where[table_num][value];
      if (slot >= 0 && at[table_num].exists(slot) && at[table_num][slot] == value) begin
        at[table_num].delete(slot);
        held[table_num].delete(slot);
      end
      where[table_num].delete(value);
    end
  endfunction

  // Called for every command in command order once its status is known.
  function void note(chn_tb_cmd cmd, desc_t table_desc);
    int unsigned table_num = cmd.table_num;
    key_t value = cmd.key & desc_mask(table_desc);
    int slot;
    if (cmd.opcode == OP_COMMIT && cmd.status.code == ST_OK) begin
      for (int unsigned index = 0; index < MAX_TABLES; index++) begin
        if (held[index].first(slot)) begin
          do begin
            at[index].delete(slot);
          end while (held[index].next(slot));
        end
        held[index].delete();
        fresh[index].delete();
      end
      return;
    end
    if (table_num >= MAX_TABLES || cmd.status.overflow) begin
      return;
    end
    slot = slot_of(cmd.status);
    if (cmd.opcode == OP_TABLE_INSERT && cmd.status.code == ST_OK) begin
      last_moved = 1'b0;
      if (at[table_num].exists(slot)) begin
        // The previous occupant was the first victim of a cuckoo path
        last_victim = at[table_num][slot];
        last_moved = 1'b1;
        first_victims++;
        where[table_num][last_victim] = -1;
        held[table_num].delete(slot);
      end
      at[table_num][slot] = value;
      where[table_num][value] = slot;
      fresh[table_num][value] = 1'b1;
      count[table_num]++;
    end else if (cmd.opcode == OP_TABLE_DELETE && cmd.status.code == ST_OK) begin
      if (at[table_num].exists(slot) && at[table_num][slot] != value) begin
        where[table_num][at[table_num][slot]] = -1;
      end
      forget(table_num, value);
      if (fresh[table_num].exists(value)) begin
        fresh[table_num].delete(value);
        at[table_num].delete(slot);
        held[table_num].delete(slot);
      end else begin
        at[table_num][slot] = value;
        held[table_num][slot] = 1'b1;
      end
      count[table_num]--;
    end
  endfunction
endclass

// INDEXED LOOKUP
class chn_tb_epoch_index;
  chn_tb_rule_list list;
  bit used[MAX_TABLES];
  key_t mask[MAX_TABLES];
  int position[MAX_TABLES][key_t];
  int overflow_positions[$];

  function new(chn_tb_rule_list list);
    this.list = list;
    foreach (used[index]) begin
      used[index] = 1'b0;
      mask[index] = '0;
    end
    foreach (list.rules[index]) begin
      if (list.rules[index].overflow) begin
        overflow_positions.push_back(index);
      end else begin
        used[list.rules[index].table_num] = 1'b1;
        mask[list.rules[index].table_num] = list.rules[index].mask;
        position[list.rules[index].table_num][list.rules[index].value] = index;
      end
    end
  endfunction
endclass

// SCOREBOARD WITH AN INDEXED MODEL
// Same checks as the base scoreboard, with the committed lists indexed per table so that tens
// of thousands of rules can be checked at one header per cycle. Every 256th header is also
// checked against the linear lookup of the reference model.
class chn_tb_fast_scoreboard extends chn_tb_scoreboard;
  chn_tb_epoch_index indexes[int unsigned];
  int unsigned cross_checks = 0;
  int unsigned tally[string][int];  // results per header kind and rule index, -1 for a miss
  int unsigned tally_source[string][int];

  function new(virtual chn_tb_if vif, chn_tb_ref_model model,
               mailbox #(chn_tb_header) accepted_box, mailbox #(chn_tb_result_item) result_box);
    super.new(vif, model, accepted_box, result_box);
  endfunction

  function chn_tb_epoch_index index_of(int unsigned epoch);
    if (!indexes.exists(epoch)) begin
      indexes[epoch] = new(model.committed[epoch]);
    end
    return indexes[epoch];
  endfunction

  function result_t expected_fast(int unsigned epoch, key_t key, logic [2:0] exc_class,
                                  logic [CSR_DATA_W-1:0] action_reg);
    result_t result = '0;
    chn_tb_epoch_index index = index_of(epoch);
    model_rule_t best;
    bit found = 1'b0;
    key_t value;
    int position;
    result.generation = epoch[0];
    result.exc_class = exc_class;
    if (exc_class != 0) begin
      result.action = action_reg[2*exc_class+:2];
    end
    if (result.action != ACTION_CLASSIFY) begin
      return result;
    end
    for (int unsigned table_num = 0; table_num < MAX_TABLES; table_num++) begin
      if (!index.used[table_num]) begin
        continue;
      end
      value = key & index.mask[table_num];
      if (index.position[table_num].exists(value)) begin
        position = index.position[table_num][value];
        if (!found || chn_tb_ref_model::better(index.list.rules[position], best)) begin
          best = index.list.rules[position];
          found = 1'b1;
        end
      end
    end
    foreach (index.overflow_positions[slot]) begin
      position = index.overflow_positions[slot];
      if ((key & index.list.rules[position].mask) == index.list.rules[position].value) begin
        if (!found || chn_tb_ref_model::better(index.list.rules[position], best)) begin
          best = index.list.rules[position];
          found = 1'b1;
        end
      end
    end
    if (found) begin
      result.hit = 1'b1;
      result.rule_index = best.rule_index;
      result.rule_priority = best.rule_priority;
      result.source = best.overflow ? 5'(OVERFLOW_SOURCE) : 5'(best.table_num);
    end
    return result;
  endfunction

  task run();
    chn_tb_header header;
    chn_tb_result_item item;
    forever begin
      result_box.get(item);
      if (!accepted_box.try_get(header)) begin
        chn_tb_report::error($sformatf("result %016h taken in cycle %0d with no header outstanding",
                                       item.data, item.taken_cycle));
        continue;
      end
      check_latency(header, item);
      while (model.resolved_commits() < header.epoch_high) begin
        @(posedge vif.clk);
      end
      check_fast(header, item);
      checked++;
    end
  endtask

  // Lists older than the last matched epoch are never looked up again
  function void release_indexes();
    int unsigned epoch;
    while (indexes.first(epoch) && epoch < last_epoch) begin
      indexes.delete(epoch);
    end
  endfunction

  // Headers come from parsed frames, so the key is not parsed again.
  function void check_fast(chn_tb_header header, chn_tb_result_item item);
    result_t seen = item.data;
    result_t want;
    result_t slow;
    int unsigned low = header.epoch_low;
    int unsigned high = header.epoch_high;
    int matched = -1;
    string options = "";
    if (low < last_epoch) begin
      low = last_epoch;
    end
    for (int unsigned epoch = low; epoch <= high; epoch++) begin
      if (epoch[0] != seen.generation) begin
        continue;
      end
      want = expected_fast(epoch, header.key, header.exc_class, header.exc_action);
      if (checked % 256 == 0) begin
        slow = model.expected(epoch, header.key, header.exc_class, header.exc_action);
        cross_checks++;
        if (slow != want) begin
          chn_tb_report::error($sformatf("indexed lookup %s differs from the linear lookup %s",
                                         result_text(want), result_text(slow)));
        end
      end
      if (want == seen) begin
        matched = epoch;
        break;
      end
      options = {options, $sformatf("\n    epoch %0d: %s", epoch, result_text(want))};
    end
    if (matched < 0) begin
      if (options == "") begin
        options = $sformatf("\n    no epoch from %0d to %0d has generation %0d", low, high,
                            seen.generation);
      end
      chn_tb_report::error($sformatf("header %0d (%s) accepted in cycle %0d, epochs %0d..%0d, class %0d, key %077h\n    seen:     %s%s",
                                     header.serial, header.kind, header.accept_cycle,
                                     header.epoch_low, header.epoch_high, header.exc_class,
                                     header.key, result_text(seen), options));
      return;
    end
    last_epoch = matched;
    release_indexes();
    if (seen.hit) begin
      hits++;
    end
    if (seen.exc_class != 0) begin
      exceptions++;
    end
    tally[header.kind][seen.hit ? int'(seen.rule_index) : -1]++;
    tally_source[header.kind][seen.hit ? int'(seen.source) : -1]++;
    generation_count[seen.generation]++;
    if (header.epoch_high != header.epoch_low) begin
      open_ranges++;
    end
  endfunction
endclass
