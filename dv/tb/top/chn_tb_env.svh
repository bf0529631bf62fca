class chn_tb_env;
  virtual chn_tb_if vif;
  string test_name = "none";
  int unsigned num_tables;
  int unsigned rows_per_way;
  int unsigned overflow_entries;

  chn_tb_epochs epochs;
  chn_tb_ref_model model;
  chn_tb_source source;
  chn_tb_sink sink;
  chn_tb_cpu cpu;
  chn_tb_scoreboard scoreboard;
  chn_tb_stimulus stimulus;

  int unsigned dropped = 0;  // headers accepted before a reset that never got a result
  int unsigned earlier_codes[8] = '{default: 0};  // statuses by code before the last reset
  int unsigned earlier_commits = 0;
  process sink_process;

  function new(virtual chn_tb_if vif, int unsigned num_tables, int unsigned rows_per_way,
               int unsigned overflow_entries);
    this.vif = vif;
    this.num_tables = num_tables;
    this.rows_per_way = rows_per_way;
    this.overflow_entries = overflow_entries;
    epochs = new();
    model = new(num_tables, rows_per_way, overflow_entries);
    source = new(vif, epochs, model);
    sink = new(vif);
    cpu = new(vif, model, epochs);
    scoreboard = new(vif, model, source.accepted_box, sink.result_box);
    stimulus = new();
  endfunction

  // RESET
  // Reset is applied after a few clocks so that every asynchronous reset net falls from its
  // random start value. Assertions stay off until then.
  task reset();
    $assertoff;
    vif.rst_n = 1'b1;
    vif.s_hdr_tvalid = 1'b0;
    vif.s_hdr_tdata = '0;
    vif.s_hdr_tuser = '0;
    vif.m_res_tready = 1'b0;
    cpu.drive_idle();
    repeat (4) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    #1;
    $asserton;
    repeat (8) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    chn_tb_report::progress();
  endtask

  task start();
    fork
      source.run();
      sink.run();
      scoreboard.run();
      watchdog();
    join_none
  endtask

  // RESET UNDER TRAFFIC
  // The sink runs as its own process, so that a reset can restart it with no result half seen.
  task start_sink();
    if (sink_process != null) begin
      sink_process.kill();
    end
    fork
      begin
        sink_process = process::self();
        sink.run();
      end
    join_none
  endtask

  // Drops what the block drops in reset, after the results taken before the edge are checked.
  // Callers stop their command processes first and leave no commit outstanding, because the
  // scoreboard would wait for that commit's status forever.
  task assert_reset();
    chn_tb_header header;
    int unsigned taken;
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    taken = sink.taken;
    start_sink();
    while (scoreboard.checked < taken) begin
      @(posedge vif.clk);
    end
    while (scoreboard.accepted_box.try_get(header)) begin
      dropped++;
    end
    foreach (earlier_codes[code]) begin
      earlier_codes[code] += model.code_count[code];
    end
    earlier_commits += epochs.done;
    model.reset();
    epochs.pushed = 0;
    epochs.done = 0;
    scoreboard.last_epoch = 0;
    cpu.drop_in_flight();
    chn_tb_report::progress();
  endtask

  task release_reset();
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    chn_tb_report::progress();
  endtask

  // Headers and commands are watched on their own as well, because traffic that keeps flowing
  // would otherwise hide a command that never ends or a scoreboard that waits for it.
  task watchdog();
    longint unsigned checked_cycle = vif.cycle;
    longint unsigned status_cycle = vif.cycle;
    int unsigned checked_seen = 0;
    int unsigned statuses_seen = 0;
    string stuck;
    forever begin
      @(posedge vif.clk);
      chn_tb_report::now = vif.cycle;
      if (scoreboard.checked != checked_seen || source.accepted <= scoreboard.checked + dropped) begin
        checked_seen  = scoreboard.checked;
        checked_cycle = vif.cycle;
      end
      if (cpu.statuses != statuses_seen || cpu.outstanding.size() == 0) begin
        statuses_seen = cpu.statuses;
        status_cycle  = vif.cycle;
      end
      stuck = "";
      if (vif.cycle - chn_tb_report::last_progress > 64'(WATCHDOG_CYCLES)) begin
        stuck = "no progress";
      end else if (vif.cycle - checked_cycle > 64'(WATCHDOG_CYCLES)) begin
        stuck = "no result checked";
      end else if (vif.cycle - status_cycle > 64'(WATCHDOG_CYCLES)) begin
        stuck = "no status";
      end
      if (stuck != "") begin
        chn_tb_report::error($sformatf("hang: %s for %0d cycles (headers %0d/%0d accepted, results %0d taken and %0d checked, commands %0d outstanding)",
                                       stuck, WATCHDOG_CYCLES, source.accepted, source.queued,
                                       sink.taken, scoreboard.checked, cpu.outstanding.size()));
        finish();
      end
    end
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  task wait_source_idle();
    while (!source.idle()) begin
      @(posedge vif.clk);
    end
  endtask

  // Waits until every header has its result checked and no command is outstanding.
  task drain();
    wait_source_idle();
    cpu.sync();
    while (scoreboard.checked < source.accepted) begin
      @(posedge vif.clk);
    end
  endtask

  // Final check that no result came without a header.
  task quiesce();
    int unsigned stall_permille = sink.stall_permille;
    int unsigned long_stall_ppm = sink.long_stall_ppm;
    drain();
    sink.stall_permille = 0;
    sink.long_stall_ppm = 0;
    wait_cycles(200);
    if (sink.taken != source.accepted) begin
      chn_tb_report::error($sformatf("%0d results for %0d accepted headers", sink.taken,
                                     source.accepted));
    end
    sink.stall_permille = stall_permille;
    sink.long_stall_ppm = long_stall_ppm;
  endtask

  // Totals over the run, across every reset
  function void summary();
    int unsigned codes[8];
    foreach (codes[code]) begin
      codes[code] = earlier_codes[code] + model.code_count[code];
    end
    $display("summary: headers %0d accepted, %0d results checked, %0d hits, %0d exceptions, max latency %0d",
             source.accepted, scoreboard.checked, scoreboard.hits, scoreboard.exceptions,
             scoreboard.max_latency);
    $display("summary: %0d commands, statuses OK %0d SPILLED %0d DUPLICATE %0d ABSENT %0d FULL %0d INVALID %0d, commits %0d",
             cpu.pushed, codes[ST_OK[2:0]], codes[ST_SPILLED[2:0]], codes[ST_DUPLICATE[2:0]],
             codes[ST_ABSENT[2:0]], codes[ST_FULL[2:0]], codes[ST_INVALID[2:0]],
             earlier_commits + epochs.done);
    if (scoreboard.hits != 0 && model.decided_count.sum() != 0) begin
      $display("summary: hits decided by priority %0d, rule index %0d, table number %0d, table over overflow %0d, overflow entry %0d, single match %0d",
               model.decided_count[1], model.decided_count[2], model.decided_count[3],
               model.decided_count[4], model.decided_count[5], model.decided_count[0]);
    end
  endfunction

  function string first_line(string text);
    for (int index = 0; index < text.len(); index++) begin
      if (text[index] == "\n") begin
        return text.substr(0, index - 1);
      end
    end
    return text;
  endfunction

  function void finish();
    if (cpu.outstanding.size() != 0) begin
      chn_tb_report::error($sformatf("%0d commands ended without a status, the first %s",
                                     cpu.outstanding.size(), cpu.outstanding[0].text()));
    end
    if (source.accepted != scoreboard.checked + dropped) begin
      chn_tb_report::error($sformatf("%0d headers accepted, %0d results checked and %0d dropped by a reset",
                                     source.accepted, scoreboard.checked, dropped));
    end
    summary();
    if (chn_tb_report::errors == 0) begin
      $display("TEST %s: PASS", test_name);
      $finish;
    end else begin
      $display("TEST %s: FAIL (%0d errors, first: %s)", test_name, chn_tb_report::errors,
               first_line(chn_tb_report::first_reason));
      $fatal(1, "test failed");
    end
  endfunction
endclass
