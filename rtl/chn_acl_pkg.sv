// Shared types, widths and encodings of the classifier.
package chn_acl_pkg;

  // ---------------------------------------------------------------------------
  // PARAMETER DEFAULTS AND LIMITS
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_TABLES_DEFAULT = 16;
  localparam int unsigned ROWS_PER_WAY_DEFAULT = 128;
  localparam int unsigned OVERFLOW_ENTRIES_DEFAULT = 64;

  localparam int unsigned MAX_TABLES = 16;
  localparam int unsigned MAX_ROWS_PER_WAY = 256;
  localparam int unsigned MAX_OVERFLOW_ENTRIES = 64;

  localparam int unsigned TABLE_W = 4;  // table number
  localparam int unsigned ROW_W = 8;  // row index, upper bits zero below 256 rows
  localparam int unsigned OVF_INDEX_W = 6;  // overflow entry number
  localparam int unsigned NUM_WAYS = 2;
  localparam int unsigned SLOTS_PER_BUCKET = 4;
  localparam int unsigned BUCKET_SLOT_W = $clog2(SLOTS_PER_BUCKET);
  localparam int unsigned SLOTS_PER_ROW = NUM_WAYS * SLOTS_PER_BUCKET;
  localparam int unsigned OCC_W = $clog2(MAX_ROWS_PER_WAY * SLOTS_PER_ROW + 1);  // slots of a table

  // ---------------------------------------------------------------------------
  // HEADER AND RESULT STREAMS
  // ---------------------------------------------------------------------------
  localparam int unsigned HDR_BYTES = 128;
  localparam int unsigned HDR_DATA_W = HDR_BYTES * 8;
  localparam int unsigned PKT_LEN_W = 16;
  localparam int unsigned IN_PORT_W = 10;
  localparam int unsigned HDR_USER_W = PKT_LEN_W + IN_PORT_W;
  localparam int unsigned RESULT_W = 64;

  typedef struct packed {
    logic [IN_PORT_W-1:0] in_port;  // [25:16]
    logic [PKT_LEN_W-1:0] pkt_len;  // [15:0]
  } chn_hdr_user_t;

  // ---------------------------------------------------------------------------
  // PIPELINE LATENCIES
  // ---------------------------------------------------------------------------
  // Stage N is the cycle N after the header handshake; every unit meets its
  // latency exactly so that results leave in header order.
  localparam int unsigned ADMIT_LAT = 1;  // s0  -> s1
  localparam int unsigned EXTRACT_LAT = 15;  // s1  -> s16
  localparam int unsigned HASH_LAT = 3;  // s16 -> s19
  localparam int unsigned TABLE_LAT = 2;  // s19 -> s21
  localparam int unsigned OVF_LAT = 4;  // s17 -> s21
  localparam int unsigned RESOLVE_LAT = 5;  // s21 -> s26
  localparam int unsigned RESULT_LAT = 2;  // s26 -> s28

  localparam int unsigned PIPE_DEPTH = ADMIT_LAT + EXTRACT_LAT + HASH_LAT + TABLE_LAT
      + RESOLVE_LAT + RESULT_LAT;
  localparam int unsigned CREDIT_RETURN_LAT = 1;
  localparam int unsigned CREDIT_LIMIT = PIPE_DEPTH + CREDIT_RETURN_LAT;
  localparam int unsigned CREDIT_W = $clog2(CREDIT_LIMIT + 1);

  // probe injected in s16, response seen by the engine in s21
  localparam int unsigned PROBE_LAT = HASH_LAT + TABLE_LAT;

  // cycles after a generation flip until no header with the old tag can
  // still read a generation bit
  localparam int unsigned DRAIN_CYCLES = ADMIT_LAT + EXTRACT_LAT + HASH_LAT + TABLE_LAT;

  localparam int unsigned BUBBLE_PERIOD = 256;
  localparam int unsigned BUBBLE_CNT_W = $clog2(BUBBLE_PERIOD);

  // ---------------------------------------------------------------------------
  // KEY
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 128;
  localparam int unsigned L4_W = 16;
  localparam int unsigned PROTO_W = 8;
  localparam int unsigned FAMILY_W = 2;
  localparam int unsigned KEY_W = 2 * ADDR_W + 2 * L4_W + PROTO_W + FAMILY_W + IN_PORT_W;

  typedef enum logic [FAMILY_W-1:0] {
    FAMILY_NONE = 2'd0,
    FAMILY_IPV4 = 2'd1,
    FAMILY_IPV6 = 2'd2
  } chn_family_e;

  typedef struct packed {
    logic [ADDR_W-1:0]    src_addr;  // [307:180]
    logic [ADDR_W-1:0]    dst_addr;  // [179:52]
    logic [L4_W-1:0]      src_l4;    // [51:36]
    logic [L4_W-1:0]      dst_l4;    // [35:20]
    logic [PROTO_W-1:0]   protocol;  // [19:12]
    logic [FAMILY_W-1:0]  family;    // [11:10]
    logic [IN_PORT_W-1:0] in_port;   // [9:0]
  } chn_key_t;

  // ---------------------------------------------------------------------------
  // TUPLE DESCRIPTOR
  // ---------------------------------------------------------------------------
  // One prefix length per key field, counted from the field's top bit.
  localparam int unsigned ADDR_LEN_W = $clog2(ADDR_W + 1);
  localparam int unsigned L4_LEN_W = $clog2(L4_W + 1);
  localparam int unsigned PROTO_LEN_W = $clog2(PROTO_W + 1);
  localparam int unsigned FAMILY_LEN_W = $clog2(FAMILY_W + 1);
  localparam int unsigned IN_PORT_LEN_W = $clog2(IN_PORT_W + 1);

  typedef struct packed {
    logic [ADDR_LEN_W-1:0]    src_addr_len;  // [35:28] 0..128
    logic [ADDR_LEN_W-1:0]    dst_addr_len;  // [27:20] 0..128
    logic [L4_LEN_W-1:0]      src_l4_len;    // [19:15] 0..16
    logic [L4_LEN_W-1:0]      dst_l4_len;    // [14:10] 0..16
    logic [PROTO_LEN_W-1:0]   protocol_len;  // [9:6]   0..8
    logic [FAMILY_LEN_W-1:0]  family_len;    // [5:4]   0..2
    logic [IN_PORT_LEN_W-1:0] in_port_len;   // [3:0]   0..10
  } chn_desc_t;

  localparam int unsigned DESC_W = $bits(chn_desc_t);

  function automatic logic chn_desc_legal(chn_desc_t desc);
    return desc.src_addr_len <= ADDR_LEN_W'(ADDR_W)
        && desc.dst_addr_len <= ADDR_LEN_W'(ADDR_W)
        && desc.src_l4_len <= L4_LEN_W'(L4_W)
        && desc.dst_l4_len <= L4_LEN_W'(L4_W)
        && desc.protocol_len <= PROTO_LEN_W'(PROTO_W)
        && desc.family_len <= FAMILY_LEN_W'(FAMILY_W)
        && desc.in_port_len <= IN_PORT_LEN_W'(IN_PORT_W);
  endfunction

  // top len bits of a width-bit field set; len is never above width here
  function automatic logic [ADDR_W-1:0] chn_prefix_mask(int unsigned width, int unsigned len);
    logic [ADDR_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < ADDR_W; bit_index++) begin
      mask[bit_index] = (bit_index < width) && (bit_index >= width - len);
    end
    return mask;
  endfunction

  function automatic chn_key_t chn_desc_mask(chn_desc_t desc);
    chn_key_t mask;
    mask.src_addr = chn_prefix_mask(ADDR_W, 32'(desc.src_addr_len));
    mask.dst_addr = chn_prefix_mask(ADDR_W, 32'(desc.dst_addr_len));
    mask.src_l4   = L4_W'(chn_prefix_mask(L4_W, 32'(desc.src_l4_len)));
    mask.dst_l4   = L4_W'(chn_prefix_mask(L4_W, 32'(desc.dst_l4_len)));
    mask.protocol = PROTO_W'(chn_prefix_mask(PROTO_W, 32'(desc.protocol_len)));
    mask.family   = FAMILY_W'(chn_prefix_mask(FAMILY_W, 32'(desc.family_len)));
    mask.in_port  = IN_PORT_W'(chn_prefix_mask(IN_PORT_W, 32'(desc.in_port_len)));
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // TABLE ENTRY
  // ---------------------------------------------------------------------------
  localparam int unsigned PRIO_W = 16;
  localparam int unsigned RULE_W = 14;
  localparam int unsigned NUM_GENS = 2;

  typedef struct packed {
    chn_key_t            key;    // masked value
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    logic [NUM_GENS-1:0] valid;  // valid[g]: visible to generation g
  } chn_entry_t;

  localparam int unsigned ENTRY_W = $bits(chn_entry_t);
  localparam int unsigned RAM_ROW_W = SLOTS_PER_BUCKET * ENTRY_W;

  // one way's row as read from or written to its RAM, slot 0 in the low bits
  typedef chn_entry_t [SLOTS_PER_BUCKET-1:0] chn_bucket_t;

  // ---------------------------------------------------------------------------
  // EXCEPTION CLASSES AND ACTIONS
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_EXC = 8;
  localparam int unsigned EXC_W = $clog2(NUM_EXC);

  typedef enum logic [EXC_W-1:0] {
    EXC_NONE       = 3'd0,
    EXC_TRUNCATED  = 3'd1,
    EXC_BAD_VER    = 3'd2,
    EXC_BAD_IHL    = 3'd3,
    EXC_LEN_MISM   = 3'd4,
    EXC_CHAIN_PAST = 3'd5,
    EXC_FRAGMENT   = 3'd6,
    EXC_NOT_IP     = 3'd7
  } chn_exc_e;

  localparam int unsigned ACTION_W = 2;

  typedef enum logic [ACTION_W-1:0] {
    ACT_CLASSIFY = 2'd0,
    ACT_PERMIT   = 2'd1,
    ACT_DROP     = 2'd2,
    ACT_TRAP     = 2'd3
  } chn_action_e;

  // two bits per class at bits [2c+1:2c]; class 0 has no action
  localparam logic [2*NUM_EXC-1:0] EXC_ACTION_RESET = {
    ACT_CLASSIFY,  // not IP
    ACT_CLASSIFY,  // non-first fragment
    ACT_TRAP,  // chain past window
    ACT_DROP,  // length mismatch
    ACT_DROP,  // bad IHL
    ACT_DROP,  // bad version
    ACT_DROP,  // truncated
    ACT_CLASSIFY  // none
  };

  // ---------------------------------------------------------------------------
  // PIPELINE METADATA
  // ---------------------------------------------------------------------------
  // A slot carries a header, an engine probe or nothing, never both.
  typedef struct packed {
    logic     valid;      // header present
    logic     probe;      // engine probe present
    logic     gen;        // generation tag of the header
    chn_exc_e exc_class;
  } chn_meta_t;

  // match source: table number, or MATCH_SRC_OVERFLOW
  localparam int unsigned MATCH_SRC_W = 5;
  localparam logic [MATCH_SRC_W-1:0] MATCH_SRC_OVERFLOW = 5'd16;

  typedef struct packed {
    logic              hit;
    logic [PRIO_W-1:0] prio;
    logic [RULE_W-1:0] rule;
  } chn_hit_t;

  typedef struct packed {
    logic                   hit;
    logic [PRIO_W-1:0]      prio;
    logic [RULE_W-1:0]      rule;
    logic [MATCH_SRC_W-1:0] source;
  } chn_winner_t;

  // action down to rule; gen and hit are one bit each
  localparam int unsigned RESULT_USED_W = ACTION_W + EXC_W + 2 + MATCH_SRC_W + PRIO_W + RULE_W;

  typedef struct packed {
    logic [RESULT_W-RESULT_USED_W-1:0] reserved;   // [63:42] zero
    chn_action_e                       action;     // [41:40]
    chn_exc_e                          exc_class;  // [39:37]
    logic                              gen;        // [36]
    logic                              hit;        // [35]
    logic [MATCH_SRC_W-1:0]            source;     // [34:30]
    logic [PRIO_W-1:0]                 prio;       // [29:14]
    logic [RULE_W-1:0]                 rule;       // [13:0]
  } chn_result_t;

  // ---------------------------------------------------------------------------
  // PROBES
  // ---------------------------------------------------------------------------
  // Key probes are masked and hashed by every table; row probes read the same
  // row in every table and way. Every table reads back the entry at
  // (readback_way, readback_slot) of the rows it reads.
  typedef struct packed {
    logic                     row_mode;
    logic [ROW_W-1:0]         row;
    logic                     readback_way;
    logic [BUCKET_SLOT_W-1:0] readback_slot;
    chn_desc_t                desc;           // for the overflow exact match
    chn_key_t                 key;
  } chn_probe_t;

  typedef struct packed {
    logic [NUM_WAYS-1:0][ROW_W-1:0]                          row;
    logic [NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0][NUM_GENS-1:0] valid;
    logic [NUM_WAYS-1:0][SLOTS_PER_BUCKET-1:0]               key_equal;
    chn_entry_t                                              readback;
  } chn_probe_rsp_t;

  // ---------------------------------------------------------------------------
  // ENGINE WRITES
  // ---------------------------------------------------------------------------
  // A sync write sets, in every table and way at row, the generation bit
  // named by valid_en of each slot to that table's sync bits.
  typedef struct packed {
    logic                     en;
    logic                     sync;
    logic [TABLE_W-1:0]       table_id;
    logic                     way;
    logic [ROW_W-1:0]         row;
    logic [BUCKET_SLOT_W-1:0] slot;
    logic                     entry_en;  // key, priority and rule index
    logic [NUM_GENS-1:0]      valid_en;  // generation bits written
    chn_entry_t               entry;
  } chn_tbl_wr_t;

  typedef struct packed {
    logic                     way;
    logic [ROW_W-1:0]         row;
    logic [BUCKET_SLOT_W-1:0] slot;
  } chn_slot_loc_t;

  // The part of a table write that a read of the same row in the same cycle
  // merges into its data, one cycle later.
  typedef struct packed {
    logic                     sync;
    logic [BUCKET_SLOT_W-1:0] slot;
    logic                     entry_en;
    logic [NUM_GENS-1:0]      valid_en;
    chn_entry_t               entry;
  } chn_tbl_fwd_t;

  /* verilator lint_off UNUSEDSIGNAL */  // enable, table, way and row
  function automatic chn_tbl_fwd_t chn_tbl_fwd(chn_tbl_wr_t write);
    return
    '{
        sync: write.sync,
        slot: write.slot,
        entry_en: write.entry_en,
        valid_en: write.valid_en,
        entry: write.entry
    }
    ;
  endfunction

  // A sync write copies, in every entry, the other generation bit into the
  // one named by valid_en.
  typedef struct packed {
    logic                            en;
    logic                            sync;
    logic [OVF_INDEX_W-1:0]          index;
    logic                            entry_en;    // value, descriptor, priority, rule index
    logic [NUM_GENS-1:0]             valid_en;
    chn_desc_t                       desc;
    chn_entry_t                      entry;
    chn_key_t                        mask;        // chn_desc_mask(desc)
    logic [MAX_OVERFLOW_ENTRIES-1:0] entry_load;  // one-hot entry of an entry write
  } chn_ovf_wr_t;

  // ---------------------------------------------------------------------------
  // COMMANDS AND STATUSES
  // ---------------------------------------------------------------------------
  localparam int unsigned OPCODE_W = 4;

  typedef enum logic [OPCODE_W-1:0] {
    OP_TABLE_INSERT = 4'd1,
    OP_TABLE_DELETE = 4'd2,
    OP_OVF_INSERT   = 4'd3,
    OP_OVF_DELETE   = 4'd4,
    OP_SET_TUPLE    = 4'd5,
    OP_COMMIT       = 4'd6
  } chn_opcode_e;

  localparam int unsigned TAG_W = 8;

  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;    // chn_opcode_e, other values are refused
    logic [TABLE_W-1:0]  table_id;
    logic [TAG_W-1:0]    tag;
    chn_desc_t           desc;
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    chn_key_t            key;
  } chn_cmd_t;

  typedef enum logic [3:0] {
    STS_OK        = 4'd0,
    STS_SPILLED   = 4'd1,
    STS_DUPLICATE = 4'd2,
    STS_ABSENT    = 4'd3,
    STS_FULL      = 4'd4,
    STS_INVALID   = 4'd5
  } chn_status_e;

  // status word bits [27:0]; bit 31 of the register read marks a valid pop
  typedef struct packed {
    logic [TAG_W-1:0]         tag;       // [27:20]
    logic [TABLE_W-1:0]       table_id;  // [19:16]
    logic [ROW_W-1:0]         row;       // [15:8] row, or overflow entry
    logic [BUCKET_SLOT_W-1:0] slot;      // [7:6]
    logic                     way;       // [5]
    logic                     overflow;  // [4]
    chn_status_e              code;      // [3:0]
  } chn_sts_t;

  typedef enum logic [3:0] {
    ENG_INIT   = 4'd0,
    ENG_IDLE   = 4'd1,
    ENG_PROBE  = 4'd2,
    ENG_KICK   = 4'd3,
    ENG_MOVE   = 4'd4,
    ENG_WRITE  = 4'd5,
    ENG_DRAIN  = 4'd6,
    ENG_SYNC   = 4'd7,
    ENG_STATUS = 4'd8
  } chn_eng_state_e;

  localparam int unsigned KICK_BOUND_W = 8;
  localparam int unsigned KICK_BOUND_MAX = 128;
  localparam int unsigned CMD_FIFO_DEPTH = 8;
  localparam int unsigned STS_FIFO_DEPTH = 16;
  localparam int unsigned CMD_LEVEL_W = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int unsigned STS_LEVEL_W = $clog2(STS_FIFO_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // CONTROL REGISTERS
  // ---------------------------------------------------------------------------
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned CSR_DATA_W = 32;
  typedef struct packed {
    logic [23:0] tag;            // [31:8] "CHN"
    logic [3:0]  version_major;  // [7:4]
    logic [3:0]  version_minor;  // [3:0]
  } chn_id_reg_t;

  localparam chn_id_reg_t CHN_ID = '{tag: 24'h43_484E, version_major: 4'd1, version_minor: 4'd0};
  localparam int unsigned KEY_WORDS = (KEY_W + CSR_DATA_W - 1) / CSR_DATA_W;

  localparam logic [CSR_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] REG_PARAMS = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] REG_STATE = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] REG_KICK_BOUND = 12'h00C;
  localparam logic [CSR_ADDR_W-1:0] REG_EXC_ACTION = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_PENDING = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS_POP = 12'h01C;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_KEY0 = 12'h020;  // ten words to 0x044
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_DESC_LO = 12'h048;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_DESC_HI = 12'h04C;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_RULE = 12'h050;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_CTRL = 12'h054;
  localparam logic [CSR_ADDR_W-1:0] REG_CMD_PUSH = 12'h058;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_DESC0 = 12'h100;  // 8 bytes a table
  localparam int unsigned TABLE_DESC_STRIDE = 8;

  // The counter block holds one word per counter, the latched high word first.
  localparam logic [CSR_ADDR_W-1:0] REG_COUNT_HI = 12'h200;
  localparam logic [CSR_ADDR_W-1:0] REG_PKT_COUNT = 12'h204;
  localparam logic [CSR_ADDR_W-1:0] REG_MISS_COUNT = 12'h208;
  localparam logic [CSR_ADDR_W-1:0] REG_EXC_COUNT0 = 12'h220;  // class c at +4c
  localparam logic [CSR_ADDR_W-1:0] REG_MATCH_COUNT0 = 12'h240;  // match source s at +4s
  localparam logic [CSR_ADDR_W-1:0] REG_SPILL_COUNT0 = 12'h2C0;  // table t at +4t
  localparam logic [CSR_ADDR_W-1:0] REG_OCCUPANCY0 = 12'h300;  // table t at +4t, overflow at 0x340
  localparam int unsigned COUNT_STRIDE = 4;

  // counter number: word offset in the counter block
  localparam int unsigned COUNT_WORDS = 64;
  localparam int unsigned COUNT_INDEX_W = $clog2(COUNT_WORDS);
  localparam int unsigned CNT_PKT = 32'(REG_PKT_COUNT - REG_COUNT_HI) / COUNT_STRIDE;
  localparam int unsigned CNT_MISS = 32'(REG_MISS_COUNT - REG_COUNT_HI) / COUNT_STRIDE;
  localparam int unsigned CNT_EXC0 = 32'(REG_EXC_COUNT0 - REG_COUNT_HI) / COUNT_STRIDE;
  localparam int unsigned CNT_MATCH0 = 32'(REG_MATCH_COUNT0 - REG_COUNT_HI) / COUNT_STRIDE;
  localparam int unsigned CNT_SPILL0 = 32'(REG_SPILL_COUNT0 - REG_COUNT_HI) / COUNT_STRIDE;
  localparam int unsigned NUM_MATCH_SOURCES = MAX_TABLES + 1;  // tables, then the overflow

  localparam int unsigned COUNT_W = 48;
  localparam int unsigned COUNT_HI_W = COUNT_W - CSR_DATA_W;

  localparam logic [KICK_BOUND_W-1:0] KICK_BOUND_RESET = KICK_BOUND_W'(KICK_BOUND_MAX);

  localparam int unsigned IRQ_STATUS = 0;
  localparam int unsigned IRQ_FULL = 1;
  localparam int unsigned IRQ_INVALID = 2;
  localparam int unsigned NUM_IRQ = 3;

  // register words
  typedef struct packed {
    logic [7:0] pipe_depth;        // [31:24]
    logic [7:0] overflow_entries;  // [23:16]
    logic [7:0] rows_log2;         // [15:8]
    logic [7:0] num_tables;        // [7:0]
  } chn_params_reg_t;

  typedef struct packed {
    logic [10:0]            reserved_31_21;
    logic [STS_LEVEL_W-1:0] sts_level;       // [20:16]
    logic [3:0]             reserved_15_12;
    logic [CMD_LEVEL_W-1:0] cmd_level;       // [11:8]
    chn_eng_state_e         eng_state;       // [7:4]
    logic                   reserved_3;
    logic                   busy;            // [2]
    logic                   gen;             // [1]
    logic                   init_done;       // [0]
  } chn_state_reg_t;

  typedef struct packed {
    logic       valid;           // [31] the read popped a status
    logic [2:0] reserved_30_28;
    chn_sts_t   status;          // [27:0]
  } chn_status_reg_t;

  typedef struct packed {
    logic [1:0]        reserved_31_30;
    logic [RULE_W-1:0] rule;            // [29:16]
    logic [PRIO_W-1:0] prio;            // [15:0]
  } chn_rule_reg_t;

  typedef struct packed {
    logic [7:0]          reserved_31_24;
    logic [TAG_W-1:0]    tag;             // [23:16]
    logic [3:0]          reserved_15_12;
    logic [TABLE_W-1:0]  table_id;        // [11:8]
    logic [3:0]          reserved_7_4;
    logic [OPCODE_W-1:0] opcode;          // [3:0]
  } chn_ctrl_reg_t;

endpackage
