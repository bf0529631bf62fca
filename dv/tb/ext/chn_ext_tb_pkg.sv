package chn_ext_tb_pkg;

  import chn_frame_pkg::*;
  import chn_ref_parse_pkg::*;
  import chn_ext_cases_pkg::*;
  import chn_pcap_pkg::chn_pcap_packet;
  import chn_pcap_pkg::chn_pcap_load;

  localparam int unsigned EXT_LATENCY = 15;
  localparam int unsigned USER_WIDTH = 26;
  localparam int unsigned META_WIDTH = 6;
  localparam int unsigned META_VALID = 5;
  localparam int unsigned META_PROBE = 4;
  localparam int unsigned META_GEN = 3;

  // One header beat and the model's answer for it.
  class chn_ext_item;
    string name;
    logic [DATA_WIDTH-1:0] data;
    logic [LEN_WIDTH-1:0] pkt_len;
    logic [PORT_WIDTH-1:0] in_port;
    logic gen;
    ref_parse_t expected;
    longint unsigned in_cycle;

    function new(input string item_name, input chn_frame frame, input logic [PORT_WIDTH-1:0] port,
                 input logic item_gen);
      name = item_name;
      frame.build(data, pkt_len);
      in_port = port;
      gen = item_gen;
      expected = ref_parse(data, pkt_len, in_port);
    endfunction

    function logic [USER_WIDTH-1:0] user();
      return {in_port, pkt_len};
    endfunction
  endclass

  function automatic logic [DATA_WIDTH-1:0] random_data();
    logic [DATA_WIDTH-1:0] value;
    for (int index = 0; index < DATA_WIDTH / 32; index++) begin
      value[32*index+:32] = $urandom;
    end
    return value;
  endfunction

  class chn_ext_driver;
    virtual chn_ext_if vif;
    chn_ext_item sent[$];

    function new(input virtual chn_ext_if ext_vif);
      vif = ext_vif;
    endfunction

    // Idle beats carry random data, which the extractor must drop.
    task idle(input int unsigned cycles);
      repeat (cycles) begin
        @(posedge vif.clk);
        vif.valid <= 1'b0;
        vif.gen <= ($urandom_range(0, 1) == 1);
        vif.data <= random_data();
        vif.user <= USER_WIDTH'($urandom);
      end
    endtask

    task send(input chn_ext_item item, input int unsigned gap);
      idle(gap);
      @(posedge vif.clk);
      vif.valid <= 1'b1;
      vif.gen <= item.gen;
      vif.data <= item.data;
      vif.user <= item.user();
      sent.push_back(item);
    endtask
  endclass

  class chn_ext_scoreboard;
    virtual chn_ext_if vif;
    chn_ext_driver driver;
    chn_ext_item pending[$];
    longint unsigned cycle;
    int unsigned passed;
    int unsigned failed;
    int unsigned detail_limit;
    int unsigned class_count[8];

    function new(input virtual chn_ext_if ext_vif, input chn_ext_driver ext_driver);
      vif = ext_vif;
      driver = ext_driver;
      cycle = 0;
      passed = 0;
      failed = 0;
      detail_limit = 20;
      foreach (class_count[index]) begin
        class_count[index] = 0;
      end
    endfunction

    function void report_failure(input string what, input chn_ext_item item, input logic [META_WIDTH-1:0] meta,
                                 input logic [KEY_WIDTH-1:0] key);
      ref_key_t want;
      ref_key_t seen;
      failed++;
      if (failed > detail_limit) begin
        return;
      end
      if (item == null) begin
        $display("FAIL cycle %0d: %s (meta %b)", cycle, what, meta);
        return;
      end
      want = item.expected.key;
      seen = key;
      $display("FAIL cycle %0d: %s: %s len %0d port %0d gen %0d", cycle, what, item.name, item.pkt_len,
               item.in_port, item.gen);
      $display("  expected class %0d family %0d protocol %0d src_l4 %h dst_l4 %h src %h dst %h",
               item.expected.exc_class, want.family, want.protocol, want.src_l4, want.dst_l4, want.src_addr,
               want.dst_addr);
      $display("  seen     class %0d family %0d protocol %0d src_l4 %h dst_l4 %h src %h dst %h gen %0d probe %0d",
               meta[CLASS_WIDTH-1:0], seen.family, seen.protocol, seen.src_l4, seen.dst_l4, seen.src_addr,
               seen.dst_addr, meta[META_GEN], meta[META_PROBE]);
      $display("  in_port seen %0d, data %h", seen.in_port, item.data);
    endfunction

    function void check_output(input chn_ext_item item, input logic [META_WIDTH-1:0] meta,
                               input logic [KEY_WIDTH-1:0] key);
      string what;
      what = "";
      if (cycle != item.in_cycle + longint'(EXT_LATENCY)) begin
        what = $sformatf("latency %0d", cycle - item.in_cycle);
      end else if (meta[META_GEN] !== item.gen) begin
        what = "generation";
      end else if (meta[META_PROBE] !== 1'b0) begin
        what = "probe set";
      end else if (meta[CLASS_WIDTH-1:0] !== item.expected.exc_class) begin
        what = "class";
      end else if (key !== item.expected.key) begin
        what = "key";
      end
      if (what == "") begin
        passed++;
        class_count[item.expected.exc_class]++;
      end else begin
        report_failure(what, item, meta, key);
      end
    endfunction

    // Inputs and outputs are both sampled at the rising edge that ends their cycle.
    task run();
      chn_ext_item item;
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          if (vif.meta[META_VALID] && cycle > 1) begin
            report_failure("output valid in reset", null, vif.meta, vif.key);
          end
          continue;
        end
        if (vif.valid) begin
          if (driver.sent.size() == 0) begin
            $fatal(1, "ext_tb: input beat without a sent item");
          end
          item = driver.sent.pop_front();
          item.in_cycle = cycle;
          pending.push_back(item);
        end
        if (vif.meta[META_VALID]) begin
          if (pending.size() == 0) begin
            report_failure("output without input", null, vif.meta, vif.key);
          end else begin
            check_output(pending.pop_front(), vif.meta, vif.key);
          end
        end
        while (pending.size() != 0 && pending[0].in_cycle + longint'(EXT_LATENCY) < cycle) begin
          report_failure("missing output", pending.pop_front(), vif.meta, vif.key);
        end
      end
    endtask

    // Headers in flight at a reset are dropped, so they are expected never to appear.
    function void drop_in_flight();
      driver.sent.delete();
      pending.delete();
    endfunction
  endclass

  class chn_ext_test;
    virtual chn_ext_if vif;
    chn_ext_driver driver;
    chn_ext_scoreboard scoreboard;
    int unsigned valid_count;
    int unsigned corrupt_count;
    int unsigned seed;
    int unsigned max_gap;

    function new(input virtual chn_ext_if ext_vif);
      vif = ext_vif;
      driver = new(ext_vif);
      scoreboard = new(ext_vif, driver);
      seed = 1;
      valid_count = 20000;
      corrupt_count = 20000;
      max_gap = 4;
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("VALID=%d", valid_count));
      void'($value$plusargs("CORRUPT=%d", corrupt_count));
      void'($value$plusargs("MAX_GAP=%d", max_gap));
      void'($value$plusargs("DETAILS=%d", scoreboard.detail_limit));
    endfunction

    function int unsigned random_gap();
      int unsigned pick;
      pick = $urandom_range(0, 9);
      if (pick < 6 || max_gap == 0) begin
        return 0;
      end
      if (pick < 9) begin
        return $urandom_range(1, (max_gap < 3) ? max_gap : 3);
      end
      return $urandom_range(1, max_gap);
    endfunction

    task reset(input int unsigned cycles);
      vif.rst_n <= 1'b0;
      driver.idle(cycles);
      vif.rst_n <= 1'b1;
      driver.idle(2);
    endtask

    task drain();
      driver.idle(EXT_LATENCY + 4);
    endtask

    task run_directed(input bit with_gaps);
      chn_ext_case cases[$];
      chn_ext_item item;
      logic gen;
      build_directed(cases);
      foreach (cases[index]) begin
        gen = with_gaps ? ($urandom_range(0, 1) == 1) : (index % 2 == 1);
        item = new(cases[index].name, cases[index].frame, cases[index].in_port, gen);
        driver.send(item, with_gaps ? random_gap() : 0);
      end
      drain();
    endtask

    task run_random(input int unsigned count, input bit corrupted);
      chn_frame frame;
      chn_ext_item item;
      logic [PORT_WIDTH-1:0] port;
      logic gen;
      frame = new();
      for (int unsigned index = 0; index < count; index++) begin
        port = PORT_WIDTH'($urandom);
        gen = $urandom_range(0, 1) == 1;
        frame.randomize_valid();
        if (corrupted) begin
          frame.corrupt();
          if ($urandom_range(0, 3) == 0) begin
            frame.corrupt();
          end
        end
        item = new($sformatf("%s_%0d", corrupted ? "corrupt" : "valid", index), frame, port, gen);
        driver.send(item, random_gap());
      end
      drain();
    endtask

    // Every packet of the Scapy captures, expected values from the parsing model
    task run_pcap(input string folder);
      chn_pcap_packet packets[$];
      chn_frame frame;
      chn_ext_item item;
      logic [PORT_WIDTH-1:0] port;
      string error;
      error = chn_pcap_load(folder, packets);
      if (error != "" || packets.size() == 0) begin
        scoreboard.failed++;
        $display("FAIL: captures in %s not loaded: %s", folder, error);
        return;
      end
      frame = new();
      foreach (packets[index]) begin
        port = PORT_WIDTH'($urandom);
        item = new(packets[index].name, frame, port, $urandom_range(0, 1) == 1);
        item.data = packets[index].data;
        item.pkt_len = packets[index].pkt_len;
        item.expected = ref_parse(item.data, item.pkt_len, item.in_port);
        driver.send(item, random_gap());
      end
      drain();
    endtask

    // A burst cut by a reset must leave no output behind.
    task run_reset_in_flight();
      chn_frame frame;
      chn_ext_item item;
      logic [PORT_WIDTH-1:0] port;
      frame = new();
      for (int unsigned index = 0; index < EXT_LATENCY / 2; index++) begin
        frame.randomize_valid();
        port = PORT_WIDTH'($urandom);
        item = new($sformatf("flight_%0d", index), frame, port, index % 2 == 1);
        driver.send(item, 0);
      end
      @(posedge vif.clk);
      vif.valid <= 1'b0;
      vif.rst_n <= 1'b0;
      @(posedge vif.clk);
      scoreboard.drop_in_flight();
      driver.idle(3);
      vif.rst_n <= 1'b1;
      drain();
    endtask

    function void print_summary(input string phase);
      string counts;
      counts = "";
      foreach (scoreboard.class_count[index]) begin
        counts = {counts, $sformatf(" %0d", scoreboard.class_count[index])};
      end
      $display("ext_tb phase %s: %0d passed, %0d failed, passes by class 0 to 7:%s", phase, scoreboard.passed,
               scoreboard.failed, counts);
    endfunction

    task run();
      $display("ext_tb: seed %0d, %0d valid, %0d corrupted, gaps up to %0d", seed, valid_count, corrupt_count,
               max_gap);
      void'($urandom(seed));
      vif.valid <= 1'b0;
      vif.gen <= 1'b0;
      vif.data <= '0;
      vif.user <= '0;
      fork
        scoreboard.run();
      join_none
      reset(4);
      run_directed(1'b0);
      run_directed(1'b1);
      print_summary("directed");
      run_pcap("dv/tests/cases");
      print_summary("captures");
      run_random(valid_count, 1'b0);
      print_summary("valid");
      run_random(corrupt_count, 1'b1);
      print_summary("corrupted");
      run_reset_in_flight();
      run_directed(1'b1);
      print_summary("reset in flight");
      if (scoreboard.pending.size() != 0 || driver.sent.size() != 0) begin
        scoreboard.failed += scoreboard.pending.size() + driver.sent.size();
        $display("FAIL: %0d beats never checked", scoreboard.pending.size() + driver.sent.size());
      end
      if (scoreboard.passed == 0) begin
        scoreboard.failed++;
        $display("FAIL: nothing was checked");
      end
      $display("ext_tb: %0d passed, %0d failed", scoreboard.passed, scoreboard.failed);
      if (scoreboard.failed != 0) begin
        $fatal(1, "ext_tb failed");
      end
      $finish;
    endtask
  endclass

endpackage
