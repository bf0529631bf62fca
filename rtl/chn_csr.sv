// Control registers on AXI4-Lite with the command and status FIFOs.
module chn_csr
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT,
    parameter int unsigned ROWS_PER_WAY = ROWS_PER_WAY_DEFAULT,
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // AXI4-Lite slave
    input  logic                                                s_axil_awvalid,
    output logic                                                s_axil_awready,
    input  logic           [      CSR_ADDR_W-1:0]               s_axil_awaddr,
    input  logic                                                s_axil_wvalid,
    output logic                                                s_axil_wready,
    input  logic           [      CSR_DATA_W-1:0]               s_axil_wdata,
    input  logic           [                 3:0]               s_axil_wstrb,
    output logic                                                s_axil_bvalid,
    input  logic                                                s_axil_bready,
    output logic           [                 1:0]               s_axil_bresp,
    input  logic                                                s_axil_arvalid,
    output logic                                                s_axil_arready,
    input  logic           [      CSR_ADDR_W-1:0]               s_axil_araddr,
    output logic                                                s_axil_rvalid,
    input  logic                                                s_axil_rready,
    output logic           [      CSR_DATA_W-1:0]               s_axil_rdata,
    output logic           [                 1:0]               s_axil_rresp,
    // engine
    output logic                                                csr_eng_cmd_valid,
    input  logic                                                eng_csr_cmd_ready,
    output chn_cmd_t                                            csr_eng_cmd,
    input  logic                                                eng_csr_sts_valid,
    output logic                                                csr_eng_sts_ready,
    input  chn_sts_t                                            eng_csr_sts,
    output logic           [    KICK_BOUND_W-1:0]               csr_eng_kick_bound,
    output logic           [       2*NUM_EXC-1:0]               csr_res_exc_action,
    input  logic                                                eng_csr_gen,
    input  chn_eng_state_e                                      eng_csr_state,
    input  chn_desc_t      [      NUM_TABLES-1:0]               eng_csr_tbl_desc,
    input  logic                                                init_done,
    output logic                                                irq,
    // counter events and occupancy
    input  logic                                                m_res_tvalid,
    input  logic                                                m_res_tready,
    input  logic           [        RESULT_W-1:0]               m_res_tdata,
    input  logic           [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_csr_valid,
    input  logic           [      NUM_TABLES-1:0][   OCC_W-1:0] eng_csr_occupancy
);

  localparam int unsigned STROBE_W = CSR_DATA_W / 8;
  localparam int unsigned KEY_PAD_W = KEY_WORDS * CSR_DATA_W;
  localparam int unsigned CMD_W = $bits(chn_cmd_t);
  localparam int unsigned STS_W = $bits(chn_sts_t);
  localparam int unsigned EXC_ACTION_W = 2 * NUM_EXC;
  localparam int unsigned DESC_HI_W = DESC_W - CSR_DATA_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [CSR_ADDR_W-1:0] WORD_MASK = ~CSR_ADDR_W'(STROBE_W - 1);
  localparam int unsigned STATS_LSB = COUNT_INDEX_W + 3;  // counter and occupancy blocks

  // bytes of new_word whose strobe is set replace those of old_word
  function automatic logic [CSR_DATA_W-1:0] merge_bytes(logic [CSR_DATA_W-1:0] old_word,
                                                        logic [CSR_DATA_W-1:0] new_word,
                                                        logic [STROBE_W-1:0] strobe);
    logic [CSR_DATA_W-1:0] merged;
    for (int unsigned byte_index = 0; byte_index < STROBE_W; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? new_word[8*byte_index+:8]
          : old_word[8*byte_index+:8];
    end
    return merged;
  endfunction

  // AXI4-Lite ports
  logic                                port_enable_q;
  logic                                write_addr_full_q;
  logic            [   CSR_ADDR_W-1:0] write_addr_q;
  logic                                write_data_full_q;
  logic            [   CSR_DATA_W-1:0] write_data_q;
  logic            [     STROBE_W-1:0] write_strobe_q;
  logic                                write_en;
  logic                                write_resp_valid_q;
  logic            [              1:0] write_resp_q;
  logic                                read_addr_full_q;
  logic            [   CSR_ADDR_W-1:0] read_addr_q;
  logic                                read_en;
  logic                                read_word_valid_q;
  logic            [   CSR_DATA_W-1:0] read_word_q;
  logic                                stats_read_q;
  logic            [   CSR_DATA_W-1:0] stats_word;
  logic                                read_data_valid_q;
  logic            [   CSR_DATA_W-1:0] read_data_q;
  logic            [   CSR_DATA_W-1:0] read_word;

  // register writes
  logic                                write_kick_bound;
  logic                                write_exc_action;
  logic                                write_irq_pending;
  logic                                write_irq_enable;
  logic            [    KEY_WORDS-1:0] write_key;
  logic                                write_desc_lo;
  logic                                write_desc_hi;
  logic                                write_rule;
  logic                                write_ctrl;
  logic                                write_push;
  logic            [   CSR_DATA_W-1:0] merged_word;

  // registers
  logic            [ KICK_BOUND_W-1:0] kick_bound_q;
  logic            [ EXC_ACTION_W-1:2] exc_action_q;  // class 0 has no action
  logic            [      NUM_IRQ-1:0] irq_enable_q;
  logic            [      NUM_IRQ-1:1] irq_flag_q;  // FULL and INVALID
  logic            [      NUM_IRQ-1:1] irq_flag_set;
  logic            [      NUM_IRQ-1:1] irq_flag_clear;
  logic            [      NUM_IRQ-1:0] irq_pending;
  chn_key_t                            cmd_key_q;
  logic            [    KEY_PAD_W-1:0] cmd_key_words;
  logic            [    KEY_PAD_W-1:0] cmd_key_next;
  logic            [KEY_PAD_W-1:KEY_W] unused_key_pad;
  chn_desc_t                           cmd_desc_q;
  logic            [       PRIO_W-1:0] cmd_prio_q;
  logic            [       RULE_W-1:0] cmd_rule_q;
  logic            [     OPCODE_W-1:0] cmd_opcode_q;
  logic            [      TABLE_W-1:0] cmd_table_q;
  logic            [        TAG_W-1:0] cmd_tag_q;
  logic            [   CSR_DATA_W-1:0] desc_hi_word;
  chn_rule_reg_t                       rule_word;
  chn_ctrl_reg_t                       ctrl_word;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits
  chn_rule_reg_t                       merged_rule;
  chn_ctrl_reg_t                       merged_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [   CSR_DATA_W-1:0] exc_action_word;
  chn_state_reg_t                      state_word;
  chn_params_reg_t                     params_word;
  chn_status_reg_t                     status_word;
  logic            [   CSR_DATA_W-1:0] table_desc_word;
  logic            [   CSR_ADDR_W-3:0] table_desc_offset;  // in words
  logic                                engine_busy;

  // FIFOs
  chn_cmd_t                            cmd_push_data;
  logic                                cmd_push;
  logic                                cmd_pop;
  logic                                cmd_empty;
  logic                                cmd_full;
  logic            [  CMD_LEVEL_W-1:0] cmd_level;
  chn_sts_t                            sts_pop_data;
  logic                                sts_push;
  logic                                sts_pop;
  logic                                sts_empty;
  logic                                sts_full;
  logic            [  STS_LEVEL_W-1:0] sts_level;
  logic                                read_status_pop;

  // ---------------------------------------------------------------------------
  // WRITE CHANNELS
  // ---------------------------------------------------------------------------
  // Address and data are held until both are in, then the write takes one
  // cycle and the response follows. Readies come from flops only.
  assign s_axil_awready = port_enable_q && !write_addr_full_q && !write_resp_valid_q;
  assign s_axil_wready = port_enable_q && !write_data_full_q && !write_resp_valid_q;
  assign write_en = write_addr_full_q && write_data_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
      write_addr_full_q <= 1'b0;
      write_data_full_q <= 1'b0;
      write_resp_valid_q <= 1'b0;
      write_resp_q <= RESP_OKAY;
    end else begin
      port_enable_q <= 1'b1;
      if (write_en) begin
        write_addr_full_q <= 1'b0;
      end else if (s_axil_awvalid && s_axil_awready) begin
        write_addr_full_q <= 1'b1;
      end
      if (write_en) begin
        write_data_full_q <= 1'b0;
      end else if (s_axil_wvalid && s_axil_wready) begin
        write_data_full_q <= 1'b1;
      end
      if (write_en) begin
        write_resp_valid_q <= 1'b1;
        write_resp_q <= (write_push && cmd_full) ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        write_resp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_addr_q <= s_axil_awaddr & WORD_MASK;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data_q   <= s_axil_wdata;
      write_strobe_q <= s_axil_wstrb;
    end
  end

  assign s_axil_bvalid = write_resp_valid_q;
  assign s_axil_bresp = write_resp_q;

  // ---------------------------------------------------------------------------
  // READ CHANNELS
  // ---------------------------------------------------------------------------
  // A read takes two cycles after its address is held: the first registers
  // the register select, the second the counter high half.
  assign s_axil_arready = port_enable_q && !read_addr_full_q && !read_word_valid_q
      && !read_data_valid_q;
  assign read_en = read_addr_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_full_q  <= 1'b0;
      read_word_valid_q <= 1'b0;
      read_data_valid_q <= 1'b0;
      stats_read_q      <= 1'b0;
    end else begin
      if (read_en) begin
        read_addr_full_q <= 1'b0;
      end else if (s_axil_arvalid && s_axil_arready) begin
        read_addr_full_q <= 1'b1;
      end
      read_word_valid_q <= read_en;
      if (read_en) begin
        stats_read_q <= read_addr_q[CSR_ADDR_W-1:STATS_LSB] == REG_COUNT_HI[CSR_ADDR_W-1:STATS_LSB];
      end
      if (read_word_valid_q) begin
        read_data_valid_q <= 1'b1;
      end else if (s_axil_rready) begin
        read_data_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      read_addr_q <= s_axil_araddr & WORD_MASK;
    end
    if (read_en) begin
      read_word_q <= read_word;
    end
    if (read_word_valid_q) begin
      read_data_q <= stats_read_q ? stats_word : read_word_q;
    end
  end

  assign s_axil_rvalid = read_data_valid_q;
  assign s_axil_rdata = read_data_q;
  assign s_axil_rresp = RESP_OKAY;

  // ---------------------------------------------------------------------------
  // WRITE DECODE
  // ---------------------------------------------------------------------------
  assign write_kick_bound = write_en && write_addr_q == REG_KICK_BOUND;
  assign write_exc_action = write_en && write_addr_q == REG_EXC_ACTION;
  assign write_irq_pending = write_en && write_addr_q == REG_IRQ_PENDING;
  assign write_irq_enable = write_en && write_addr_q == REG_IRQ_ENABLE;
  assign write_desc_lo = write_en && write_addr_q == REG_CMD_DESC_LO;
  assign write_desc_hi = write_en && write_addr_q == REG_CMD_DESC_HI;
  assign write_rule = write_en && write_addr_q == REG_CMD_RULE;
  assign write_ctrl = write_en && write_addr_q == REG_CMD_CTRL;
  assign write_push = write_en && write_addr_q == REG_CMD_PUSH;

  for (genvar word = 0; word < KEY_WORDS; word++) begin : g_write_key
    assign write_key[word] = write_en
        && write_addr_q == REG_CMD_KEY0 + CSR_ADDR_W'(word * STROBE_W);
  end

  // ---------------------------------------------------------------------------
  // REGISTER VIEWS
  // ---------------------------------------------------------------------------
  assign exc_action_word = CSR_DATA_W'({exc_action_q, 2'b00});
  assign desc_hi_word = CSR_DATA_W'(cmd_desc_q[DESC_W-1:CSR_DATA_W]);
  assign rule_word = '{reserved_31_30: '0, rule: cmd_rule_q, prio: cmd_prio_q};
  assign ctrl_word = '{
          reserved_31_24: '0,
          tag: cmd_tag_q,
          reserved_15_12: '0,
          table_id: cmd_table_q,
          reserved_7_4: '0,
          opcode: cmd_opcode_q
      };
  assign merged_rule = merged_word;
  assign merged_ctrl = merged_word;
  assign cmd_key_words = KEY_PAD_W'(cmd_key_q);
  assign unused_key_pad = cmd_key_next[KEY_PAD_W-1:KEY_W];

  // byte merge of the action, descriptor, rule and control words
  always_comb begin
    case (write_addr_q)
      REG_EXC_ACTION: merged_word = merge_bytes(exc_action_word, write_data_q, write_strobe_q);
      REG_CMD_DESC_LO:
      merged_word = merge_bytes(cmd_desc_q[CSR_DATA_W-1:0], write_data_q, write_strobe_q);
      REG_CMD_DESC_HI: merged_word = merge_bytes(desc_hi_word, write_data_q, write_strobe_q);
      REG_CMD_RULE: merged_word = merge_bytes(rule_word, write_data_q, write_strobe_q);
      REG_CMD_CTRL: merged_word = merge_bytes(ctrl_word, write_data_q, write_strobe_q);
      default: merged_word = '0;
    endcase
  end

  always_comb begin
    cmd_key_next = cmd_key_words;
    for (int unsigned word = 0; word < KEY_WORDS; word++) begin
      if (write_key[word]) begin
        cmd_key_next[CSR_DATA_W*word+:CSR_DATA_W] =
            merge_bytes(cmd_key_words[CSR_DATA_W*word+:CSR_DATA_W], write_data_q, write_strobe_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kick_bound_q <= KICK_BOUND_RESET;
      exc_action_q <= EXC_ACTION_RESET[EXC_ACTION_W-1:2];
      irq_enable_q <= '0;
    end else begin
      if (write_kick_bound && write_strobe_q[0]) begin
        kick_bound_q <= (write_data_q[KICK_BOUND_W-1:0] > KICK_BOUND_W'(KICK_BOUND_MAX))
            ? KICK_BOUND_W'(KICK_BOUND_MAX) : write_data_q[KICK_BOUND_W-1:0];
      end
      if (write_exc_action) begin
        exc_action_q <= merged_word[EXC_ACTION_W-1:2];
      end
      if (write_irq_enable && write_strobe_q[0]) begin
        irq_enable_q <= write_data_q[NUM_IRQ-1:0];
      end
    end
  end

  assign csr_eng_kick_bound = kick_bound_q;
  assign csr_res_exc_action = exc_action_word[EXC_ACTION_W-1:0];

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  // A push in the same cycle as a clear keeps the flag set.
  assign irq_flag_set[IRQ_FULL] = sts_push && eng_csr_sts.code == STS_FULL;
  assign irq_flag_set[IRQ_INVALID] = sts_push && eng_csr_sts.code == STS_INVALID;
  assign irq_flag_clear = (write_irq_pending && write_strobe_q[0]) ? write_data_q[NUM_IRQ-1:1] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_flag_q <= '0;
    end else begin
      if (|{irq_flag_set, irq_flag_clear}) begin
        irq_flag_q <= irq_flag_set | (irq_flag_q & ~irq_flag_clear);
      end
    end
  end

  assign irq_pending = {irq_flag_q, !sts_empty};
  assign irq = |(irq_pending & irq_enable_q);

  // ---------------------------------------------------------------------------
  // COMMAND STAGING
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_key_q <= '0;
      cmd_desc_q <= '0;
      cmd_prio_q <= '0;
      cmd_rule_q <= '0;
      cmd_opcode_q <= '0;
      cmd_table_q <= '0;
      cmd_tag_q <= '0;
    end else begin
      if (|write_key) begin
        cmd_key_q <= cmd_key_next[KEY_W-1:0];
      end
      if (write_desc_lo) begin
        cmd_desc_q[CSR_DATA_W-1:0] <= merged_word;
      end
      if (write_desc_hi) begin
        cmd_desc_q[DESC_W-1:CSR_DATA_W] <= merged_word[DESC_HI_W-1:0];
      end
      if (write_rule) begin
        cmd_prio_q <= merged_rule.prio;
        cmd_rule_q <= merged_rule.rule;
      end
      if (write_ctrl) begin
        cmd_opcode_q <= merged_ctrl.opcode;
        cmd_table_q <= merged_ctrl.table_id;
        cmd_tag_q <= merged_ctrl.tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMMAND FIFO
  // ---------------------------------------------------------------------------
  assign cmd_push_data = '{
          opcode: cmd_opcode_q,
          table_id: cmd_table_q,
          tag: cmd_tag_q,
          desc: cmd_desc_q,
          prio: cmd_prio_q,
          rule: cmd_rule_q,
          key: cmd_key_q
      };
  assign cmd_push = write_push && !cmd_full;
  assign cmd_pop = !cmd_empty && eng_csr_cmd_ready;

  chn_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_push),
      .push_data(cmd_push_data),
      .pop      (cmd_pop),
      .pop_data (csr_eng_cmd),
      .empty    (cmd_empty),
      .full     (cmd_full),
      .level    (cmd_level)
  );

  assign csr_eng_cmd_valid = !cmd_empty;

  // ---------------------------------------------------------------------------
  // STATUS FIFO
  // ---------------------------------------------------------------------------
  // A pop reads the FIFO as it was before a push in the same cycle, since
  // empty and the head word come from flops.
  assign csr_eng_sts_ready = !sts_full;
  assign sts_push = eng_csr_sts_valid && !sts_full;
  assign read_status_pop = read_en && read_addr_q == REG_STATUS_POP;
  assign sts_pop = read_status_pop && !sts_empty;

  chn_fifo #(
      .WIDTH(STS_W),
      .DEPTH(STS_FIFO_DEPTH)
  ) u_sts_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sts_push),
      .push_data(eng_csr_sts),
      .pop      (sts_pop),
      .pop_data (sts_pop_data),
      .empty    (sts_empty),
      .full     (sts_full),
      .level    (sts_level)
  );

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  assign engine_busy = eng_csr_state != ENG_INIT && eng_csr_state != ENG_IDLE;

  assign params_word = '{
          pipe_depth: 8'(PIPE_DEPTH),
          overflow_entries: 8'(OVERFLOW_ENTRIES),
          rows_log2: 8'($clog2(ROWS_PER_WAY)),
          num_tables: 8'(NUM_TABLES)
      };
  assign state_word = '{
          reserved_31_21: '0,
          sts_level: sts_level,
          reserved_15_12: '0,
          cmd_level: cmd_level,
          eng_state: eng_csr_state,
          reserved_3: 1'b0,
          busy: engine_busy,
          gen: eng_csr_gen,
          init_done: init_done
      };
  assign status_word = sts_empty ? '0 : {1'b1, (CSR_DATA_W - 1 - STS_W)'(0), sts_pop_data};

  // Table t has its low word at offset 8t and its high word at 8t + 4.
  // Addresses below the block wrap to large offsets and match no table.
  assign table_desc_offset = read_addr_q[CSR_ADDR_W-1:2] - REG_TABLE_DESC0[CSR_ADDR_W-1:2];

  always_comb begin
    table_desc_word = '0;
    for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
      if (table_desc_offset[CSR_ADDR_W-3:1] == (CSR_ADDR_W - 3)'(table_index)) begin
        table_desc_word = table_desc_offset[0]
            ? CSR_DATA_W'(eng_csr_tbl_desc[table_index][DESC_W-1:CSR_DATA_W])
            : eng_csr_tbl_desc[table_index][CSR_DATA_W-1:0];
      end
    end
  end

  always_comb begin
    read_word = table_desc_word;
    for (int unsigned word = 0; word < KEY_WORDS; word++) begin
      if (read_addr_q == REG_CMD_KEY0 + CSR_ADDR_W'(word * STROBE_W)) begin
        read_word = cmd_key_words[CSR_DATA_W*word+:CSR_DATA_W];
      end
    end
    case (read_addr_q)
      REG_ID:          read_word = CHN_ID;
      REG_PARAMS:      read_word = params_word;
      REG_STATE:       read_word = state_word;
      REG_KICK_BOUND:  read_word = CSR_DATA_W'(kick_bound_q);
      REG_EXC_ACTION:  read_word = exc_action_word;
      REG_IRQ_PENDING: read_word = CSR_DATA_W'(irq_pending);
      REG_IRQ_ENABLE:  read_word = CSR_DATA_W'(irq_enable_q);
      REG_STATUS_POP:  read_word = status_word;
      REG_CMD_DESC_LO: read_word = cmd_desc_q[CSR_DATA_W-1:0];
      REG_CMD_DESC_HI: read_word = desc_hi_word;
      REG_CMD_RULE:    read_word = rule_word;
      REG_CMD_CTRL:    read_word = ctrl_word;
      default:         ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // COUNTERS AND OCCUPANCY
  // ---------------------------------------------------------------------------
  chn_csr_counters #(
      .NUM_TABLES      (NUM_TABLES),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .m_res_tvalid     (m_res_tvalid),
      .m_res_tready     (m_res_tready),
      .m_res_tdata      (m_res_tdata),
      .sts_push         (sts_push),
      .sts_push_data    (eng_csr_sts),
      .ovf_csr_valid    (ovf_csr_valid),
      .eng_csr_occupancy(eng_csr_occupancy),
      .read_en          (read_en),
      .read_addr        (read_addr_q),
      .read_word_valid  (read_word_valid_q),
      .read_word        (stats_word)
  );

endmodule
