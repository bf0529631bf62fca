// Formal harness of the interrupt pending bits and the FIFO handshakes of the register unit.
// The formal initial state comes from the declaration value of first_cycle_q, unit outputs that no
// property reads are left open and only some fields and outputs are checked.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off PINCONNECTEMPTY */
/* verilator lint_off UNUSEDSIGNAL */
module chn_fv_csr
  import chn_acl_pkg::*;
#(
    localparam int unsigned NUM_TABLES = 4,
    localparam int unsigned ROWS_PER_WAY = 32,
    localparam int unsigned OVERFLOW_ENTRIES = 16
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                s_axil_awvalid,
    input logic           [      CSR_ADDR_W-1:0]               s_axil_awaddr,
    input logic                                                s_axil_wvalid,
    input logic           [      CSR_DATA_W-1:0]               s_axil_wdata,
    input logic           [                 3:0]               s_axil_wstrb,
    input logic                                                s_axil_bready,
    input logic                                                s_axil_arvalid,
    input logic           [      CSR_ADDR_W-1:0]               s_axil_araddr,
    input logic                                                s_axil_rready,
    input logic                                                eng_csr_cmd_ready,
    input logic                                                eng_csr_sts_valid,
    input chn_sts_t                                            eng_csr_sts,
    input logic                                                eng_csr_gen,
    input chn_eng_state_e                                      eng_csr_state,
    input chn_desc_t      [      NUM_TABLES-1:0]               eng_csr_tbl_desc,
    input logic                                                init_done,
    input logic                                                m_res_tvalid,
    input logic                                                m_res_tready,
    input logic           [        RESULT_W-1:0]               m_res_tdata,
    input logic           [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_csr_valid,
    input logic           [      NUM_TABLES-1:0][   OCC_W-1:0] eng_csr_occupancy
);

  localparam int unsigned WORD_W = CSR_ADDR_W - 2;
  localparam logic [WORD_W-1:0] WORD_IRQ_PENDING = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = WORD_W'(12'h018 >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS_POP = WORD_W'(12'h01C >> 2);
  localparam logic [WORD_W-1:0] WORD_CMD_PUSH = WORD_W'(12'h058 >> 2);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned STS_DEPTH = 16;
  localparam int unsigned BIT_STATUS = 0;
  localparam int unsigned BIT_FULL = 1;
  localparam int unsigned BIT_INVALID = 2;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // Every run starts in reset (Reset section). Reset stays free afterwards.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  logic                  s_axil_awready;
  logic                  s_axil_wready;
  logic                  s_axil_bvalid;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arready;
  logic                  s_axil_rvalid;
  logic [CSR_DATA_W-1:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  csr_eng_cmd_valid;
  logic                  csr_eng_sts_ready;
  logic                  irq;

  chn_csr #(
      .NUM_TABLES      (NUM_TABLES),
      .ROWS_PER_WAY    (ROWS_PER_WAY),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .csr_eng_cmd_valid (csr_eng_cmd_valid),
      .eng_csr_cmd_ready (eng_csr_cmd_ready),
      .csr_eng_cmd       (),
      .eng_csr_sts_valid (eng_csr_sts_valid),
      .csr_eng_sts_ready (csr_eng_sts_ready),
      .eng_csr_sts       (eng_csr_sts),
      .csr_eng_kick_bound(),
      .csr_res_exc_action(),
      .eng_csr_gen       (eng_csr_gen),
      .eng_csr_state     (eng_csr_state),
      .eng_csr_tbl_desc  (eng_csr_tbl_desc),
      .init_done         (init_done),
      .irq               (irq),
      .m_res_tvalid      (m_res_tvalid),
      .m_res_tready      (m_res_tready),
      .m_res_tdata       (m_res_tdata),
      .ovf_csr_valid     (ovf_csr_valid),
      .eng_csr_occupancy (eng_csr_occupancy)
  );

  // ---------------------------------------------------------------------------
  // WRITE MODEL
  // ---------------------------------------------------------------------------
  // A write is applied in the cycle after the later of its address and data
  // handshakes, and its response follows one cycle later.
  logic                  address_held_q;
  logic                  data_held_q;
  logic [    WORD_W-1:0] write_word_q;
  logic [CSR_DATA_W-1:0] write_data_q;
  logic [           3:0] write_strobe_q;
  logic                  write_applied;
  logic                  response_due_q;
  logic [           1:0] response_expected_q;

  assign write_applied = address_held_q && data_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_held_q <= 1'b0;
      data_held_q <= 1'b0;
      response_due_q <= 1'b0;
    end else begin
      if (write_applied) begin
        address_held_q <= 1'b0;
        data_held_q <= 1'b0;
        response_due_q <= 1'b1;
      end else begin
        if (s_axil_awvalid && s_axil_awready) begin
          address_held_q <= 1'b1;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          data_held_q <= 1'b1;
        end
        if (s_axil_bvalid && s_axil_bready) begin
          response_due_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_word_q <= s_axil_awaddr[CSR_ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data_q   <= s_axil_wdata;
      write_strobe_q <= s_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO MODEL
  // ---------------------------------------------------------------------------
  // A push to a full command FIFO is refused with SLVERR. A STATUS_POP read
  // pops in the cycle after its address handshake and sees the FIFO as it
  // was before an engine push in that cycle.
  logic [CMD_LEVEL_W-1:0] cmd_level_q;
  logic [STS_LEVEL_W-1:0] sts_level_q;
  logic                   cmd_push;
  logic                   cmd_pop;
  logic                   sts_push;
  logic                   sts_pop;
  logic                   pop_read_q;  // STATUS_POP read address taken last cycle
  logic                   pop_check_q;  // a STATUS_POP read is in flight
  logic                   pop_valid_q;  // it found a status

  assign cmd_push = write_applied && write_word_q == WORD_CMD_PUSH && 32'(cmd_level_q) < CMD_DEPTH;
  assign cmd_pop  = csr_eng_cmd_valid && eng_csr_cmd_ready;
  assign sts_push = eng_csr_sts_valid && csr_eng_sts_ready;
  assign sts_pop  = pop_read_q && sts_level_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_level_q <= '0;
      sts_level_q <= '0;
      pop_read_q  <= 1'b0;
      pop_check_q <= 1'b0;
    end else begin
      cmd_level_q <= cmd_level_q + CMD_LEVEL_W'(cmd_push) - CMD_LEVEL_W'(cmd_pop);
      sts_level_q <= sts_level_q + STS_LEVEL_W'(sts_push) - STS_LEVEL_W'(sts_pop);
      pop_read_q <= s_axil_arvalid && s_axil_arready
          && s_axil_araddr[CSR_ADDR_W-1:2] == WORD_STATUS_POP;
      if (s_axil_arvalid && s_axil_arready) begin
        pop_check_q <= s_axil_araddr[CSR_ADDR_W-1:2] == WORD_STATUS_POP;
      end else if (s_axil_rvalid && s_axil_rready) begin
        pop_check_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_read_q) begin
      pop_valid_q <= sts_level_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_applied) begin
      response_expected_q <= (write_word_q == WORD_CMD_PUSH && 32'(cmd_level_q) == CMD_DEPTH)
          ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // staging registers around a refused push
  logic     push_refused_q;
  chn_cmd_t staging_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_refused_q <= 1'b0;
    end else begin
      push_refused_q <= write_applied && write_word_q == WORD_CMD_PUSH
          && 32'(cmd_level_q) == CMD_DEPTH;
    end
  end

  always_ff @(posedge clk) begin
    staging_prev_q <= u_csr.cmd_push_data;
  end

  // ---------------------------------------------------------------------------
  // INTERRUPT MODEL
  // ---------------------------------------------------------------------------
  // FULL and INVALID are set by the push of a status with that code and
  // cleared by a write of one to IRQ_PENDING; a set and a clear in the same
  // cycle leave the bit set. Status available is the level "not empty".
  logic [NUM_IRQ-1:0] enable_q;
  logic [NUM_IRQ-1:1] flag_q;
  logic [NUM_IRQ-1:1] flag_set;
  logic [NUM_IRQ-1:1] flag_clear;
  logic [NUM_IRQ-1:0] pending;

  assign flag_set[BIT_FULL] = sts_push && eng_csr_sts.code == STS_FULL;
  assign flag_set[BIT_INVALID] = sts_push && eng_csr_sts.code == STS_INVALID;
  assign flag_clear = (write_applied && write_word_q == WORD_IRQ_PENDING && write_strobe_q[0])
      ? write_data_q[NUM_IRQ-1:1] : '0;
  assign pending[BIT_STATUS] = sts_level_q != '0;
  assign pending[NUM_IRQ-1:1] = flag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      flag_q   <= '0;
    end else begin
      if (write_applied && write_word_q == WORD_IRQ_ENABLE && write_strobe_q[0]) begin
        enable_q <= write_data_q[NUM_IRQ-1:0];
      end
      for (int unsigned bit_index = 1; bit_index < NUM_IRQ; bit_index++) begin
        if (flag_set[bit_index]) begin
          flag_q[bit_index] <= 1'b1;
        end else if (flag_clear[bit_index]) begin
          flag_q[bit_index] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_irq : assert (irq == |(pending & enable_q));
      a_cmd_valid : assert (csr_eng_cmd_valid == (cmd_level_q != '0));
      a_sts_ready : assert (csr_eng_sts_ready == (32'(sts_level_q) < STS_DEPTH));
      a_response :
      assert (s_axil_bvalid == response_due_q
          && (!s_axil_bvalid || s_axil_bresp == response_expected_q));
      a_pop_empty :
      assert (!s_axil_rvalid || !pop_check_q
          || s_axil_rdata[CSR_DATA_W-1] == pop_valid_q && (pop_valid_q || s_axil_rdata == '0));
      a_push_refused_keeps_staging : assert (!push_refused_q || u_csr.cmd_push_data == staging_prev_q);
      a_kick_bound_limit : assert (u_csr.kick_bound_q <= KICK_BOUND_W'(KICK_BOUND_MAX));
    end
  end

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_flags : assert (u_csr.irq_flag_q == flag_q);
      a_enable : assert (u_csr.irq_enable_q == enable_q);
      a_address_held : assert (u_csr.write_addr_full_q == address_held_q);
      a_data_held : assert (u_csr.write_data_full_q == data_held_q);
      a_write_word : assert (!address_held_q || u_csr.write_addr_q == {write_word_q, 2'b00});
      a_write_data :
      assert (!data_held_q
          || u_csr.write_data_q == write_data_q && u_csr.write_strobe_q == write_strobe_q);
      a_cmd_level : assert (u_csr.cmd_level == cmd_level_q && 32'(cmd_level_q) <= CMD_DEPTH);
      a_sts_level : assert (u_csr.sts_level == sts_level_q && 32'(sts_level_q) <= STS_DEPTH);
      a_pop_address : assert (!pop_check_q || u_csr.read_addr_q[CSR_ADDR_W-1:2] == WORD_STATUS_POP);
      a_pop_read :
      assert (pop_read_q == (u_csr.read_en
          && u_csr.read_addr_q[CSR_ADDR_W-1:2] == WORD_STATUS_POP));
    end
  end

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_set_meets_clear : cover (flag_set[BIT_FULL] && flag_clear[BIT_FULL]);
      c_pop_meets_push : cover (sts_push && pop_read_q && sts_level_q == '0);
      c_push_refused : cover (s_axil_bvalid && s_axil_bresp == RESP_SLVERR);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PINCONNECTEMPTY */
/* verilator lint_on PROCASSINIT */
