module chn_ext_tb;

  import chn_ext_tb_pkg::*;

  localparam time CLOCK_PERIOD = 2ns;

  logic clk;
  chn_ext_test test;

  chn_ext_if ext_if (.clk(clk));

  chn_key_extract dut (
      .clk              (clk),
      .rst_n            (ext_if.rst_n),
      .adm_ext_valid_s1 (ext_if.valid),
      .adm_ext_gen_s1   (ext_if.gen),
      .adm_ext_data_s1  (ext_if.data),
      .adm_ext_user_s1  (ext_if.user),
      .ext_hash_meta_s16(ext_if.meta),
      .ext_hash_key_s16 (ext_if.key)
  );

  // PORT WIDTHS
  initial begin
    if ($bits(dut.adm_ext_user_s1) != USER_WIDTH || $bits(dut.ext_hash_meta_s16) != META_WIDTH ||
        $bits(dut.ext_hash_key_s16) != chn_ref_parse_pkg::KEY_WIDTH ||
        $bits(dut.adm_ext_data_s1) != chn_ref_parse_pkg::DATA_WIDTH) begin
      $fatal(1, "ext_tb: extractor port widths differ from the testbench");
    end
  end

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    ext_if.rst_n = 1'b0;
    test = new(ext_if);
    test.run();
  end

endmodule
