// HEADER SOURCE
class chn_tb_source;
  virtual chn_tb_if vif;
  chn_tb_epochs epochs;
  chn_tb_ref_model model;
  mailbox #(chn_tb_header) send_box;
  mailbox #(chn_tb_header) accepted_box;

  int unsigned gap_permille = 0;  // chance of an idle cycle before each header
  int unsigned queued = 0;
  int unsigned accepted = 0;
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle;
  bit busy;

  function new(virtual chn_tb_if vif, chn_tb_epochs epochs, chn_tb_ref_model model);
    this.vif = vif;
    this.epochs = epochs;
    this.model = model;
    send_box = new();
    accepted_box = new();
  endfunction

  function void send(chn_tb_header header);
    header.serial = queued++;
    void'(send_box.try_put(header));
  endfunction

  function bit idle();
    return accepted == queued && !busy;
  endfunction

  task run();
    chn_tb_header header;
    vif.s_hdr_tvalid <= 1'b0;
    forever begin
      if (send_box.try_get(header) == 0) begin
        busy = 1'b0;
        vif.s_hdr_tvalid <= 1'b0;
        @(posedge vif.clk);
        continue;
      end
      busy = 1'b1;
      while ($urandom_range(0, 999) < gap_permille) begin
        vif.s_hdr_tvalid <= 1'b0;
        @(posedge vif.clk);
      end
      vif.s_hdr_tvalid <= 1'b1;
      vif.s_hdr_tdata <= header.data;
      vif.s_hdr_tuser <= {header.in_port, header.pkt_len};
      do begin
        @(posedge vif.clk);
      end while (!(vif.s_hdr_tready === 1'b1));

      // ACCEPTED
      header.accept_cycle = vif.cycle;
      header.epoch_low = epochs.done;
      header.epoch_high = epochs.pushed;
      header.exc_action = model.exc_action;
      if (accepted == 0) begin
        first_accept_cycle = vif.cycle;
      end
      last_accept_cycle = vif.cycle;
      accepted++;
      chn_tb_report::progress();
      accepted_box.put(header);
    end
  endtask
endclass

// RESULT SINK
class chn_tb_sink;
  virtual chn_tb_if vif;
  mailbox #(chn_tb_result_item) result_box;

  int unsigned stall_permille = 0;  // chance of a one-cycle stall
  int unsigned long_stall_ppm = 0;  // chance per cycle that a long stall starts
  int unsigned long_stall_min = 1000;
  int unsigned long_stall_max = 4000;
  int unsigned taken = 0;
  int unsigned long_stalls = 0;
  longint last_stall_cycle = -1;

  function new(virtual chn_tb_if vif);
    this.vif = vif;
    result_box = new();
  endfunction

  task run();
    bit head_seen = 1'b0;
    longint unsigned first_valid = 0;
    int unsigned hold = 0;
    bit ready;
    chn_tb_result_item item;
    forever begin
      if (hold == 0 && long_stall_ppm != 0 && $urandom_range(0, 999_999) < long_stall_ppm) begin
        hold = $urandom_range(long_stall_min, long_stall_max);
        long_stalls++;
      end
      if (hold != 0) begin
        hold--;
        ready = 1'b0;
      end else begin
        ready = $urandom_range(0, 999) >= stall_permille;
      end
      vif.m_res_tready <= ready;
      @(posedge vif.clk);
      if (!vif.m_res_tready) begin
        last_stall_cycle = longint'(vif.cycle);
      end
      if (vif.m_res_tvalid === 1'b1 && !head_seen) begin
        head_seen = 1'b1;
        first_valid = vif.cycle;
      end
      if (vif.m_res_tvalid === 1'b1 && vif.m_res_tready) begin
        item = new();
        item.data = vif.m_res_tdata;
        item.first_valid_cycle = first_valid;
        item.taken_cycle = vif.cycle;
        item.last_stall_cycle = last_stall_cycle;
        head_seen = 1'b0;
        taken++;
        chn_tb_report::progress();
        result_box.put(item);
      end
    end
  endtask
endclass
