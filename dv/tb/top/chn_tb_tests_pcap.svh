// PCAP CASES
// Sends every packet of the capture cases with the exception actions at their reset values and
// then with every class set to classify. The folder comes from +PCAP_DIR.
task chn_tb_test::pcap_cases();
  string folder;
  string reason;
  chn_pcap_pkg::chn_pcap_packet packets[$];
  chn_pcap_pkg::chn_pcap_packet packet;
  chn_tb_header header;
  key_t key;
  int unsigned class_count[8];
  int unsigned valid_count;
  int unsigned rule_index;

  if (!$value$plusargs("PCAP_DIR=%s", folder)) begin
    folder = "dv/tests/cases";
  end
  reason = chn_pcap_pkg::chn_pcap_load(folder, packets);
  if (reason != "") begin
    chn_tb_report::error({"pcap_cases: ", reason});
    return;
  end

  env.source.gap_permille = 250;
  env.sink.long_stall_min = 20;
  env.sink.long_stall_max = 120;
  cpu.wait_init();

  // RULES
  // Every key holds a family, so every header that is looked up hits at least the family rule.
  // Protocol rules, exact five-tuple rules and overflow port rules from the captures win over it.
  push(OP_SET_TUPLE, 0, '0, make_desc(0, 0, 0, 0, 0, 2, 0));
  push(OP_SET_TUPLE, 1, '0, make_desc(0, 0, 0, 0, 8, 2, 0));
  push(OP_SET_TUPLE, 2, '0, make_desc(128, 128, 16, 16, 8, 2, 0));
  for (int unsigned family = 0; family < 3; family++) begin
    key = '0;
    key[FAMILY_LSB+:FAMILY_W] = FAMILY_W'(family);
    push(OP_TABLE_INSERT, 0, key, '0, 10, 1 + family);
  end
  rule_index = 10;
  for (int unsigned index = 0; index < packets.size(); index++) begin
    header = new();
    header.data = packets[index].data;
    header.pkt_len = packets[index].pkt_len;
    header.in_port = '0;
    header.parse();
    if (header.exc_class != 0) begin
      continue;
    end
    if (index % 3 == 0) begin
      push(OP_TABLE_INSERT, 1, header.key, '0, 20, rule_index);
    end
    if (index % 5 == 0) begin
      push(OP_TABLE_INSERT, 2, header.key, '0, 40, rule_index + 1);
    end
    if (index % 17 == 0) begin
      push(OP_OVF_INSERT, 0, header.key, make_desc(0, 0, 0, 16, 0, 2, 0), 30, rule_index + 2);
    end
    rule_index += 3;
  end
  cpu.sync();
  commit();

  // TRAFFIC
  // Each action setting sees the captures once with the sink always ready, where every latency
  // must be the pipeline depth, and once with sink stalls.
  class_count = '{default: 0};
  valid_count = 0;
  for (int unsigned round = 0; round < 4; round++) begin
    env.drain();
    if (round == 2) begin
      cpu.write_reg(REG_EXC_ACTION, 32'h0);
    end
    env.sink.stall_permille = (round % 2 == 1) ? 250 : 0;
    env.sink.long_stall_ppm = (round % 2 == 1) ? 4000 : 0;
    for (int unsigned number = 0; number < packets.size(); number++) begin
      packet = packets[number];
      header = new();
      header.data = packet.data;

      // Bytes past the captured frame are filler that the block must ignore.
      for (int unsigned at = packet.captured_len; at < HDR_DATA_W / 8; at++) begin
        header.data[8*at+:8] = 8'($urandom);
      end
      header.pkt_len = packet.pkt_len;
      header.in_port = stimulus.random_port();
      header.kind = $sformatf("%s %0d %s", packet.capture, packet.number, packet.name);
      header.parse();
      class_count[header.exc_class]++;
      env.vif.cover_capture_class(int'(header.exc_class));
      if (header.exc_class == 0) begin
        valid_count++;
      end
      send(header);
    end
  end
  env.quiesce();

  // COVERAGE OF THE CAPTURES
  for (int unsigned exc_class = 0; exc_class < 8; exc_class++) begin
    require(class_count[exc_class] != 0, $sformatf(
            "pcap_cases: no packet of class %0d in %s", exc_class, folder));
  end
  require(env.scoreboard.fixed_checked != 0, "pcap_cases: no header met an empty result queue");
  require(env.scoreboard.hits >= valid_count, $sformatf(
          "pcap_cases: %0d hits for %0d well-formed headers", env.scoreboard.hits, valid_count));
  $display(
      "pcap_cases: %0d packets from %s sent four times, headers by class 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
      packets.size(), folder, class_count[0], class_count[1], class_count[2], class_count[3],
      class_count[4], class_count[5], class_count[6], class_count[7]);
  $display("pcap_cases: %0d results checked, %0d hits, %0d long sink stalls",
           env.scoreboard.checked, env.scoreboard.hits, env.sink.long_stalls);
  $display(
      "pcap_cases: latency %0d cycles for the %0d headers that met an empty result queue, at most %0d for the %0d with the sink ready (figure)",
      env.scoreboard.fixed_latency_seen, env.scoreboard.fixed_checked,
      env.scoreboard.max_ready_latency, env.scoreboard.ready_checked);
endtask
