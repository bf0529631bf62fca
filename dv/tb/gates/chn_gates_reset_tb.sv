// Netlist reset from an unknown state and first traffic, run in a four-state simulator.
module chn_gates_reset_tb
  import chn_ref_parse_pkg::*;
#(
    parameter int unsigned NUM_TABLES = 4,
    parameter int unsigned ROWS_PER_WAY = 32,
    parameter int unsigned OVERFLOW_ENTRIES = 16
);

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned PIPELINE_DEPTH = 28;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RESET_SETTLE = 2;  // reset cycles before the outputs are checked
  localparam int unsigned ACCESS_TIMEOUT = 32;
  localparam int unsigned STATUS_TIMEOUT = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned FIRST_ACCESS = 4;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned HEADERS_PER_BATCH = 12;
  localparam int unsigned BATCHES = 4;
  localparam int unsigned MAX_HEADERS = HEADERS_PER_BATCH * BATCHES;
  localparam int unsigned STALL_CYCLES = 2 * PIPELINE_DEPTH;

  localparam int unsigned HDR_USER_W = 26;
  localparam int unsigned RESULT_W = 64;
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned CSR_DATA_W = 32;
  localparam int unsigned DESC_W = 36;

  // Register map of the interface specification, section Registers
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
  localparam logic [CSR_ADDR_W-1:0] REG_PKT_COUNT = 12'h204;
  localparam logic [CSR_ADDR_W-1:0] REG_MISS_COUNT = 12'h208;
  localparam logic [CSR_ADDR_W-1:0] REG_OCCUPANCY = 12'h300;

  localparam logic [CSR_DATA_W-1:0] ID_VALUE = 32'h43484E10;
  localparam logic [CSR_DATA_W-1:0] KICK_BOUND_RESET = 32'd128;
  localparam logic [CSR_DATA_W-1:0] EXC_ACTION_RESET = 32'h0EA8;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // opcodes and status codes
  localparam logic [3:0] OP_TABLE_INSERT = 4'd1;
  localparam logic [3:0] OP_OVERFLOW_INSERT = 4'd3;
  localparam logic [3:0] OP_SET_TUPLE = 4'd5;
  localparam logic [3:0] OP_COMMIT = 4'd6;
  localparam logic [3:0] STATUS_OK = 4'd0;
  localparam logic [4:0] SOURCE_OVERFLOW = 5'd16;
  localparam logic [1:0] ACTION_CLASSIFY = 2'd0;

  // RESULT SINK MODES
  typedef enum logic [1:0] {
    SINK_READY,
    SINK_HELD,
    SINK_ALTERNATE
  } sink_mode_e;

  // RULES

  localparam int unsigned NUM_RULES = 3;
  localparam int unsigned RULE_NUMBER_W = $clog2(NUM_RULES);

  logic clk;
  logic rst_n;
  logic s_hdr_tvalid;
  logic s_hdr_tready;
  logic [DATA_WIDTH-1:0] s_hdr_tdata;
  logic [HDR_USER_W-1:0] s_hdr_tuser;
  logic m_res_tvalid;
  logic m_res_tready;
  logic [RESULT_W-1:0] m_res_tdata;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [CSR_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [CSR_DATA_W-1:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [CSR_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [CSR_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  int unsigned errors;
  int unsigned cycle;  // negedges since time zero
  int unsigned release_cycle;
  int unsigned reset_cycles_seen;
  bit in_reset;
  bit released;
  bit header_ready_seen;
  int unsigned first_ready_cycle;

  // expected results in header order
  logic [RESULT_W-1:0] expected_result[MAX_HEADERS];
  int unsigned accept_cycle[MAX_HEADERS];
  bit exact_latency[MAX_HEADERS];
  int unsigned headers_accepted;
  int unsigned results_seen;
  int unsigned expected_misses;
  sink_mode_e sink_mode;
  bit result_held;
  logic [RESULT_W-1:0] held_result;
  bit generation;
  logic [DESC_W-1:0] rule_descs[NUM_RULES];
  logic [KEY_WIDTH-1:0] rule_values[NUM_RULES];
  logic [15:0] rule_priorities[NUM_RULES];
  logic [13:0] rule_indices[NUM_RULES];
  logic [4:0] rule_sources[NUM_RULES];
  int unsigned rules_committed;

  // DUT
  // The netlist keeps the name and ports of the classifier top, and its
  // flops and macro contents start at X.
  chn_acl_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_hdr_tvalid(s_hdr_tvalid),
      .s_hdr_tready(s_hdr_tready),
      .s_hdr_tdata(s_hdr_tdata),
      .s_hdr_tuser(s_hdr_tuser),
      .m_res_tvalid(m_res_tvalid),
      .m_res_tready(m_res_tready),
      .m_res_tdata(m_res_tdata),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD);
      clk = ~clk;
    end
  end

  // REPORTING
  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      if (released) begin
        $display("ERROR cycle %0d after release: %s", cycle - release_cycle, message);
      end else begin
        $display("ERROR cycle %0d in reset: %s", cycle, message);
      end
    end
  endtask

  // EXPECTED RESULTS
  // The key and class come from the header-parsing model, the action from the
  // reset value of EXC_ACTION and the match from the rule lists below.
  // top length bits of a field of width bits
  function automatic logic [127:0] prefix_bits(input int unsigned length, input int unsigned width);
    logic [127:0] bits;
    bits = '0;
    for (int unsigned i = 0; i < length; i++) begin
      bits[width-1-i] = 1'b1;
    end
    return bits;
  endfunction

  function automatic logic [KEY_WIDTH-1:0] expand_mask(input logic [DESC_W-1:0] desc);
    logic [KEY_WIDTH-1:0] mask;
    mask[307:180] = prefix_bits(int'(desc[35:28]), 128);
    mask[179:52] = prefix_bits(int'(desc[27:20]), 128);
    mask[51:36] = 16'(prefix_bits(int'(desc[19:15]), 16));
    mask[35:20] = 16'(prefix_bits(int'(desc[14:10]), 16));
    mask[19:12] = 8'(prefix_bits(int'(desc[9:6]), 8));
    mask[11:10] = 2'(prefix_bits(int'(desc[5:4]), 2));
    mask[9:0] = 10'(prefix_bits(int'(desc[3:0]), 10));
    return mask;
  endfunction

  // Highest priority, then the lower rule index, then the lower source
  // (tables before the overflow array).
  function automatic logic [34:0] rank(input logic [15:0] priority_value,
                                       input logic [13:0] rule_index, input logic [4:0] source);
    return {priority_value, ~rule_index, ~source};
  endfunction

  function automatic logic [RESULT_W-1:0] expected_word(input logic [DATA_WIDTH-1:0] data,
                                                        input logic [HDR_USER_W-1:0] user,
                                                        input bit tag, input int unsigned count);
    ref_parse_t parsed;
    logic [1:0] action;
    logic [RESULT_W-1:0] word;
    logic [34:0] candidate;
    logic [34:0] best_rank;
    logic [RULE_NUMBER_W-1:0] best;
    bit matched;
    bit hit;
    parsed = ref_parse(data, user[15:0], user[25:16]);
    action = EXC_ACTION_RESET[2*parsed.exc_class+:2];
    hit = 1'b0;
    best = '0;
    best_rank = '0;
    if (action == ACTION_CLASSIFY) begin
      for (int unsigned r = 0; r < count; r++) begin
        candidate = rank(rule_priorities[r], rule_indices[r], rule_sources[r]);
        matched   = (parsed.key & expand_mask(rule_descs[r])) == rule_values[r];
        if (matched && (!hit || candidate > best_rank)) begin
          hit = 1'b1;
          best = RULE_NUMBER_W'(r);
          best_rank = candidate;
        end
      end
    end
    word = '0;
    if (hit) begin
      word[13:0]  = rule_indices[best];
      word[29:14] = rule_priorities[best];
      word[34:30] = rule_sources[best];
      word[35]    = 1'b1;
    end
    word[36] = tag;
    word[39:37] = parsed.exc_class;
    word[41:40] = action;
    return word;
  endfunction

  // FRAMES
  // Byte i of the frame is bits [8i+7:8i].
  function automatic logic [DATA_WIDTH-1:0] put_bytes(
      input logic [DATA_WIDTH-1:0] data, input int unsigned offset, input logic [127:0] value,
      input int unsigned count);
    logic [DATA_WIDTH-1:0] result;
    result = data;
    for (int unsigned i = 0; i < count; i++) begin
      result[8*(offset+i)+:8] = value[8*(count-1-i)+:8];
    end
    return result;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] ethernet(input logic [15:0] ether_type);
    logic [DATA_WIDTH-1:0] data;
    data = '0;
    data = put_bytes(data, 0, 128'(48'h02_00_00_00_00_01), 6);
    data = put_bytes(data, 6, 128'(48'h02_00_00_00_00_02), 6);
    data = put_bytes(data, 12, 128'(ether_type), 2);
    return data;
  endfunction

  // IPv4 with IHL 5 plus the given option words, and four L4 bytes
  function automatic logic [DATA_WIDTH-1:0] ipv4_frame(
      input logic [31:0] source, input logic [31:0] destination, input logic [7:0] protocol,
      input logic [15:0] source_port, input logic [15:0] destination_port,
      input logic [12:0] fragment_offset, input int unsigned option_words,
      input logic [15:0] total_length);
    logic [DATA_WIDTH-1:0] data;
    int unsigned l4;
    data = ethernet(16'h0800);
    data = put_bytes(data, 14, 128'(8'h40 | 8'(5 + option_words)), 1);
    data = put_bytes(data, 16, 128'(total_length), 2);
    data = put_bytes(data, 20, 128'({3'b000, fragment_offset}), 2);
    data = put_bytes(data, 22, 128'(8'd64), 1);
    data = put_bytes(data, 23, 128'(protocol), 1);
    data = put_bytes(data, 26, 128'(source), 4);
    data = put_bytes(data, 30, 128'(destination), 4);
    for (int unsigned i = 0; i < option_words; i++) begin
      data = put_bytes(data, 34 + 4 * i, 128'(32'h01010101), 4);
    end
    l4   = 34 + 4 * option_words;
    data = put_bytes(data, l4, 128'(source_port), 2);
    data = put_bytes(data, l4 + 2, 128'(destination_port), 2);
    return data;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] ipv6_frame(
      input logic [127:0] source, input logic [127:0] destination, input logic [7:0] next_header,
      input logic [15:0] source_port, input logic [15:0] destination_port,
      input logic [15:0] payload_length);
    logic [DATA_WIDTH-1:0] data;
    data = ethernet(16'h86DD);
    data = put_bytes(data, 14, 128'(32'h6000_0000), 4);
    data = put_bytes(data, 18, 128'(payload_length), 2);
    data = put_bytes(data, 20, 128'(next_header), 1);
    data = put_bytes(data, 21, 128'(8'd64), 1);
    data = put_bytes(data, 22, source, 16);
    data = put_bytes(data, 38, destination, 16);
    data = put_bytes(data, 54, 128'(source_port), 2);
    data = put_bytes(data, 56, 128'(destination_port), 2);
    return data;
  endfunction

  // OUTPUT CHECKS
  // Inputs change at the falling edge and outputs at the rising edge, so every
  // port is sampled one time unit before the rising edge, where both are
  // settled. A valid and ready pair seen there is a transfer at that edge.
  logic [7:0] control_outputs;
  logic [6:0] reset_low_outputs;

  assign control_outputs = {
    s_hdr_tready,
    m_res_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  assign reset_low_outputs = {
    s_hdr_tready,
    m_res_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  task automatic to_sample_point();
    @(negedge clk);
    #(HALF_PERIOD - 1);
  endtask

  initial begin
    forever begin
      to_sample_point();
      cycle++;
      check_outputs();
    end
  end

  task automatic check_outputs();
    // in reset
    if (in_reset) begin
      reset_cycles_seen++;
      if (reset_cycles_seen > RESET_SETTLE && reset_low_outputs !== '0) begin
        fail($sformatf(
             "in reset, ready and valid outputs %b, expected all low (s_hdr_tready first)",
             reset_low_outputs
             ));
      end
    end
    if (!released) begin
      return;
    end

    // after the release
    if ($isunknown(control_outputs)) begin
      fail($sformatf("control outputs %b (s_hdr_tready first, irq last)", control_outputs));
    end
    if (s_axil_bvalid === 1'b1 && $isunknown(s_axil_bresp)) begin
      fail($sformatf("bresp %b while bvalid", s_axil_bresp));
    end
    // Icarus finds X in some concatenations of known ports, so each port is tested alone.
    if (s_axil_rvalid === 1'b1 && ($isunknown(s_axil_rresp) || $isunknown(s_axil_rdata))) begin
      fail($sformatf("rresp %b rdata %h while rvalid", s_axil_rresp, s_axil_rdata));
    end
    if (s_hdr_tready === 1'b1 && !header_ready_seen) begin
      header_ready_seen = 1'b1;
      first_ready_cycle = cycle - release_cycle;
    end

    // header accepted at the coming edge
    if (s_hdr_tvalid === 1'b1 && s_hdr_tready === 1'b1) begin
      if (headers_accepted >= MAX_HEADERS) begin
        fail("more headers than the testbench holds");
      end else begin
        expected_result[headers_accepted] =
            expected_word(s_hdr_tdata, s_hdr_tuser, generation, rules_committed);
        accept_cycle[headers_accepted] = cycle;
        exact_latency[headers_accepted] = sink_mode == SINK_READY;
        if (expected_result[headers_accepted][41:40] == ACTION_CLASSIFY &&
            !expected_result[headers_accepted][35]) begin
          expected_misses++;
        end
        headers_accepted++;
      end
    end

    // a result not taken stays valid and stable
    if (result_held && (m_res_tvalid !== 1'b1 || m_res_tdata !== held_result)) begin
      fail($sformatf(
           "result %h not taken, then valid %b with %h", held_result, m_res_tvalid, m_res_tdata));
    end
    result_held = m_res_tvalid === 1'b1 && m_res_tready !== 1'b1;
    held_result = m_res_tdata;

    // result taken at the coming edge
    if (m_res_tvalid === 1'b1 && m_res_tready === 1'b1) begin
      if (results_seen >= headers_accepted) begin
        fail($sformatf("result %h with no header waiting", m_res_tdata));
      end else begin
        if (m_res_tdata !== expected_result[results_seen]) begin
          fail($sformatf(
               "result %0d is %h, expected %h",
               results_seen,
               m_res_tdata,
               expected_result[results_seen]
               ));
        end
        if (exact_latency[results_seen] && cycle - accept_cycle[results_seen] != PIPELINE_DEPTH)
        begin
          fail($sformatf(
               "result %0d after %0d cycles, expected %0d",
               results_seen,
               cycle - accept_cycle[results_seen],
               PIPELINE_DEPTH
               ));
        end
      end
      results_seen++;
    end
  endtask

  // RESULT SINK
  initial begin
    forever begin
      @(negedge clk);
      m_res_tready = sink_mode == SINK_READY || (sink_mode == SINK_ALTERNATE && !m_res_tready);
    end
  end

  // WATCHDOG
  initial begin
    wait (released);
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("no end in %0d cycles after release", WATCHDOG_CYCLES));
    $display("GATES RESET: FAIL (%0d errors)", errors);
    $fatal(1, "reset from X failed");
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // AXI4-LITE ACCESSES
  // Each access drives at a falling edge and waits for its handshakes at the
  // sample points.
  task automatic read_register(input logic [CSR_ADDR_W-1:0] address,
                               output logic [CSR_DATA_W-1:0] data, output logic [1:0] response);
    int unsigned waited;
    bit          taken;
    data = 'x;
    response = 'x;
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr = address;
    waited = 0;
    do begin
      #(HALF_PERIOD - 1);
      taken = s_axil_arready === 1'b1;
      waited++;
      @(negedge clk);
    end while (!taken && waited < ACCESS_TIMEOUT);
    s_axil_arvalid = 1'b0;
    if (!taken) begin
      fail($sformatf("read of 0x%03h: no arready in %0d cycles", address, ACCESS_TIMEOUT));
      return;
    end
    waited = 0;
    #(HALF_PERIOD - 1);
    while (s_axil_rvalid !== 1'b1 && waited < ACCESS_TIMEOUT) begin
      to_sample_point();
      waited++;
    end
    if (s_axil_rvalid !== 1'b1) begin
      fail($sformatf("read of 0x%03h: no rvalid in %0d cycles", address, ACCESS_TIMEOUT));
      return;
    end
    data = s_axil_rdata;
    response = s_axil_rresp;
  endtask

  task automatic write_register(input logic [CSR_ADDR_W-1:0] address,
                                input logic [CSR_DATA_W-1:0] data, output logic [1:0] response);
    int unsigned waited;
    bit          address_taken;
    bit          data_taken;
    response = 'x;
    address_taken = 1'b0;
    data_taken = 1'b0;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = address;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hf;
    waited = 0;
    do begin
      #(HALF_PERIOD - 1);
      address_taken = address_taken || (s_axil_awvalid && s_axil_awready === 1'b1);
      data_taken = data_taken || (s_axil_wvalid && s_axil_wready === 1'b1);
      waited++;
      @(negedge clk);
      s_axil_awvalid = !address_taken;
      s_axil_wvalid  = !data_taken;
    end while (!(address_taken && data_taken) && waited < ACCESS_TIMEOUT);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    if (!(address_taken && data_taken)) begin
      fail($sformatf("write of 0x%03h: not accepted in %0d cycles", address, ACCESS_TIMEOUT));
      return;
    end
    waited = 0;
    #(HALF_PERIOD - 1);
    while (s_axil_bvalid !== 1'b1 && waited < ACCESS_TIMEOUT) begin
      to_sample_point();
      waited++;
    end
    if (s_axil_bvalid !== 1'b1) begin
      fail($sformatf("write of 0x%03h: no bvalid in %0d cycles", address, ACCESS_TIMEOUT));
      return;
    end
    response = s_axil_bresp;
  endtask

  task automatic expect_register(input logic [CSR_ADDR_W-1:0] address,
                                 input logic [CSR_DATA_W-1:0] expected, input string name);
    logic [CSR_DATA_W-1:0] data;
    logic [           1:0] response;
    read_register(address, data, response);
    if (data !== expected || response !== RESP_OKAY) begin
      fail($sformatf("%s read %h response %b, expected %h OKAY", name, data, response, expected));
    end
  endtask

  task automatic write_checked(input logic [CSR_ADDR_W-1:0] address,
                               input logic [CSR_DATA_W-1:0] data);
    logic [1:0] response;
    write_register(address, data, response);
    if (response !== RESP_OKAY) begin
      fail($sformatf("write of 0x%03h response %b, expected OKAY", address, response));
    end
  endtask

  // COMMANDS
  // Every command is pushed alone and its status popped before the next one.
  task automatic run_command(input logic [3:0] opcode, input logic [3:0] table_number,
                             input logic [DESC_W-1:0] desc, input logic [KEY_WIDTH-1:0] key,
                             input logic [15:0] priority_value, input logic [13:0] rule_index,
                             input logic [7:0] tag, input bit overflow_location);
    logic        [CSR_DATA_W-1:0] status;
    logic        [           1:0] response;
    logic        [           3:0] status_table;
    int unsigned                  polls;
    for (int unsigned i = 0; i < 10; i++) begin
      write_checked(REG_CMD_KEY0 + 12'(4 * i), 32'(key >> (32 * i)));
    end
    write_checked(REG_CMD_DESC_LO, desc[31:0]);
    write_checked(REG_CMD_DESC_HI, 32'(desc[35:32]));
    write_checked(REG_CMD_RULE, {2'b00, rule_index, priority_value});
    write_checked(REG_CMD_CTRL, {8'h00, tag, 4'h0, table_number, 4'h0, opcode});
    write_checked(REG_CMD_PUSH, 32'h0);
    polls = 0;
    do begin
      read_register(REG_STATUS_POP, status, response);
      polls++;
    end while (status[31] !== 1'b1 && polls < STATUS_TIMEOUT);
    if (status[31] !== 1'b1) begin
      fail($sformatf("opcode %0d: no status in %0d polls", opcode, STATUS_TIMEOUT));
      return;
    end
    status_table = (opcode == OP_TABLE_INSERT || opcode == OP_SET_TUPLE) ? table_number : 4'd0;
    if (response !== RESP_OKAY || status[3:0] !== STATUS_OK || status[4] !== overflow_location ||
        status[19:16] !== status_table || status[27:20] !== tag || status[30:28] !== 3'b000) begin
      fail($sformatf(
           "opcode %0d: status %h response %b, expected OK, table %0d, tag %h",
           opcode,
           status,
           response,
           status_table,
           tag
           ));
    end
  endtask

  // HEADERS
  // Back to back, with the sink ready or stalled. A stalled sink stays low
  // until the results have queued up and then takes one every other cycle. All
  // results are in before the task ends.
  task automatic send_headers(input string batch, input bit stall);
    logic        [DATA_WIDTH-1:0] frames [HEADERS_PER_BATCH];
    logic        [HDR_USER_W-1:0] users  [HEADERS_PER_BATCH];
    int unsigned                  waited;
    bit                           taken;

    // well-formed and hitting or missing the rules
    frames[0] =
        ipv4_frame(32'hC0A8_0107, 32'h0A00_0001, PROTO_UDP, 16'd1000, 16'd53, 13'd0, 0, 16'd46);
    users[0] = {10'd3, 16'd60};
    frames[1] =
        ipv4_frame(32'hC0A8_0107, 32'h0A00_0002, PROTO_UDP, 16'd1000, 16'd53, 13'd0, 0, 16'd46);
    users[1] = {10'd3, 16'd60};
    frames[2] =
        ipv4_frame(32'hC0A8_0107, 32'h0A00_0001, PROTO_TCP, 16'd40000, 16'd443, 13'd0, 0, 16'd46);
    users[2] = {10'd700, 16'd60};
    frames[3] =
        ipv4_frame(32'hC0A8_0107, 32'h0A00_0002, PROTO_TCP, 16'd40000, 16'd443, 13'd0, 0, 16'd46);
    users[3] = {10'd700, 16'd60};
    frames[4] = ipv6_frame(
        128'h2001_0db8_0000_0001_0000_0000_0000_0005,
        128'h2001_0db8_ffff_0000_0000_0000_0000_0009,
        PROTO_UDP,
        16'd5353,
        16'd5353,
        16'd8
    );
    users[4] = {10'd1, 16'd62};
    frames[5] = ipv6_frame(
        128'h2001_0db8_0000_0002_0000_0000_0000_0005,
        128'h2001_0db8_ffff_0000_0000_0000_0000_0009,
        PROTO_TCP,
        16'd5353,
        16'd80,
        16'd20
    );
    users[5] = {10'd1, 16'd74};
    frames[6] = ipv4_frame(32'h0A0A_0A0A, 32'h0A00_0001, PROTO_UDP, 16'd7, 16'd9, 13'd0, 2, 16'd54);
    users[6] = {10'd1023, 16'd68};

    // exception classes
    frames[7] = frames[0];  // truncated
    users[7] = {10'd3, 16'd10};
    frames[8] = ethernet(16'h0806);  // not IP
    users[8] = {10'd5, 16'd60};
    frames[9] = ipv4_frame(32'hC0A8_0107, 32'h0A00_0002, PROTO_UDP, 16'd1000, 16'd53, 13'd100, 0,
                           16'd46);  // non-first fragment
    users[9] = {10'd3, 16'd60};
    frames[10] = ipv4_frame(32'hC0A8_0107, 32'h0A00_0001, PROTO_UDP, 16'd1000, 16'd53, 13'd0, 0,
                            16'd200);  // length mismatch
    users[10] = {10'd3, 16'd60};
    frames[11] = ipv6_frame(
        128'h2001_0db8_0000_0001_0000_0000_0000_0005,
        128'h2001_0db8_ffff_0000_0000_0000_0000_0009,
        PROTO_UDP,
        16'd5353,
        16'd5353,
        16'd8
    );
    frames[11] = put_bytes(frames[11], 14, 128'(8'h40), 1);  // bad version
    users[11] = {10'd1, 16'd62};

    @(negedge clk);
    sink_mode = stall ? SINK_ALTERNATE : SINK_READY;
    for (int unsigned i = 0; i < HEADERS_PER_BATCH; i++) begin
      s_hdr_tvalid = 1'b1;
      s_hdr_tdata = frames[i];
      s_hdr_tuser = users[i];
      waited = 0;
      do begin
        #(HALF_PERIOD - 1);
        taken = s_hdr_tready === 1'b1;
        waited++;
        @(negedge clk);
      end while (!taken && waited < ACCESS_TIMEOUT);
      if (!taken) begin
        fail($sformatf("%s header %0d: no s_hdr_tready in %0d cycles", batch, i, ACCESS_TIMEOUT));
      end
    end
    s_hdr_tvalid = 1'b0;
    s_hdr_tdata  = '0;
    s_hdr_tuser  = '0;

    if (stall) begin
      sink_mode = SINK_HELD;
      repeat (STALL_CYCLES) @(negedge clk);
      sink_mode = SINK_ALTERNATE;
    end

    waited = 0;
    while (results_seen < headers_accepted && waited < 4 * PIPELINE_DEPTH) begin
      to_sample_point();
      waited++;
    end
    @(negedge clk);
    sink_mode = SINK_READY;
    if (results_seen != headers_accepted) begin
      fail($sformatf("%s: %0d results for %0d headers", batch, results_seen, headers_accepted));
    end
  endtask

  // STIMULUS
  initial begin
    logic        [CSR_DATA_W-1:0] data;
    logic        [           1:0] response;
    int unsigned                  read_cycle;

    errors = 0;
    cycle = 0;
    release_cycle = 0;
    reset_cycles_seen = 0;
    in_reset = 1'b1;
    released = 1'b0;
    header_ready_seen = 1'b0;
    first_ready_cycle = 0;
    headers_accepted = 0;
    results_seen = 0;
    expected_misses = 0;
    sink_mode = SINK_READY;
    result_held = 1'b0;
    held_result = '0;
    generation = 1'b0;
    rules_committed = 0;

    // Idle inputs, sinks ready
    rst_n = 1'b0;
    s_hdr_tvalid = 1'b0;
    s_hdr_tdata = '0;
    s_hdr_tuser = '0;
    m_res_tready = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b1;

    // Rules: an IPv4 destination /32 in table 0 (key bits outside the
    // prefixes set, which the block must ignore), an IPv6 source /64 in
    // table 1 and IPv4 UDP in the overflow array.
    rule_descs[0] = {8'd0, 8'd32, 5'd0, 5'd0, 4'd0, 2'd2, 4'd0};
    rule_values[0] = {128'h0, 128'h0A00_0001 << 96, 16'd0, 16'd0, 8'd0, FAMILY_IPV4, 10'd0};
    rule_priorities[0] = 16'd100;
    rule_indices[0] = 14'd5;
    rule_sources[0] = 5'd0;
    rule_descs[1] = {8'd64, 8'd0, 5'd0, 5'd0, 4'd0, 2'd2, 4'd0};
    rule_values[1] = {
      128'h2001_0db8_0000_0001 << 64, 128'h0, 16'd0, 16'd0, 8'd0, FAMILY_IPV6, 10'd0
    };
    rule_priorities[1] = 16'd90;
    rule_indices[1] = 14'd7;
    rule_sources[1] = 5'd1;
    rule_descs[2] = {8'd0, 8'd0, 5'd0, 5'd0, 4'd8, 2'd2, 4'd0};
    rule_values[2] = {128'h0, 128'h0, 16'd0, 16'd0, PROTO_UDP, FAMILY_IPV4, 10'd0};
    rule_priorities[2] = 16'd50;
    rule_indices[2] = 14'd9;
    rule_sources[2] = SOURCE_OVERFLOW;

    wait_cycles(RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    released = 1'b1;
    release_cycle = cycle;

    // Accesses during the table initialization
    wait_cycles(FIRST_ACCESS);
    expect_register(REG_ID, ID_VALUE, "ID");
    write_checked(REG_IRQ_ENABLE, 32'h7);
    read_cycle = cycle - release_cycle;
    read_register(REG_STATE, data, response);
    if (read_cycle < ROWS_PER_WAY && (data[0] !== 1'b0 || response !== RESP_OKAY)) begin
      fail($sformatf(
           "STATE read %h response %b during the initialization, expected [0] low", data, response
           ));
    end

    // Initialization done
    wait (header_ready_seen);
    if (first_ready_cycle < ROWS_PER_WAY) begin
      fail($sformatf(
           "s_hdr_tready high %0d cycles after release, before the %0d-row initialization",
           first_ready_cycle,
           ROWS_PER_WAY
           ));
    end
    read_register(REG_STATE, data, response);
    if (data[1:0] !== 2'b01 || data[7:4] !== 4'd1 || data[11:8] !== 4'd0 ||
        data[20:16] !== 5'd0 || response !== RESP_OKAY) begin
      fail($sformatf(
           "STATE read %h response %b, expected initialization done, G 0, engine idle",
           data,
           response
           ));
    end

    // Reset values
    expect_register(
        REG_PARAMS, {
        8'(PIPELINE_DEPTH), 8'(OVERFLOW_ENTRIES), 8'($clog2(ROWS_PER_WAY)), 8'(NUM_TABLES)},
        "PARAMS");
    expect_register(REG_KICK_BOUND, KICK_BOUND_RESET, "KICK_BOUND");
    expect_register(REG_EXC_ACTION, EXC_ACTION_RESET, "EXC_ACTION");
    expect_register(REG_IRQ_PENDING, 32'h0, "IRQ_PENDING");
    expect_register(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE");
    expect_register(REG_PKT_COUNT, 32'h0, "PKT_COUNT");
    for (int unsigned t = 0; t < NUM_TABLES; t++) begin
      expect_register(REG_OCCUPANCY + 12'(4 * t), 32'h0, "OCCUPANCY");
    end
    if (irq !== 1'b0) begin
      fail($sformatf("irq %b with nothing pending", irq));
    end

    // Both generations empty
    send_headers("empty", 1'b0);

    // Rules in the shadow generation only
    run_command(OP_SET_TUPLE, 4'd0, rule_descs[0], '0, '0, '0, 8'h11, 1'b0);
    run_command(OP_SET_TUPLE, 4'd1, rule_descs[1], '0, '0, '0, 8'h12, 1'b0);
    run_command(
        OP_TABLE_INSERT, 4'd0, '0,
        rule_values[0] | {128'hDEAD_BEEF, 128'h0, 16'hFFFF, 16'hFFFF, 8'hFF, 2'b00, 10'h3FF},
        rule_priorities[0], rule_indices[0], 8'h13, 1'b0);
    run_command(OP_TABLE_INSERT, 4'd1, '0, rule_values[1], rule_priorities[1], rule_indices[1],
                8'h14, 1'b0);
    run_command(OP_OVERFLOW_INSERT, 4'd0, rule_descs[2], rule_values[2], rule_priorities[2],
                rule_indices[2], 8'h15, 1'b1);
    send_headers("uncommitted", 1'b0);

    // Committed rules
    run_command(OP_COMMIT, 4'd0, '0, '0, '0, '0, 8'h16, 1'b0);
    generation = 1'b1;
    rules_committed = NUM_RULES;
    expect_register(REG_STATE, 32'h0000_0003 | (32'd1 << 4), "STATE after the commit");
    send_headers("committed", 1'b0);
    send_headers("stalled sink", 1'b1);

    // Counters and interrupt after the traffic
    expect_register(REG_PKT_COUNT, headers_accepted, "PKT_COUNT");
    expect_register(REG_MISS_COUNT, expected_misses, "MISS_COUNT");
    if (irq !== 1'b0) begin
      fail($sformatf("irq %b with every status popped", irq));
    end
    wait_cycles(4);

    if (errors == 0 && headers_accepted == MAX_HEADERS && results_seen == headers_accepted) begin
      $display("GATES RESET: PASS (%0d headers checked, s_hdr_tready after %0d cycles)",
               results_seen, first_ready_cycle);
    end else begin
      $display("GATES RESET: FAIL (%0d errors, %0d results of %0d headers)", errors, results_seen,
               headers_accepted);
      $fatal(1, "reset from X failed");
    end
    $finish;
  end

endmodule
