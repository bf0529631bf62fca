class chn_tb_scoreboard;
  virtual chn_tb_if vif;
  chn_tb_ref_model model;
  mailbox #(chn_tb_header) accepted_box;
  mailbox #(chn_tb_result_item) result_box;

  int unsigned checked = 0;
  int unsigned hits = 0;
  int unsigned exceptions = 0;
  int unsigned last_epoch = 0;
  int unsigned generation_count[2] = '{0, 0};
  int unsigned open_ranges = 0;
  bit last_generation = 1'b0;  // generation of the last checked result, 0 after reset
  longint last_taken_cycle = -1;

  // LATENCY
  int unsigned fixed_checked = 0;
  int unsigned ready_checked = 0;
  int unsigned max_ready_latency = 0;
  int unsigned max_latency = 0;
  int unsigned fixed_latency_seen = 0;

  function new(virtual chn_tb_if vif, chn_tb_ref_model model, mailbox#(chn_tb_header) accepted_box,
               mailbox#(chn_tb_result_item) result_box);
    this.vif = vif;
    this.model = model;
    this.accepted_box = accepted_box;
    this.result_box = result_box;
  endfunction

  task run();
    chn_tb_header header;
    chn_tb_result_item item;
    forever begin
      result_box.get(item);
      if (accepted_box.try_get(header) == 0) begin
        chn_tb_report::error($sformatf(
                             "result %016h taken in cycle %0d with no header outstanding",
                             item.data,
                             item.taken_cycle
                             ));
        continue;
      end
      check_latency(header, item);
      while (model.resolved_commits() < header.epoch_high) begin
        @(posedge vif.clk);
      end
      check_result(header, item);
      checked++;
    end
  endtask

  function void check_latency(chn_tb_header header, chn_tb_result_item item);
    int unsigned latency;
    latency = int'(item.first_valid_cycle - header.accept_cycle);
    if (item.first_valid_cycle < header.accept_cycle + 64'(PIPELINE_DEPTH)) begin
      chn_tb_report::error($sformatf(
                           "header %0d (%s) accepted in cycle %0d: result valid after %0d cycles, before the pipeline depth",
                           header.serial,
                           header.kind,
                           header.accept_cycle,
                           longint'(item.first_valid_cycle) - longint'(header.accept_cycle)
                           ));
      return;
    end
    if (latency > max_latency) begin
      max_latency = latency;
    end

    // Result queue empty when the result arrives
    if (last_taken_cycle < longint'(header.accept_cycle + 64'(PIPELINE_DEPTH))) begin
      fixed_checked++;
      vif.empty_queue_count++;
      if (latency != PIPELINE_DEPTH) begin
        chn_tb_report::error($sformatf(
                             "header %0d (%s) accepted in cycle %0d: latency %0d with the result queue empty, expected %0d",
                             header.serial,
                             header.kind,
                             header.accept_cycle,
                             latency,
                             PIPELINE_DEPTH
                             ));
      end else begin
        fixed_latency_seen = latency;
      end
    end

    // Sink ready throughout the header's life
    if (item.last_stall_cycle < longint'(header.accept_cycle)) begin
      ready_checked++;
      vif.sink_ready_count++;
      if (latency > max_ready_latency) begin
        max_ready_latency = latency;
      end
      if (latency > SPEC_LATENCY_BOUND) begin
        chn_tb_report::error($sformatf(
                             "header %0d (%s) accepted in cycle %0d: latency %0d with the sink ready, bound %0d",
                             header.serial,
                             header.kind,
                             header.accept_cycle,
                             latency,
                             SPEC_LATENCY_BOUND
                             ));
      end
    end
    last_taken_cycle = longint'(item.taken_cycle);
  endfunction

  function void check_result(chn_tb_header header, chn_tb_result_item item);
    result_t seen = item.data;
    result_t want;
    int unsigned low = header.epoch_low;
    int unsigned high = header.epoch_high;
    int matched = -1;
    string options = "";

    header.parse();
    if (low < last_epoch) begin
      low = last_epoch;
    end
    for (int unsigned epoch = low; epoch <= high; epoch++) begin
      if (epoch[0] != seen.generation) begin
        continue;
      end
      want = model.expected(epoch, header.key, header.exc_class, header.exc_action);
      if (want == seen) begin
        matched = epoch;
        break;
      end
      options = {options, $sformatf("\n    epoch %0d: %s", epoch, result_text(want))};
    end
    if (matched < 0) begin
      if (options == "") begin
        options = $sformatf("\n    no epoch from %0d to %0d has generation %0d", low, high,
                            seen.generation);
      end
      chn_tb_report::error($sformatf(
                           "header %0d (%s) accepted in cycle %0d, epochs %0d..%0d, class %0d, key %077h\n    seen:     %s%s",
                           header.serial,
                           header.kind,
                           header.accept_cycle,
                           header.epoch_low,
                           header.epoch_high,
                           header.exc_class,
                           header.key,
                           result_text(
                               seen
                           ),
                           options
                           ));
      return;
    end
    last_epoch = matched;
    if (header.hand_rule == HAND_MISS && seen.hit) begin
      chn_tb_report::error(
          $sformatf(
          "header %0d (%s): miss by hand, seen %s", header.serial, header.kind, result_text(seen)));
    end else if (header.hand_rule >= 0 && !(seen.hit && int'(seen.rule_index) == header.hand_rule)) begin
      chn_tb_report::error($sformatf(
                           "header %0d (%s): rule %0d by hand, seen %s",
                           header.serial,
                           header.kind,
                           header.hand_rule,
                           result_text(
                               seen
                           )
                           ));
    end
    if (seen.hit) begin
      hits++;
      model.count_decision(matched, header.key);
    end
    if (seen.exc_class != 0) begin
      exceptions++;
    end
    generation_count[seen.generation]++;
    if (seen.generation != last_generation) begin
      vif.generation_switch_count++;
    end
    last_generation = seen.generation;
    if (header.epoch_high != header.epoch_low) begin
      open_ranges++;
    end
  endfunction
endclass
