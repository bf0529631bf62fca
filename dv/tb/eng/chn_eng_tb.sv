module chn_eng_tb #(
    parameter int unsigned NUM_TABLES = 16,
    parameter int unsigned ROWS_PER_WAY = 128,
    parameter int unsigned OVERFLOW_ENTRIES = 64
);

  import chn_acl_pkg::*;
  import chn_eng_tests_pkg::*;

  // the summary must be the last line, so the exit status is set directly
  import "DPI-C" function void exit(int status);

  localparam time HALF_PERIOD = 5ns;

  logic clk;
  chn_eng_tb_if tb_if (.clk(clk));

  // SIZED PORTS
  chn_probe_rsp_t [      NUM_TABLES-1:0]                    tbl_eng_rsp_s21;
  logic           [OVERFLOW_ENTRIES-1:0]                    ovf_eng_match_s21;
  logic           [OVERFLOW_ENTRIES-1:0][     NUM_GENS-1:0] ovf_eng_valid;
  logic           [      NUM_TABLES-1:0][SLOTS_PER_ROW-1:0] eng_tbl_sync_bits;
  chn_desc_t      [      NUM_TABLES-1:0]                    eng_tbl_desc;
  logic           [      NUM_TABLES-1:0][        OCC_W-1:0] eng_csr_occupancy;

  assign tbl_eng_rsp_s21 = tb_if.tbl_eng_rsp_s21[NUM_TABLES-1:0];
  assign ovf_eng_match_s21 = tb_if.ovf_eng_match_s21[OVERFLOW_ENTRIES-1:0];
  assign ovf_eng_valid = tb_if.ovf_eng_valid[OVERFLOW_ENTRIES-1:0];
  assign tb_if.eng_tbl_sync_bits = (MAX_TABLES * SLOTS_PER_ROW)'(eng_tbl_sync_bits);
  assign tb_if.eng_tbl_desc = (MAX_TABLES * DESC_W)'(eng_tbl_desc);
  assign tb_if.eng_csr_occupancy = (MAX_TABLES * OCC_W)'(eng_csr_occupancy);

  chn_update_engine #(
      .NUM_TABLES      (NUM_TABLES),
      .ROWS_PER_WAY    (ROWS_PER_WAY),
      .OVERFLOW_ENTRIES(OVERFLOW_ENTRIES)
  ) dut (
      .clk                  (clk),
      .rst_n                (tb_if.rst_n),
      .init_done            (tb_if.init_done),
      .csr_eng_cmd_valid    (tb_if.csr_eng_cmd_valid),
      .eng_csr_cmd_ready    (tb_if.eng_csr_cmd_ready),
      .csr_eng_cmd          (tb_if.csr_eng_cmd),
      .eng_csr_sts_valid    (tb_if.eng_csr_sts_valid),
      .csr_eng_sts_ready    (tb_if.csr_eng_sts_ready),
      .eng_csr_sts          (tb_if.eng_csr_sts),
      .csr_eng_kick_bound   (tb_if.csr_eng_kick_bound),
      .eng_csr_occupancy    (eng_csr_occupancy),
      .eng_hash_probe_valid (tb_if.eng_hash_probe_valid),
      .hash_eng_probe_ready (tb_if.hash_eng_probe_ready),
      .eng_hash_probe       (tb_if.eng_hash_probe),
      .eng_adm_probe_waiting(tb_if.eng_adm_probe_waiting),
      .probe_rsp_valid_s21  (tb_if.probe_rsp_valid_s21),
      .tbl_eng_rsp_s21      (tbl_eng_rsp_s21),
      .ovf_eng_match_s21    (ovf_eng_match_s21),
      .ovf_eng_valid        (ovf_eng_valid),
      .eng_tbl_wr           (tb_if.eng_tbl_wr),
      .eng_tbl_sync_bits    (eng_tbl_sync_bits),
      .eng_ovf_wr           (tb_if.eng_ovf_wr),
      .eng_gen              (tb_if.eng_gen),
      .eng_tbl_desc         (eng_tbl_desc),
      .eng_state            (tb_if.eng_state)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial begin
    chn_eng_tests tests;
    string name;
    int unsigned seed;
    int unsigned commands;
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    tb_if.rst_n = 1'b0;
    tests = new(tb_if, NUM_TABLES, ROWS_PER_WAY, OVERFLOW_ENTRIES);
    if ($value$plusargs("COMMANDS=%d", commands)) tests.random_commands = commands;
    $display("eng_tb: NUM_TABLES %0d ROWS_PER_WAY %0d OVERFLOW_ENTRIES %0d test %s seed %0d",
             NUM_TABLES, ROWS_PER_WAY, OVERFLOW_ENTRIES, name, seed);
    tests.run(name, seed);
    $display("eng_tb: %0d passed, %0d failed", tests.passed, tests.failed);
    $fflush();
    exit((tests.failed == 0 && tests.passed > 0) ? 0 : 1);
  end

endmodule
