// Packet, match and spill counters and the occupancy levels behind the register reads.
module chn_csr_counters
  import chn_acl_pkg::*;
#(
    parameter int unsigned NUM_TABLES = NUM_TABLES_DEFAULT,
    parameter int unsigned OVERFLOW_ENTRIES = OVERFLOW_ENTRIES_DEFAULT
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // result port
    input  logic                                             m_res_tvalid,
    input  logic                                             m_res_tready,
    /* verilator lint_off UNUSEDSIGNAL */  // rule, priority and generation
    input  chn_result_t                                      m_res_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // status stream
    input  logic                                             sts_push,
    /* verilator lint_off UNUSEDSIGNAL */  // code and table only
    input  chn_sts_t                                         sts_push_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // occupancy
    input  logic        [OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_csr_valid,
    input  logic        [      NUM_TABLES-1:0][   OCC_W-1:0] eng_csr_occupancy,
    // register reads
    input  logic                                             read_en,
    /* verilator lint_off UNUSEDSIGNAL */  // word address in the block only
    input  logic        [      CSR_ADDR_W-1:0]               read_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             read_word_valid,
    output logic        [      CSR_DATA_W-1:0]               read_word
);

  localparam int unsigned HALF_W = COUNT_W / 2;
  localparam int unsigned LOW_SPLIT_W = CSR_DATA_W - HALF_W;  // high-half bits in the low word
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned NUM_GROUPS = (OVERFLOW_ENTRIES + GROUP_W - 1) / GROUP_W;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam int unsigned OVF_COUNT_W = $clog2(NUM_GROUPS * GROUP_W + 1);
  localparam int unsigned BLOCK_LSB = COUNT_INDEX_W + 2;

  localparam int unsigned CNT_MATCH_OVERFLOW = CNT_MATCH0 + 32'(MATCH_SRC_OVERFLOW);

  // Counters of tables past NUM_TABLES are not built and read zero.
  function automatic logic [COUNT_WORDS-1:0] counters_built();
    logic [COUNT_WORDS-1:0] built;
    for (int unsigned index = 0; index < COUNT_WORDS; index++) begin
      built[index] = index == CNT_PKT || index == CNT_MISS
          || (index >= CNT_EXC0 && index < CNT_EXC0 + NUM_EXC)
          || (index >= CNT_MATCH0 && index < CNT_MATCH0 + NUM_TABLES)
          || index == CNT_MATCH_OVERFLOW
          || (index >= CNT_SPILL0 && index < CNT_SPILL0 + NUM_TABLES);
    end
    return built;
  endfunction

  localparam logic [COUNT_WORDS-1:0] COUNTER_BUILT = counters_built();

  // events
  logic                                                 result_taken_q;
  logic                                                 result_miss_q;
  logic                                                 result_hit_q;
  chn_exc_e                                             result_class_q;
  logic     [       MATCH_SRC_W-1:0]                    result_source_q;
  logic                                                 spill_q;
  logic     [           TABLE_W-1:0]                    spill_table_q;
  /* verilator lint_off UNUSEDSIGNAL */  // words without a counter
  logic     [       COUNT_WORDS-1:0]                    count_inc;
  /* verilator lint_on UNUSEDSIGNAL */

  // counters
  logic     [       COUNT_WORDS-1:0][       HALF_W-1:0] count_low;
  logic     [       COUNT_WORDS-1:0][       HALF_W-1:0] count_high;

  // occupancy
  logic     [NUM_GROUPS*GROUP_W-1:0]                    ovf_used;
  logic     [        NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] ovf_group_count;
  logic     [        NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] ovf_group_count_q;
  logic     [       OVF_COUNT_W-1:0]                    ovf_count_q;
  logic     [       OVF_COUNT_W-1:0]                    ovf_count_sum;
  logic     [ NUM_MATCH_SOURCES-1:0][        OCC_W-1:0] occupancy;

  // reads
  logic     [     COUNT_INDEX_W-1:0]                    read_index;
  logic                                                 read_count_block;
  logic                                                 read_occupancy_block;
  logic                                                 counter_read_q;
  logic     [     COUNT_INDEX_W-1:0]                    counter_index_q;
  logic     [        CSR_DATA_W-1:0]                    sample_q;
  logic     [        COUNT_HI_W-1:0]                    count_hi_q;
  logic     [            HALF_W-1:0]                    high_sample;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  // Result and status are registered here, so both long wires get a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_taken_q <= 1'b0;
      spill_q <= 1'b0;
    end else begin
      result_taken_q <= m_res_tvalid && m_res_tready;
      spill_q <= sts_push && sts_push_data.code == STS_SPILLED;
    end
  end

  always_ff @(posedge clk) begin
    if (m_res_tvalid && m_res_tready) begin
      result_miss_q <= m_res_tdata.action == ACT_CLASSIFY && !m_res_tdata.hit;
      result_hit_q <= m_res_tdata.hit;
      result_class_q <= m_res_tdata.exc_class;
      result_source_q <= m_res_tdata.source;
    end
    if (sts_push) begin
      spill_table_q <= sts_push_data.table_id;
    end
  end

  always_comb begin
    count_inc = '0;
    count_inc[CNT_PKT] = result_taken_q;
    count_inc[CNT_MISS] = result_taken_q && result_miss_q;
    for (int unsigned exc_class = 0; exc_class < NUM_EXC; exc_class++) begin
      count_inc[CNT_EXC0+exc_class] = result_taken_q && result_class_q == chn_exc_e'(exc_class);
    end
    for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
      count_inc[CNT_MATCH0+table_index] = result_taken_q && result_hit_q
          && result_source_q == MATCH_SRC_W'(table_index);
      count_inc[CNT_SPILL0+table_index] = spill_q && spill_table_q == TABLE_W'(table_index);
    end
    count_inc[CNT_MATCH_OVERFLOW] = result_taken_q && result_hit_q
        && result_source_q == MATCH_SRC_OVERFLOW;
  end

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  // The high half takes the low half's carry one cycle late, so a counter
  // reads {high_q + carry_q, low_q}; the read samples the high half one cycle
  // after the low half, when that sum has settled into high_q.
  for (genvar index = 0; index < COUNT_WORDS; index++) begin : g_count
    if (COUNTER_BUILT[index]) begin : g_built
      logic [HALF_W-1:0] low_q;
      logic [HALF_W-1:0] high_q;
      logic              carry_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q   <= '0;
          high_q  <= '0;
          carry_q <= 1'b0;
        end else begin
          if (count_inc[index]) begin
            low_q <= low_q + 1'b1;
          end
          if (count_inc[index] || carry_q) begin
            carry_q <= count_inc[index] && (&low_q);
          end
          if (carry_q) begin
            high_q <= high_q + 1'b1;
          end
        end
      end

      assign count_low[index]  = low_q;
      assign count_high[index] = high_q;
    end else begin : g_unbuilt
      assign count_low[index]  = '0;
      assign count_high[index] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // OCCUPANCY
  // ---------------------------------------------------------------------------
  // The overflow count is summed in groups of eight, then over the groups.
  always_comb begin
    ovf_used = '0;
    for (int unsigned entry = 0; entry < OVERFLOW_ENTRIES; entry++) begin
      ovf_used[entry] = |ovf_csr_valid[entry];
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      ovf_group_count[group] = '0;
      for (int unsigned entry = 0; entry < GROUP_W; entry++) begin
        ovf_group_count[group] = ovf_group_count[group]
            + GROUP_COUNT_W'(ovf_used[GROUP_W*group+entry]);
      end
    end
  end

  always_comb begin
    ovf_count_sum = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      ovf_count_sum = ovf_count_sum + OVF_COUNT_W'(ovf_group_count_q[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_group_count_q <= '0;
      ovf_count_q <= '0;
    end else begin
      ovf_group_count_q <= ovf_group_count;
      ovf_count_q <= ovf_count_sum;
    end
  end

  always_comb begin
    occupancy = '0;
    for (int unsigned table_index = 0; table_index < NUM_TABLES; table_index++) begin
      occupancy[table_index] = eng_csr_occupancy[table_index];
    end
    occupancy[MATCH_SRC_OVERFLOW] = OCC_W'(ovf_count_q);
  end

  // ---------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------
  // The first read cycle samples the low half or the level, the second the
  // high half; both selects are registered.
  assign read_index = read_addr[BLOCK_LSB-1:2];
  assign read_count_block = read_addr[CSR_ADDR_W-1:BLOCK_LSB] == REG_COUNT_HI[CSR_ADDR_W-1:BLOCK_LSB];
  assign read_occupancy_block =
      read_addr[CSR_ADDR_W-1:BLOCK_LSB] == REG_OCCUPANCY0[CSR_ADDR_W-1:BLOCK_LSB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_read_q <= 1'b0;
    end else if (read_en) begin
      counter_read_q <= read_count_block && read_index != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      counter_index_q <= read_index;
      sample_q <= '0;
      if (read_count_block) begin
        sample_q <= (read_index == '0) ? CSR_DATA_W'(count_hi_q) : CSR_DATA_W'(count_low[read_index]);
      end else if (read_occupancy_block && 32'(read_index) < NUM_MATCH_SOURCES) begin
        sample_q <= CSR_DATA_W'(occupancy[read_index[MATCH_SRC_W-1:0]]);
      end
    end
  end

  assign high_sample = count_high[counter_index_q];
  assign read_word = counter_read_q ? {high_sample[LOW_SPLIT_W-1:0], sample_q[HALF_W-1:0]}
      : sample_q;

  // LATCHED HIGH WORD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_hi_q <= '0;
    end else if (read_word_valid && counter_read_q) begin
      count_hi_q <= high_sample[HALF_W-1:LOW_SPLIT_W];
    end
  end

endmodule
