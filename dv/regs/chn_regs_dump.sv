// Prints the register constants of the package in the form of the C header.
`define SHOW_CONSTANT(name) show(`"name`", word_t'(name));

`define SHOW_FIELD(word, field, value, name) \
  word = '0; \
  word.field = value; \
  show_field(name, word_t'(word));

`define SHOW_KEY_FIELD(field, value, name) \
  key = '0; \
  key.field = value; \
  show_key_field(name, key);

`define SHOW_ENUM(value) \
  value = value.first(); \
  forever begin \
    show(value.name(), word_t'(value)); \
    if (value == value.last()) break; \
    value = value.next(); \
  end

module chn_regs_dump;
  import chn_acl_pkg::*;

  typedef logic [63:0] word_t;

  function automatic void show(string name, word_t value);
    $display("CHN_ACL_%s 0x%0h", name, value);
  endfunction

  function automatic int unsigned lowest_bit(logic [KEY_W-1:0] mask);
    for (int unsigned bit_index = 0; bit_index < KEY_W; bit_index++) begin
      if (mask[bit_index]) begin
        return bit_index;
      end
    end
    $fatal(1, "empty field mask");
    return 0;
  endfunction

  // shift and in-place mask of a field, given as the word with only that field set
  function automatic void show_field(string name, word_t mask);
    show({name, "_SHIFT"}, word_t'(lowest_bit(KEY_W'(mask))));
    show({name, "_MASK"}, mask);
  endfunction

  // bit offset and width of a key field, given as the key with only that field set
  function automatic void show_key_field(string name, chn_key_t mask);
    show({"KEY_", name, "_SHIFT"}, word_t'(lowest_bit(mask)));
    show({"KEY_", name, "_BITS"}, word_t'($countones(mask)));
  endfunction

  function automatic word_t ones(int unsigned width);
    return (word_t'(1) << width) - 1;
  endfunction

  chn_id_reg_t id;
  chn_params_reg_t params;
  chn_state_reg_t state;
  chn_status_reg_t status;
  chn_rule_reg_t rule;
  chn_ctrl_reg_t ctrl;
  chn_desc_t desc;
  chn_key_t key;
  chn_eng_state_e eng_state;
  chn_action_e action;
  chn_exc_e exc_class;
  chn_status_e code;
  chn_opcode_e opcode;
  chn_family_e family;

  initial begin
    // ADDRESSES
    `SHOW_CONSTANT(REG_ID)
    `SHOW_CONSTANT(REG_PARAMS)
    `SHOW_CONSTANT(REG_STATE)
    `SHOW_CONSTANT(REG_KICK_BOUND)
    `SHOW_CONSTANT(REG_EXC_ACTION)
    `SHOW_CONSTANT(REG_IRQ_PENDING)
    `SHOW_CONSTANT(REG_IRQ_ENABLE)
    `SHOW_CONSTANT(REG_STATUS_POP)
    `SHOW_CONSTANT(REG_CMD_KEY0)
    `SHOW_CONSTANT(REG_CMD_DESC_LO)
    `SHOW_CONSTANT(REG_CMD_DESC_HI)
    `SHOW_CONSTANT(REG_CMD_RULE)
    `SHOW_CONSTANT(REG_CMD_CTRL)
    `SHOW_CONSTANT(REG_CMD_PUSH)
    `SHOW_CONSTANT(REG_TABLE_DESC0)
    `SHOW_CONSTANT(REG_COUNT_HI)
    `SHOW_CONSTANT(REG_PKT_COUNT)
    `SHOW_CONSTANT(REG_MISS_COUNT)
    `SHOW_CONSTANT(REG_EXC_COUNT0)
    `SHOW_CONSTANT(REG_MATCH_COUNT0)
    `SHOW_CONSTANT(REG_SPILL_COUNT0)
    `SHOW_CONSTANT(REG_OCCUPANCY0)

    // REGISTER ARRAYS
    show("CMD_KEY_WORDS", word_t'(KEY_WORDS));
    show("CMD_KEY_STRIDE", word_t'(CSR_DATA_W / 8));
    `SHOW_CONSTANT(TABLE_DESC_STRIDE)
    `SHOW_CONSTANT(COUNT_STRIDE)
    show("MATCH_SOURCE_OVERFLOW", word_t'(MATCH_SRC_OVERFLOW));

    // LIMITS
    `SHOW_CONSTANT(MAX_TABLES)
    `SHOW_CONSTANT(CMD_FIFO_DEPTH)
    `SHOW_CONSTANT(STS_FIFO_DEPTH)
    `SHOW_CONSTANT(KICK_BOUND_MAX)
    `SHOW_CONSTANT(NUM_EXC)
    show("COUNT_BITS", word_t'(COUNT_W));

    // RESET VALUES
    show("ID_VALUE", word_t'(CHN_ID));
    `SHOW_CONSTANT(KICK_BOUND_RESET)
    `SHOW_CONSTANT(EXC_ACTION_RESET)

    // ID
    `SHOW_FIELD(id, tag, '1, "ID_TAG")
    `SHOW_FIELD(id, version_major, '1, "ID_VERSION_MAJOR")
    `SHOW_FIELD(id, version_minor, '1, "ID_VERSION_MINOR")

    // PARAMS
    `SHOW_FIELD(params, num_tables, '1, "PARAMS_NUM_TABLES")
    `SHOW_FIELD(params, rows_log2, '1, "PARAMS_ROWS_LOG2")
    `SHOW_FIELD(params, overflow_entries, '1, "PARAMS_OVERFLOW_ENTRIES")
    `SHOW_FIELD(params, pipe_depth, '1, "PARAMS_PIPE_DEPTH")

    // STATE
    `SHOW_FIELD(state, init_done, '1, "STATE_INIT_DONE")
    `SHOW_FIELD(state, gen, '1, "STATE_GEN")
    `SHOW_FIELD(state, busy, '1, "STATE_BUSY")
    `SHOW_FIELD(state, eng_state, chn_eng_state_e'('1), "STATE_ENG_STATE")
    `SHOW_FIELD(state, cmd_level, '1, "STATE_CMD_LEVEL")
    `SHOW_FIELD(state, sts_level, '1, "STATE_STS_LEVEL")

    `SHOW_ENUM(eng_state)

    // KICK_BOUND AND EXC_ACTION
    show_field("KICK_BOUND_BOUND", ones(KICK_BOUND_W));
    show("EXC_ACTION_BITS", word_t'($bits(chn_action_e)));
    show("EXC_ACTION_FIELD_MASK", ones($bits(chn_action_e)));

    `SHOW_ENUM(action)

    `SHOW_ENUM(exc_class)

    // IRQ_PENDING AND IRQ_ENABLE
    show_field("IRQ_STATUS", word_t'(1) << IRQ_STATUS);
    show_field("IRQ_FULL", word_t'(1) << IRQ_FULL);
    show_field("IRQ_INVALID", word_t'(1) << IRQ_INVALID);

    // STATUS_POP
    `SHOW_FIELD(status, status.code, chn_status_e'('1), "STATUS_CODE")
    `SHOW_FIELD(status, status.overflow, '1, "STATUS_OVERFLOW")
    `SHOW_FIELD(status, status.way, '1, "STATUS_WAY")
    `SHOW_FIELD(status, status.slot, '1, "STATUS_SLOT")
    `SHOW_FIELD(status, status.row, '1, "STATUS_ROW")
    `SHOW_FIELD(status, status.table_id, '1, "STATUS_TABLE")
    `SHOW_FIELD(status, status.tag, '1, "STATUS_TAG")
    `SHOW_FIELD(status, valid, '1, "STATUS_VALID")

    `SHOW_ENUM(code)

    // KEY
    show("CMD_KEY_LAST_MASK", ones(KEY_W - (KEY_WORDS - 1) * CSR_DATA_W));
    show("KEY_BITS", word_t'(KEY_W));
    `SHOW_KEY_FIELD(src_addr, '1, "SRC_ADDR")
    `SHOW_KEY_FIELD(dst_addr, '1, "DST_ADDR")
    `SHOW_KEY_FIELD(src_l4, '1, "SRC_L4")
    `SHOW_KEY_FIELD(dst_l4, '1, "DST_L4")
    `SHOW_KEY_FIELD(protocol, '1, "PROTOCOL")
    `SHOW_KEY_FIELD(family, chn_family_e'('1), "FAMILY")
    `SHOW_KEY_FIELD(in_port, '1, "IN_PORT")

    `SHOW_ENUM(family)

    // DESCRIPTOR
    show("DESC_BITS", word_t'(DESC_W));
    show("CMD_DESC_HI_MASK", ones(DESC_W - CSR_DATA_W));
    `SHOW_FIELD(desc, in_port_len, '1, "DESC_IN_PORT_LEN")
    `SHOW_FIELD(desc, family_len, '1, "DESC_FAMILY_LEN")
    `SHOW_FIELD(desc, protocol_len, '1, "DESC_PROTOCOL_LEN")
    `SHOW_FIELD(desc, dst_l4_len, '1, "DESC_DST_L4_LEN")
    `SHOW_FIELD(desc, src_l4_len, '1, "DESC_SRC_L4_LEN")
    `SHOW_FIELD(desc, dst_addr_len, '1, "DESC_DST_ADDR_LEN")
    `SHOW_FIELD(desc, src_addr_len, '1, "DESC_SRC_ADDR_LEN")

    // CMD_RULE AND CMD_CTRL
    `SHOW_FIELD(rule, prio, '1, "CMD_RULE_PRIO")
    `SHOW_FIELD(rule, rule, '1, "CMD_RULE_RULE")
    `SHOW_FIELD(ctrl, opcode, '1, "CMD_CTRL_OPCODE")
    `SHOW_FIELD(ctrl, table_id, '1, "CMD_CTRL_TABLE")
    `SHOW_FIELD(ctrl, tag, '1, "CMD_CTRL_TAG")

    `SHOW_ENUM(opcode)

    // COUNT_HI AND OCCUPANCY
    show_field("COUNT_HI_VALUE", ones(COUNT_HI_W));
    show_field("OCCUPANCY_COUNT", ones(OCC_W));
    $finish;
  end

endmodule
