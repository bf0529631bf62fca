// Assertions bound into the command and status unit.
module chn_csr_checker
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT,
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          s_axil_awready,
    input logic                                          s_axil_wready,
    input logic                                          s_axil_bvalid,
    input logic                                          s_axil_bready,
    input logic     [                 1:0]               s_axil_bresp,
    input logic                                          s_axil_arready,
    input logic                                          s_axil_rvalid,
    input logic                                          s_axil_rready,
    input logic     [      CSR_DATA_W-1:0]               s_axil_rdata,
    input logic     [                 1:0]               s_axil_rresp,
    input logic                                          csr_eng_cmd_valid,
    input logic                                          eng_csr_cmd_ready,
    input logic                                          eng_csr_sts_valid,
    input logic                                          csr_eng_sts_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input chn_sts_t                                      eng_csr_sts,        // code only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          irq,
    input logic                                          write_push,
    input chn_cmd_t                                      cmd_push_data,
    input logic     [    KICK_BOUND_W-1:0]               csr_eng_kick_bound,
    input logic                                          cmd_push,
    input logic                                          cmd_pop,
    input logic                                          cmd_empty,
    input logic                                          cmd_full,
    input logic     [     CMD_LEVEL_W-1:0]               cmd_level,
    input logic                                          sts_push,
    input logic                                          sts_pop,
    input logic                                          sts_empty,
    input logic                                          sts_full,
    input logic     [     STS_LEVEL_W-1:0]               sts_level,
    input logic     [         NUM_IRQ-1:0]               irq_pending,
    input logic     [         NUM_IRQ-1:1]               irq_flag_set,
    input logic     [         NUM_IRQ-1:1]               irq_flag_clear,
    input logic     [         NUM_IRQ-1:0]               irq_enable_q,
    input logic                                          s_axil_arvalid,
    input logic     [      CSR_ADDR_W-1:0]               s_axil_araddr,
    input logic                                          read_en,
    /* verilator lint_off UNUSEDSIGNAL */  // word address only
    input logic     [      CSR_ADDR_W-1:0]               read_addr_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          m_res_tvalid,
    input logic                                          m_res_tready,
    input logic     [        RESULT_W-1:0]               m_res_tdata,
    input logic     [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_csr_valid,
    input logic     [      NUM_TABLES-1:0][   OCC_W-1:0] eng_csr_occupancy
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                   history_valid_q;  // one cycle out of reset
  logic [CMD_LEVEL_W-1:0] cmd_level_expected_q;
  logic [STS_LEVEL_W-1:0] sts_level_expected_q;
  logic                   write_resp_held_q;  // bvalid without bready last cycle
  logic [            1:0] write_resp_prev_q;
  logic                   read_resp_held_q;  // rvalid without rready last cycle
  logic [ CSR_DATA_W-1:0] read_data_prev_q;
  logic [            1:0] read_resp_prev_q;

  // ---------------------------------------------------------------------------
  // PREVIOUS CYCLE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= 1'b0;
      cmd_level_expected_q <= '0;
      sts_level_expected_q <= '0;
      write_resp_held_q <= 1'b0;
      read_resp_held_q <= 1'b0;
    end else begin
      history_valid_q <= 1'b1;
      cmd_level_expected_q <= cmd_level + CMD_LEVEL_W'(cmd_push) - CMD_LEVEL_W'(cmd_pop);
      sts_level_expected_q <= sts_level + STS_LEVEL_W'(sts_push) - STS_LEVEL_W'(sts_pop);
      write_resp_held_q <= s_axil_bvalid && !s_axil_bready;
      read_resp_held_q <= s_axil_rvalid && !s_axil_rready;
    end
  end

  always_ff @(posedge clk) begin
    write_resp_prev_q <= s_axil_bresp;
    read_data_prev_q  <= s_axil_rdata;
    read_resp_prev_q  <= s_axil_rresp;
  end

  // ---------------------------------------------------------------------------
  // AXI4-LITE HANDSHAKES
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_resp_held_q |-> s_axil_bvalid && s_axil_bresp == write_resp_prev_q);

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_resp_held_q |-> s_axil_rvalid && s_axil_rdata == read_data_prev_q
          && s_axil_rresp == read_resp_prev_q);

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR);

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  a_push_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push && cmd_full |=> s_axil_bvalid && s_axil_bresp == RESP_SLVERR);

  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push && !cmd_full |=> s_axil_bvalid && s_axil_bresp == RESP_OKAY);

  a_push_refused_keeps_staging :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push && cmd_full |=> $stable(cmd_push_data));

  a_kick_bound_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_eng_kick_bound <= KICK_BOUND_W'(KICK_BOUND_MAX));

  // ---------------------------------------------------------------------------
  // COMMAND FIFO
  // ---------------------------------------------------------------------------
  a_cmd_level :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cmd_level) <= CMD_FIFO_DEPTH);

  a_cmd_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> !cmd_full);

  a_cmd_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |-> !cmd_empty);

  a_cmd_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_valid_q |-> cmd_level == cmd_level_expected_q);

  a_cmd_valid :
  assert property (@(posedge clk) disable iff (!rst_n) csr_eng_cmd_valid == !cmd_empty);

  a_cmd_pop_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pop == (csr_eng_cmd_valid && eng_csr_cmd_ready));

  // ---------------------------------------------------------------------------
  // STATUS FIFO
  // ---------------------------------------------------------------------------
  a_sts_level :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sts_level) <= STS_FIFO_DEPTH);

  a_sts_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) sts_push |-> !sts_full);

  a_sts_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sts_pop |-> !sts_empty);

  a_sts_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_valid_q |-> sts_level == sts_level_expected_q);

  a_sts_ready :
  assert property (@(posedge clk) disable iff (!rst_n) csr_eng_sts_ready == !sts_full);

  a_sts_push_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push == (eng_csr_sts_valid && csr_eng_sts_ready));

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  a_status_available :
  assert property (@(posedge clk) disable iff (!rst_n) irq_pending[IRQ_STATUS] == !sts_empty);

  a_full_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push && eng_csr_sts.code == STS_FULL |=> irq_pending[IRQ_FULL]);

  a_invalid_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_push && eng_csr_sts.code == STS_INVALID |=> irq_pending[IRQ_INVALID]);

  // A set and a clear by software in the same cycle leave the bit set.
  for (genvar bit_index = IRQ_FULL; bit_index < NUM_IRQ; bit_index++) begin : g_flag
    a_set_beats_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_flag_set[bit_index] && irq_flag_clear[bit_index] |=> irq_pending[bit_index]);

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_flag_clear[bit_index] && !irq_flag_set[bit_index] |=> !irq_pending[bit_index]);

    a_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !irq_flag_clear[bit_index] && !irq_flag_set[bit_index] |=> $stable(
        irq_pending[bit_index]
    ));

    c_set_meets_clear :
    cover property (@(posedge clk) disable iff (!rst_n)
        irq_flag_set[bit_index] && irq_flag_clear[bit_index]);
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_pending & irq_enable_q));

  // ---------------------------------------------------------------------------
  // COUNTERS AND OCCUPANCY
  // ---------------------------------------------------------------------------
  // Every counter word is modelled as a plain 48-bit count of the events at
  // the ports. A read samples the counters as they stood when its address was
  // taken and the occupancy levels one cycle later.
  localparam int unsigned BLOCK_LSB = COUNT_INDEX_W + 2;
  localparam int unsigned OVF_COUNT_W = $clog2(OVERFLOW_ENTRIES + 1);

  /* verilator lint_off UNUSEDSIGNAL */  // counted fields only
  chn_result_t                                  result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         result_taken;
  logic                                         spilled;
  logic        [  COUNT_WORDS-1:0][COUNT_W-1:0] model_count_q;
  logic        [  OVF_COUNT_W-1:0]              ovf_occupancy;
  logic        [  OVF_COUNT_W-1:0]              ovf_occupancy_d1_q;
  logic        [  OVF_COUNT_W-1:0]              ovf_occupancy_d2_q;
  logic                                         read_address_taken;
  logic        [COUNT_INDEX_W-1:0]              address_index;
  logic        [COUNT_INDEX_W-1:0]              held_index;
  logic                                         stats_pending_q;  // read of either block in flight
  logic                                         stats_counter_q;  // a counter word, not COUNT_HI
  logic        [      COUNT_W-1:0]              stats_expected_q;
  logic        [   COUNT_HI_W-1:0]              count_hi_model_q;

  assign result = m_res_tdata;
  assign result_taken = m_res_tvalid && m_res_tready;
  assign spilled = sts_push && eng_csr_sts.code == STS_SPILLED;
  assign read_address_taken = s_axil_arvalid && s_axil_arready;
  assign address_index = s_axil_araddr[BLOCK_LSB-1:2];
  assign held_index = read_addr_q[BLOCK_LSB-1:2];

  always_comb begin
    ovf_occupancy = '0;
    for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
      ovf_occupancy = ovf_occupancy + OVF_COUNT_W'(ovf_csr_valid[entry] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
      ovf_occupancy_d1_q <= '0;
      ovf_occupancy_d2_q <= '0;
    end else begin
      if (result_taken) begin
        model_count_q[CNT_PKT] <= model_count_q[CNT_PKT] + 1'b1;
        if (result.action == ACT_CLASSIFY && !result.hit) begin
          model_count_q[CNT_MISS] <= model_count_q[CNT_MISS] + 1'b1;
        end
        model_count_q[CNT_EXC0+32'(result.exc_class)] <=
            model_count_q[CNT_EXC0+32'(result.exc_class)] + 1'b1;
        if (result.hit) begin
          model_count_q[CNT_MATCH0+32'(result.source)] <=
              model_count_q[CNT_MATCH0+32'(result.source)] + 1'b1;
        end
      end
      if (spilled) begin
        model_count_q[CNT_SPILL0+32'(eng_csr_sts.table_id)] <=
            model_count_q[CNT_SPILL0+32'(eng_csr_sts.table_id)] + 1'b1;
      end
      ovf_occupancy_d1_q <= ovf_occupancy;
      ovf_occupancy_d2_q <= ovf_occupancy_d1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_pending_q  <= 1'b0;
      stats_counter_q  <= 1'b0;
      count_hi_model_q <= '0;
    end else begin
      if (read_address_taken) begin
        stats_pending_q <= s_axil_araddr[CSR_ADDR_W-1:BLOCK_LSB+1]
            == REG_COUNT_HI[CSR_ADDR_W-1:BLOCK_LSB+1];
        stats_counter_q <= s_axil_araddr[CSR_ADDR_W-1:BLOCK_LSB]
            == REG_COUNT_HI[CSR_ADDR_W-1:BLOCK_LSB] && address_index != '0;
      end else if (s_axil_rvalid && !read_resp_held_q) begin
        stats_pending_q <= 1'b0;
        if (stats_pending_q && stats_counter_q) begin
          count_hi_model_q <= stats_expected_q[COUNT_W-1:CSR_DATA_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_address_taken) begin
      stats_expected_q <= (address_index == '0) ? COUNT_W'(count_hi_model_q)
          : model_count_q[address_index];
    end
    if (read_en && read_addr_q[CSR_ADDR_W-1:BLOCK_LSB] == REG_OCCUPANCY0[CSR_ADDR_W-1:BLOCK_LSB])
    begin
      stats_expected_q <= '0;
      if (32'(held_index) < NUM_TABLES) begin
        stats_expected_q <= COUNT_W'(eng_csr_occupancy[held_index]);
      end else if (held_index == COUNT_INDEX_W'(MATCH_SRC_OVERFLOW)) begin
        stats_expected_q <= COUNT_W'(ovf_occupancy_d2_q);
      end
    end
  end

  a_stats_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !read_resp_held_q && stats_pending_q
          |-> s_axil_rdata == stats_expected_q[CSR_DATA_W-1:0]);

  c_count_hi_after_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_address_taken && s_axil_araddr == REG_COUNT_HI && count_hi_model_q != '0);

  c_count_read_meets_result :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_address_taken && s_axil_araddr == REG_PKT_COUNT && result_taken);

  c_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_push && cmd_full);

  c_pop_meets_push :
  cover property (@(posedge clk) disable iff (!rst_n) sts_pop && sts_push);

endmodule

bind chn_csr chn_csr_checker #(
    .NUM_TABLES      (NUM_TABLES),
    .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
) u_checker (.*);
