package chn_tb_defs_pkg;

  // PORT WIDTHS
  localparam int unsigned HDR_DATA_W = 1024;
  localparam int unsigned PKT_LEN_W = 16;
  localparam int unsigned IN_PORT_W = 10;
  localparam int unsigned HDR_USER_W = PKT_LEN_W + IN_PORT_W;
  localparam int unsigned RESULT_W = 64;
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned CSR_DATA_W = 32;

  // KEY AND DESCRIPTOR
  localparam int unsigned KEY_W = 308;
  localparam int unsigned DESC_W = 36;
  localparam int unsigned ADDR_W = 128;
  localparam int unsigned L4_W = 16;
  localparam int unsigned PROTOCOL_W = 8;
  localparam int unsigned FAMILY_W = 2;
  localparam int unsigned SRC_ADDR_LSB = 180;
  localparam int unsigned DST_ADDR_LSB = 52;
  localparam int unsigned SRC_L4_LSB = 36;
  localparam int unsigned DST_L4_LSB = 20;
  localparam int unsigned PROTOCOL_LSB = 12;
  localparam int unsigned FAMILY_LSB = 10;
  localparam int unsigned IN_PORT_LSB = 0;
  localparam int unsigned RULE_PRIORITY_W = 16;
  localparam int unsigned RULE_INDEX_W = 14;
  localparam logic [FAMILY_W-1:0] FAMILY_NEITHER = 2'd0;
  localparam logic [FAMILY_W-1:0] FAMILY_IPV4 = 2'd1;
  localparam logic [FAMILY_W-1:0] FAMILY_IPV6 = 2'd2;

  // TIMING FIGURES
  localparam int unsigned PIPELINE_DEPTH = 28;
  localparam int unsigned CREDIT_LIMIT = 29;
  localparam int unsigned SPEC_LATENCY_BOUND = CREDIT_LIMIT + 1;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  // BLOCK CONSTANTS
  localparam int unsigned CMD_FIFO_DEPTH = 8;
  localparam int unsigned STATUS_FIFO_DEPTH = 16;
  localparam int unsigned MAX_TABLES = 16;
  localparam int unsigned MAX_OVERFLOW_ENTRIES = 64;
  localparam int unsigned SLOTS_PER_ROW = 4;
  localparam int unsigned WAYS = 2;
  localparam int unsigned OVERFLOW_SOURCE = 16;
  localparam logic [31:0] ID_VALUE = 32'h4348_4E10;
  localparam logic [31:0] EXC_ACTION_RESET = 32'h0000_0EA8;
  localparam int unsigned KICK_BOUND_RESET = 128;

  // REGISTER OFFSETS
  localparam logic [CSR_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_PARAMS = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] REG_STATE = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] REG_KICK_BOUND = 12'h00C;
  localparam logic [CSR_ADDR_W-1:0] REG_EXC_ACTION = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_PENDING = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS_POP = 12'h01C;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_KEY0 = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_DESC_LO = 12'h048;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_DESC_HI = 12'h04C;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_RULE = 12'h050;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_CTRL = 12'h054;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_PUSH = 12'h058;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_DESC = 12'h100;
  localparam int unsigned CMD_KEY_WORDS = 10;
  localparam int unsigned STAGE_WORDS = CMD_KEY_WORDS + 4;

  // STATE FIELDS
  localparam int unsigned STATE_INIT_DONE = 0;
  localparam int unsigned STATE_GENERATION = 1;
  localparam int unsigned STATE_BUSY = 2;
  localparam int unsigned STATE_CMD_LEVEL_LSB = 8;
  localparam int unsigned STATE_STATUS_LEVEL_LSB = 16;

  // IRQ BITS
  localparam int unsigned IRQ_STATUS_AVAILABLE = 0;
  localparam int unsigned IRQ_FULL = 1;
  localparam int unsigned IRQ_INVALID = 2;

  // AXI RESPONSES
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // OPCODES
  localparam logic [3:0] OP_TABLE_INSERT = 4'd1;
  localparam logic [3:0] OP_TABLE_DELETE = 4'd2;
  localparam logic [3:0] OP_OVF_INSERT = 4'd3;
  localparam logic [3:0] OP_OVF_DELETE = 4'd4;
  localparam logic [3:0] OP_SET_TUPLE = 4'd5;
  localparam logic [3:0] OP_COMMIT = 4'd6;

  // STATUS CODES
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_SPILLED = 4'd1;
  localparam logic [3:0] ST_DUPLICATE = 4'd2;
  localparam logic [3:0] ST_ABSENT = 4'd3;
  localparam logic [3:0] ST_FULL = 4'd4;
  localparam logic [3:0] ST_INVALID = 4'd5;

  // ACTIONS
  localparam logic [1:0] ACTION_CLASSIFY = 2'd0;
  localparam logic [1:0] ACTION_PERMIT = 2'd1;
  localparam logic [1:0] ACTION_DROP = 2'd2;
  localparam logic [1:0] ACTION_TRAP = 2'd3;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic [7:0] src_addr_len;
    logic [7:0] dst_addr_len;
    logic [4:0] src_l4_len;
    logic [4:0] dst_l4_len;
    logic [3:0] protocol_len;
    logic [1:0] family_len;
    logic [3:0] in_port_len;
  } desc_t;

  typedef struct packed {
    logic       valid;
    logic [2:0] reserved;
    logic [7:0] tag;
    logic [3:0] table_num;
    logic [7:0] row;
    logic [1:0] slot;
    logic       way;
    logic       overflow;
    logic [3:0] code;
  } status_t;

  typedef struct packed {
    logic [21:0] reserved;
    logic [1:0]  action;
    logic [2:0]  exc_class;
    logic        generation;
    logic        hit;
    logic [4:0]  source;
    logic [15:0] rule_priority;
    logic [13:0] rule_index;
  } result_t;

  function automatic bit desc_legal(desc_t desc);
    return desc.src_addr_len <= 128 && desc.dst_addr_len <= 128 && desc.src_l4_len <= 16 &&
        desc.dst_l4_len <= 16 && desc.protocol_len <= 8 && desc.family_len <= 2 &&
        desc.in_port_len <= 10;
  endfunction

  // Top len bits of a field width bits wide, placed at lsb.
  function automatic key_t field_mask(int unsigned len, int unsigned width, int unsigned lsb);
    key_t mask = '0;
    for (int unsigned index = 0; index < width && index < len; index++) begin
      mask[lsb+width-1-index] = 1'b1;
    end
    return mask;
  endfunction

  function automatic key_t desc_mask(desc_t desc);
    return field_mask(32'(desc.src_addr_len), ADDR_W, SRC_ADDR_LSB) |
        field_mask(32'(desc.dst_addr_len), ADDR_W, DST_ADDR_LSB) |
        field_mask(32'(desc.src_l4_len), L4_W, SRC_L4_LSB) |
        field_mask(32'(desc.dst_l4_len), L4_W, DST_L4_LSB) |
        field_mask(32'(desc.protocol_len), PROTOCOL_W, PROTOCOL_LSB) |
        field_mask(32'(desc.family_len), FAMILY_W, FAMILY_LSB) |
        field_mask(32'(desc.in_port_len), IN_PORT_W, IN_PORT_LSB);
  endfunction

  function automatic desc_t make_desc(int unsigned src_addr_len, int unsigned dst_addr_len,
                                      int unsigned src_l4_len = 0, int unsigned dst_l4_len = 0,
                                      int unsigned protocol_len = 0,
                                      int unsigned family_len = 0,
                                      int unsigned in_port_len = 0);
    desc_t desc;
    desc.src_addr_len = 8'(src_addr_len);
    desc.dst_addr_len = 8'(dst_addr_len);
    desc.src_l4_len = 5'(src_l4_len);
    desc.dst_l4_len = 5'(dst_l4_len);
    desc.protocol_len = 4'(protocol_len);
    desc.family_len = 2'(family_len);
    desc.in_port_len = 4'(in_port_len);
    return desc;
  endfunction

  function automatic string code_name(logic [3:0] code);
    case (code)
      ST_OK: return "OK";
      ST_SPILLED: return "SPILLED";
      ST_DUPLICATE: return "DUPLICATE";
      ST_ABSENT: return "ABSENT";
      ST_FULL: return "FULL";
      ST_INVALID: return "INVALID";
      default: return $sformatf("code%0d", code);
    endcase
  endfunction

  function automatic string result_text(result_t result);
    return $sformatf("hit=%0d rule=%0d prio=%0d src=%0d gen=%0d class=%0d action=%0d rsv=%0h",
                     result.hit, result.rule_index, result.rule_priority, result.source,
                     result.generation, result.exc_class, result.action, result.reserved);
  endfunction

endpackage
