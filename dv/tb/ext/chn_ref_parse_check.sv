module chn_ref_parse_check;

  import chn_frame_pkg::*;
  import chn_ref_parse_pkg::*;
  import chn_ext_cases_pkg::*;

  initial begin
    chn_ext_case cases[$];
    logic [DATA_WIDTH-1:0] data;
    logic [LEN_WIDTH-1:0] pkt_len;
    ref_parse_t model;
    ref_key_t model_key;
    logic [KEY_WIDTH-1:0] hand;
    int unsigned passed;
    int unsigned failed;

    passed = 0;
    failed = 0;
    build_directed(cases);
    foreach (cases[index]) begin
      cases[index].frame.build(data, pkt_len);
      model = ref_parse(data, pkt_len, cases[index].in_port);
      model_key = model.key;
      hand = cases[index].hand_key();
      $display("%-34s len %5d class %0d family %0d protocol %3d src_l4 %04h dst_l4 %04h src %032h dst %032h",
               cases[index].name, pkt_len, model.exc_class, model_key.family, model_key.protocol,
               model_key.src_l4, model_key.dst_l4, model_key.src_addr, model_key.dst_addr);
      if (model.exc_class !== cases[index].hand_class || model.key !== hand) begin
        failed++;
        $display("  MISMATCH hand class %0d key %h", cases[index].hand_class, hand);
        $display("           model class %0d key %h", model.exc_class, model.key);
      end else begin
        passed++;
      end
    end
    $display("ref_parse_check: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ref_parse_check failed");
    end
    $finish;
  end

endmodule
