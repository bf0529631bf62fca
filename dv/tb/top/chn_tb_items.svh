// REPORTING
class chn_tb_report;
  static int unsigned errors = 0;
  static string first_reason = "";
  static longint unsigned now = 0;
  static longint unsigned last_progress = 0;
  static int unsigned print_limit = 40;

  static function void error(string message);
    if (errors < print_limit) begin
      $display("ERROR [cycle %0d] %s", now, message);
    end
    if (first_reason == "") begin
      first_reason = message;
    end
    errors++;
  endfunction

  static function void note(string message);
    $display("[cycle %0d] %s", now, message);
  endfunction

  static function void progress();
    last_progress = now;
  endfunction
endclass

// HEADER
localparam int HAND_NONE = -1;  // no rule worked out by hand
localparam int HAND_MISS = -2;  // a miss worked out by hand

class chn_tb_header;
  int unsigned serial;
  string kind;
  logic [HDR_DATA_W-1:0] data;
  logic [PKT_LEN_W-1:0] pkt_len;
  logic [IN_PORT_W-1:0] in_port;
  key_t key;
  logic [2:0] exc_class;
  longint unsigned accept_cycle;
  int unsigned epoch_low;
  int unsigned epoch_high;
  logic [CSR_DATA_W-1:0] exc_action;
  int hand_rule = HAND_NONE;  // rule index worked out by hand, or HAND_MISS

  function void parse();
    chn_ref_parse_pkg::ref_parse_t parsed;
    parsed = chn_ref_parse_pkg::ref_parse(data, pkt_len, in_port);
    key = parsed.key;
    exc_class = parsed.exc_class;
  endfunction

  function chn_tb_header copy();
    chn_tb_header other = new();
    other.kind = kind;
    other.data = data;
    other.pkt_len = pkt_len;
    other.in_port = in_port;
    other.key = key;
    other.exc_class = exc_class;
    return other;
  endfunction
endclass

// RESULT
class chn_tb_result_item;
  logic [RESULT_W-1:0] data;
  longint unsigned first_valid_cycle;
  longint unsigned taken_cycle;
  longint last_stall_cycle;  // -1 before the first stall
endclass

// COMMAND
class chn_tb_cmd;
  logic [3:0] opcode;
  logic [3:0] table_num;
  key_t key;
  desc_t desc;
  logic [15:0] rule_priority;
  logic [13:0] rule_index;
  logic [7:0] tag;
  status_t status;
  bit done;

  // The ports bound the cycle in which the status is pushed. A counter read with its address
  // handshake at or before absent_through cannot count the status, and one at or after
  // present_from must.
  longint unsigned absent_through = 0;
  longint unsigned present_from = '1;

  function new(logic [3:0] opcode = OP_COMMIT, int unsigned table_num = 0, key_t key = '0,
               desc_t desc = '0, int unsigned rule_priority = 0, int unsigned rule_index = 0);
    this.opcode = opcode;
    this.table_num = 4'(table_num);
    this.key = key;
    this.desc = desc;
    this.rule_priority = 16'(rule_priority);
    this.rule_index = 14'(rule_index);
  endfunction

  function bit uses_key();
    return opcode inside {OP_TABLE_INSERT, OP_TABLE_DELETE, OP_OVF_INSERT, OP_OVF_DELETE};
  endfunction

  function bit uses_desc();
    return opcode inside {OP_OVF_INSERT, OP_OVF_DELETE, OP_SET_TUPLE};
  endfunction

  function bit uses_rule();
    return opcode inside {OP_TABLE_INSERT, OP_OVF_INSERT};
  endfunction

  function string text();
    string name;
    case (opcode)
      OP_TABLE_INSERT: name = $sformatf("table insert t%0d", table_num);
      OP_TABLE_DELETE: name = $sformatf("table delete t%0d", table_num);
      OP_OVF_INSERT: name = "overflow insert";
      OP_OVF_DELETE: name = "overflow delete";
      OP_SET_TUPLE: name = $sformatf("set tuple t%0d", table_num);
      OP_COMMIT: name = "commit";
      default: name = $sformatf("opcode %0d", opcode);
    endcase
    if (uses_desc()) begin
      name = {name, $sformatf(" desc=%09h", desc)};
    end
    if (uses_key()) begin
      name = {name, $sformatf(" key=%077h", key)};
    end
    if (uses_rule()) begin
      name = {name, $sformatf(" prio=%0d index=%0d", rule_priority, rule_index)};
    end
    return {name, $sformatf(" tag=%0d", tag)};
  endfunction
endclass

// RULES
typedef struct {
  bit overflow;
  int unsigned table_num;
  int unsigned entry;
  desc_t desc;
  key_t mask;
  key_t value;
  logic [15:0] rule_priority;
  logic [13:0] rule_index;
  bit fresh;  // inserted since the last commit, so never seen by a lookup
  bit spilled;  // a table insert placed in the overflow array
} model_rule_t;

class chn_tb_rule_list;
  model_rule_t rules[$];

  function chn_tb_rule_list copy();
    chn_tb_rule_list other = new();
    other.rules = rules;
    return other;
  endfunction

  function int find_table(int unsigned table_num, key_t value);
    foreach (rules[index]) begin
      if (!rules[index].overflow && rules[index].table_num == table_num &&
          rules[index].value == value) begin
        return index;
      end
    end
    return -1;
  endfunction

  function int find_overflow(desc_t desc, key_t value);
    foreach (rules[index]) begin
      if (rules[index].overflow && rules[index].desc == desc && rules[index].value == value) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Rules spilled from a table count as the table's own.
  function bit table_holds(int unsigned table_num);
    foreach (rules[index]) begin
      if ((!rules[index].overflow || rules[index].spilled) && rules[index].table_num == table_num) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
endclass

// COMMIT COUNTS
class chn_tb_epochs;
  int unsigned pushed = 0;  // commits written to CMD_PUSH
  int unsigned done = 0;  // commits whose status was read
endclass
