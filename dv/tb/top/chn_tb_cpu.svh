class chn_tb_cpu;
  virtual chn_tb_if vif;
  chn_tb_ref_model model;
  chn_tb_epochs epochs;
  semaphore bus;

  chn_tb_cmd outstanding[$];
  chn_tb_cmd table_inserts[$];  // accepted since the last reset
  logic [7:0] next_tag = 8'd0;
  logic [CSR_DATA_W-1:0] stage_value[STAGE_WORDS];
  bit stage_known[STAGE_WORDS];
  int unsigned pushed = 0;
  int unsigned statuses = 0;
  longint unsigned write_handshake_cycle;  // later of the address and data handshakes
  longint unsigned read_address_cycle;
  longint unsigned address_handshake_cycle;
  longint unsigned data_handshake_cycle;
  longint unsigned response_cycle;  // first cycle of bvalid
  longint unsigned read_data_cycle;  // first cycle of rvalid
  int response_seed;
  bit responses_at_once = 1'b0;  // for tests that time an access from the one before

  function new(virtual chn_tb_if vif, chn_tb_ref_model model, chn_tb_epochs epochs);
    this.vif = vif;
    this.model = model;
    this.epochs = epochs;
    bus = new(1);
    if (!$value$plusargs("SEED=%d", response_seed)) begin
      response_seed = 1;
    end
    forget_staging();
  endfunction

  function void forget_staging();
    foreach (stage_known[index]) begin
      stage_known[index] = 1'b0;
    end
  endfunction

  // A reset drops the access on the bus, the commands and the statuses, and clears the staging
  // registers. The bus lock is made anew because a killed process may have held it.
  function void drop_in_flight();
    bus = new(1);
    outstanding.delete();
    table_inserts.delete();
    forget_staging();
    drive_idle();
  endfunction

  // BUS IDLE VALUES
  function void drive_idle();
    vif.s_axil_awvalid = 1'b0;
    vif.s_axil_awaddr = '0;
    vif.s_axil_wvalid = 1'b0;
    vif.s_axil_wdata = '0;
    vif.s_axil_wstrb = '0;
    vif.s_axil_bready = 1'b0;
    vif.s_axil_arvalid = 1'b0;
    vif.s_axil_araddr = '0;
    vif.s_axil_rready = 1'b0;
  endfunction

  // RESPONSE WAITS
  // Cycles a response waits with its ready low. Three responses in four are taken at once, and
  // the draws come from a stream of their own, seeded with the test seed, so that the
  // stimulus of every test stays as it was.
  function int unsigned response_wait();
    int unsigned draw = $unsigned($random(response_seed));
    if (responses_at_once) begin
      return 0;
    end
    case (draw % 8)
      0: return 1 + (draw / 8) % 8;
      1: return 1 + (draw / 8) % 2;
      default: return 0;
    endcase
  endfunction

  // The ready stays low until the response has been shown for wait_cycles cycles. Both tasks
  // return in the cycle of the handshake.
  task automatic take_write_response(int unsigned wait_cycles, output logic [1:0] resp);
    int unsigned shown = 0;
    forever begin
      if (vif.s_axil_bvalid === 1'b1) begin
        if (shown == 0) begin
          response_cycle = vif.cycle;
        end
        if (vif.s_axil_bready === 1'b1) begin
          break;
        end
        shown++;
        if (shown == wait_cycles) begin
          vif.s_axil_bready <= 1'b1;
        end
      end
      @(posedge vif.clk);
    end
    resp = vif.s_axil_bresp;
    vif.s_axil_bready <= 1'b0;
  endtask

  task automatic take_read_response(int unsigned wait_cycles, output logic [CSR_DATA_W-1:0] data,
                                    output logic [1:0] resp);
    int unsigned shown = 0;
    forever begin
      if (vif.s_axil_rvalid === 1'b1) begin
        if (shown == 0) begin
          read_data_cycle = vif.cycle;
        end
        if (vif.s_axil_rready === 1'b1) begin
          break;
        end
        shown++;
        if (shown == wait_cycles) begin
          vif.s_axil_rready <= 1'b1;
        end
      end
      @(posedge vif.clk);
    end
    data = vif.s_axil_rdata;
    resp = vif.s_axil_rresp;
    vif.s_axil_rready <= 1'b0;
  endtask

  // AXI4-LITE ACCESSES
  task automatic write(input logic [CSR_ADDR_W-1:0] addr, input logic [CSR_DATA_W-1:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int unsigned wait_cycles;
    bus.get(1);
    wait_cycles = response_wait();
    vif.s_axil_awvalid <= 1'b1;
    vif.s_axil_awaddr <= addr;
    vif.s_axil_wvalid <= 1'b1;
    vif.s_axil_wdata <= data;
    vif.s_axil_wstrb <= strb;
    vif.s_axil_bready <= wait_cycles == 0;
    while (!(address_done && data_done)) begin
      @(posedge vif.clk);
      if (!address_done && vif.s_axil_awready === 1'b1) begin
        address_done = 1'b1;
        vif.s_axil_awvalid <= 1'b0;
      end
      if (!data_done && vif.s_axil_wready === 1'b1) begin
        data_done = 1'b1;
        vif.s_axil_wvalid <= 1'b0;
      end
    end
    write_handshake_cycle = vif.cycle;
    @(posedge vif.clk);
    take_write_response(wait_cycles, resp);
    chn_tb_report::progress();
    bus.put(1);
  endtask

  task automatic read(input logic [CSR_ADDR_W-1:0] addr, output logic [CSR_DATA_W-1:0] data,
                      output logic [1:0] resp);
    int unsigned wait_cycles;
    bus.get(1);
    wait_cycles = response_wait();
    vif.s_axil_arvalid <= 1'b1;
    vif.s_axil_araddr <= addr;
    vif.s_axil_rready <= wait_cycles == 0;
    do begin
      @(posedge vif.clk);
    end while (vif.s_axil_arready !== 1'b1);
    read_address_cycle = vif.cycle;
    vif.s_axil_arvalid <= 1'b0;
    @(posedge vif.clk);
    take_read_response(wait_cycles, data, resp);
    if (addr == REG_STATE && resp == RESP_OKAY) begin
      note_status_level(32'(data[STATE_STATUS_LEVEL_LSB+:5]), read_data_cycle);
    end
    bus.put(1);
  endtask

  // STATUS PUSH BOUNDS
  // The status FIFO holds the statuses of the oldest commands outstanding. The interface
  // specification does not give the cycle in which STATE samples the level, only that the data
  // follow the address handshake, so the bounds stop at the reads before and after this one.
  function void note_status_level(int unsigned level, longint unsigned data_cycle);
    foreach (outstanding[index]) begin
      if (index < level) begin
        if (data_cycle + 1 < outstanding[index].present_from) begin
          outstanding[index].present_from = data_cycle + 1;
        end
      end else if (read_address_cycle - 1 > outstanding[index].absent_through) begin
        outstanding[index].absent_through = read_address_cycle - 1;
      end
    end
  endfunction

  // SPLIT ACCESSES
  // The caller holds the bus lock. Each valid rises its own number of cycles after the call, so
  // the two write channels and a read can meet in chosen cycles. A response before both write
  // handshakes ends the write, and the caller sees the handshake it lacks still at zero.
  task automatic write_split(input logic [CSR_ADDR_W-1:0] addr, input logic [CSR_DATA_W-1:0] data,
                             input logic [3:0] strb, input int unsigned address_delay,
                             input int unsigned data_delay, output logic [1:0] resp);
    int unsigned waited = 0;
    int unsigned wait_cycles = response_wait();
    address_handshake_cycle = 0;
    data_handshake_cycle = 0;
    vif.s_axil_bready <= wait_cycles == 0;
    forever begin
      if (waited == address_delay) begin
        vif.s_axil_awvalid <= 1'b1;
        vif.s_axil_awaddr  <= addr;
      end
      if (waited == data_delay) begin
        vif.s_axil_wvalid <= 1'b1;
        vif.s_axil_wdata  <= data;
        vif.s_axil_wstrb  <= strb;
      end
      @(posedge vif.clk);
      waited++;
      if (vif.s_axil_bvalid === 1'b1) begin
        break;
      end
      if (address_handshake_cycle == 0 && waited > address_delay && vif.s_axil_awready === 1'b1)
      begin
        address_handshake_cycle = vif.cycle;
        vif.s_axil_awvalid <= 1'b0;
      end
      if (data_handshake_cycle == 0 && waited > data_delay && vif.s_axil_wready === 1'b1) begin
        data_handshake_cycle = vif.cycle;
        vif.s_axil_wvalid <= 1'b0;
      end
    end
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_wvalid <= 1'b0;
    take_write_response(wait_cycles, resp);
    chn_tb_report::progress();
  endtask

  task automatic read_split(input logic [CSR_ADDR_W-1:0] addr, input int unsigned delay,
                            output logic [CSR_DATA_W-1:0] data, output logic [1:0] resp);
    int unsigned wait_cycles = response_wait();
    repeat (delay) @(posedge vif.clk);
    vif.s_axil_arvalid <= 1'b1;
    vif.s_axil_araddr <= addr;
    vif.s_axil_rready <= wait_cycles == 0;
    do begin
      @(posedge vif.clk);
    end while (vif.s_axil_arready !== 1'b1);
    read_address_cycle = vif.cycle;
    vif.s_axil_arvalid <= 1'b0;
    @(posedge vif.clk);
    take_read_response(wait_cycles, data, resp);
  endtask

  task automatic write_reg(input logic [CSR_ADDR_W-1:0] addr, input logic [CSR_DATA_W-1:0] data,
                           input logic [3:0] strb = 4'hF, input logic [1:0] expect_resp = RESP_OKAY);
    logic [1:0] resp;
    write(addr, data, strb, resp);
    if (resp !== expect_resp) begin
      chn_tb_report::error($sformatf("write %03h=%08h: response %0d, expected %0d", addr, data, resp,
                                     expect_resp));
    end
    if (addr == REG_EXC_ACTION && resp == RESP_OKAY) begin
      for (int unsigned lane = 0; lane < 4; lane++) begin
        if (strb[lane]) begin
          model.exc_action[8*lane+:8] = data[8*lane+:8];
        end
      end
      model.exc_action[1:0] = 2'b00;
      model.exc_action[31:16] = '0;
    end
  endtask

  task automatic read_reg(input logic [CSR_ADDR_W-1:0] addr, output logic [CSR_DATA_W-1:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== RESP_OKAY) begin
      chn_tb_report::error($sformatf("read %03h: response %0d", addr, resp));
    end
  endtask

  task automatic wait_init();
    logic [CSR_DATA_W-1:0] state;
    do begin
      read_reg(REG_STATE, state);
    end while (!state[STATE_INIT_DONE]);
  endtask

  task automatic read_state(output logic [3:0] cmd_level, output logic [4:0] status_level);
    logic [CSR_DATA_W-1:0] state;
    read_reg(REG_STATE, state);
    cmd_level = state[STATE_CMD_LEVEL_LSB+:4];
    status_level = state[STATE_STATUS_LEVEL_LSB+:5];
  endtask

  // COMMANDS
  task automatic stage_word(int unsigned index, logic [CSR_DATA_W-1:0] value);
    if (stage_known[index] && stage_value[index] == value) begin
      return;
    end
    write_reg(REG_CMD_KEY0 + 12'(4 * index), value);
    stage_value[index] = value;
    stage_known[index] = 1'b1;
  endtask

  task automatic stage(chn_tb_cmd cmd);
    if (cmd.uses_key()) begin
      for (int unsigned index = 0; index < CMD_KEY_WORDS; index++) begin
        stage_word(index, (index == CMD_KEY_WORDS - 1) ? {12'h0, cmd.key[KEY_W-1:288]} :
                   cmd.key[32*index+:32]);
      end
    end
    if (cmd.uses_desc()) begin
      stage_word(CMD_KEY_WORDS, cmd.desc[31:0]);
      stage_word(CMD_KEY_WORDS + 1, {28'h0, cmd.desc[DESC_W-1:32]});
    end
    if (cmd.uses_rule()) begin
      stage_word(CMD_KEY_WORDS + 2, {2'b00, cmd.rule_index, cmd.rule_priority});
    end
    stage_word(CMD_KEY_WORDS + 3, {8'h00, cmd.tag, 4'h0, cmd.table_num, 4'h0, cmd.opcode});
  endtask

  // Pushes after reading the FIFO level, draining statuses while the FIFO is full.
  task automatic push(chn_tb_cmd cmd);
    logic [3:0] cmd_level;
    logic [4:0] status_level;
    bit got;
    cmd.tag = next_tag++;
    stage(cmd);
    forever begin
      read_state(cmd_level, status_level);
      if (32'(cmd_level) < CMD_FIFO_DEPTH) begin
        break;
      end
      if (status_level != 0) begin
        collect(got);
      end
    end
    push_staged(cmd, RESP_OKAY);
  endtask

  // Writes CMD_PUSH with no level check, for the full-FIFO case.
  task automatic push_staged(chn_tb_cmd cmd, logic [1:0] expect_resp);
    logic [1:0] resp;
    if (expect_resp == RESP_OKAY) begin
      outstanding.push_back(cmd);
      if (cmd.opcode == OP_COMMIT) begin
        epochs.pushed++;
      end
    end
    write(REG_CMD_PUSH, 32'h1, 4'hF, resp);
    if (resp === RESP_OKAY) begin
      if (write_handshake_cycle > cmd.absent_through) begin
        cmd.absent_through = write_handshake_cycle;
      end
      if (cmd.opcode == OP_TABLE_INSERT) begin
        table_inserts.push_back(cmd);
      end
    end
    if (resp !== expect_resp) begin
      chn_tb_report::error($sformatf("push of %s: response %0d, expected %0d", cmd.text(), resp,
                                     expect_resp));
    end
    pushed++;
  endtask

  task automatic stage_and_push(chn_tb_cmd cmd, logic [1:0] expect_resp);
    cmd.tag = next_tag++;
    stage(cmd);
    push_staged(cmd, expect_resp);
  endtask

  // Pops one status and matches it to the oldest command.
  task automatic collect(output bit got);
    logic [CSR_DATA_W-1:0] data;
    status_t status;
    chn_tb_cmd cmd;
    read_reg(REG_STATUS_POP, data);
    status = data;
    got = status.valid;

    // The pop samples the FIFO in the cycle after its address handshake
    if (!status.valid) begin
      foreach (outstanding[index]) begin
        if (read_address_cycle + 1 > outstanding[index].absent_through) begin
          outstanding[index].absent_through = read_address_cycle + 1;
        end
      end
      if (data != 0) begin
        chn_tb_report::error($sformatf("STATUS_POP %08h without the valid bit", data));
      end
      return;
    end
    statuses++;
    chn_tb_report::progress();
    if (outstanding.size() == 0) begin
      chn_tb_report::error($sformatf("status %08h with no command outstanding", data));
      return;
    end
    cmd = outstanding.pop_front();
    if (read_address_cycle + 1 < cmd.present_from) begin
      cmd.present_from = read_address_cycle + 1;
    end
    if (status.tag != cmd.tag) begin
      chn_tb_report::error($sformatf("status %08h has tag %0d, expected the status of %s", data,
                                     status.tag, cmd.text()));
    end
    cmd.status = status;
    cmd.done = 1'b1;
    model.apply(cmd, status);
    if (cmd.opcode == OP_COMMIT) begin
      epochs.done++;
    end
  endtask

  task automatic sync();
    bit got;
    while (outstanding.size() != 0) begin
      collect(got);
      if (!got) begin
        repeat (4) @(posedge vif.clk);
      end
    end
  endtask

  task automatic run_cmd(chn_tb_cmd cmd);
    push(cmd);
    sync();
  endtask
endclass
