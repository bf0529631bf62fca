package chn_eng_tb_pkg;

  import chn_acl_pkg::*;
  import chn_eng_model_pkg::*;

  // Cycles from a probe's acceptance until its row address is at the RAM.
  // A two-cycle table drives the RAM from the hash output register, and a
  // longer one registers the row once more first.
  localparam int unsigned PROBE_READ = (TABLE_LAT > 2) ? HASH_LAT + 1 : HASH_LAT;

  // The last header tagged before a flip reads the RAM this many cycles
  // after the flip, so the old generation must stay whole until then.
  localparam int unsigned RETIRE_CYCLES = ADMIT_LAT + EXTRACT_LAT + PROBE_READ - 1;

  localparam int unsigned HEADER_STAGES = ADMIT_LAT + EXTRACT_LAT;
  localparam int unsigned MAX_PRINTED = 25;
  localparam int unsigned MAX_ERRORS = 200;

  function automatic string op_name(logic [3:0] opcode);
    case (opcode)
      OP_TABLE_INSERT: return "insert";
      OP_TABLE_DELETE: return "delete";
      OP_OVF_INSERT:   return "ovf_insert";
      OP_OVF_DELETE:   return "ovf_delete";
      OP_SET_TUPLE:    return "set_tuple";
      OP_COMMIT:       return "commit";
      default:         return $sformatf("opcode_%0d", opcode);
    endcase
  endfunction

  function automatic string code_name(logic [3:0] code);
    case (code)
      STS_OK:        return "OK";
      STS_SPILLED:   return "SPILLED";
      STS_DUPLICATE: return "DUPLICATE";
      STS_ABSENT:    return "ABSENT";
      STS_FULL:      return "FULL";
      STS_INVALID:   return "INVALID";
      default:       return $sformatf("code_%0d", code);
    endcase
  endfunction

  function automatic logic [1023:0] random_wide();
    logic [1023:0] bits;
    for (int word = 0; word < 32; word++) bits[32*word+:32] = $urandom;
    return bits;
  endfunction

  function automatic chn_key_t random_key();
    logic [1023:0] bits;
    bits = random_wide();
    return bits[KEY_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // RULE LISTS
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                is_ovf;
    int unsigned       table_index;
    chn_desc_t         desc;
    chn_key_t          value;
    logic [PRIO_W-1:0] prio;
    logic [RULE_W-1:0] rule;
    bit                spilled;      // a table insert placed in the overflow, from table_index
  } chn_eng_rule_t;

  class chn_eng_rule_set;
    chn_eng_tables names;
    chn_eng_rule_t rules[string];  // by identity
    bit            contents[string];
    int            per_table                     [];
    int            spilled_per_table             [];

    function new(chn_eng_tables names);
      this.names = names;
      per_table = new[MAX_TABLES];
      spilled_per_table = new[MAX_TABLES];
    endfunction

    function string identity(chn_eng_rule_t rule);
      return rule.is_ovf ? names.ovf_identity(rule.desc, rule.value) :
          names.tbl_identity(rule.table_index, rule.value);
    endfunction

    function string content(chn_eng_rule_t rule);
      return rule.is_ovf ? names.ovf_content(rule.desc, rule.value, rule.prio, rule.rule) :
          names.tbl_content(rule.table_index, rule.value, rule.prio, rule.rule);
    endfunction

    function void clear();
      rules.delete();
      contents.delete();
      foreach (per_table[table_index]) per_table[table_index] = 0;
      foreach (spilled_per_table[table_index]) spilled_per_table[table_index] = 0;
    endfunction

    function int size();
      return rules.num();
    endfunction

    function bit has(string id);
      return rules.exists(id);
    endfunction

    function void add(chn_eng_rule_t rule);
      rules[identity(rule)]   = rule;
      contents[content(rule)] = 1'b1;
      if (!rule.is_ovf) per_table[rule.table_index]++;
      if (rule.spilled) spilled_per_table[rule.table_index]++;
    endfunction

    function void remove(string id);
      chn_eng_rule_t rule;
      if (!rules.exists(id)) return;
      rule = rules[id];
      contents.delete(content(rule));
      if (!rule.is_ovf) per_table[rule.table_index]--;
      if (rule.spilled) spilled_per_table[rule.table_index]--;
      rules.delete(id);
    endfunction

    function chn_eng_rule_set copy();
      chn_eng_rule_set other;
      other = new(names);
      foreach (rules[id]) other.add(rules[id]);
      return other;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // COMMAND RECORD
  // ---------------------------------------------------------------------------
  class chn_eng_name_set;
    bit names[string];
  endclass

  class chn_eng_cmd_rec;
    int unsigned serial;
    chn_cmd_t cmd;
    longint accept_cycle = -1;
    longint status_cycle = -1;
    longint busy_cycles;
    bit done;
    chn_sts_t sts;

    // STATE AT ACCEPTANCE
    bit gen;
    int unsigned kick_bound;
    chn_desc_t desc;  // descriptor the key is masked with
    chn_key_t key;  // masked key
    int path_length;
    logic [MAX_OVERFLOW_ENTRIES-1:0] ovf_free;
    int pend_slot;
    chn_entry_t pend_entry;
    int pend_ovf;
    chn_eng_ovf_entry_t pend_ovf_entry;

    // SEEN WHILE RUNNING
    int tbl_writes;
    int ovf_writes;
    int tbl_syncs;
    int ovf_syncs;
    int moves;
    bit new_written;
    int new_slot = -1;
    int ovf_index[$];
    int flips;
    int probes;
    chn_eng_name_set crossed[NUM_GENS];

    function new();
      foreach (crossed[gen]) crossed[gen] = new();
    endfunction
  endclass

  class chn_eng_probe_rec;
    longint accept_cycle;
    chn_probe_t probe;
    chn_key_t key[MAX_TABLES];
    int unsigned row[MAX_TABLES][NUM_WAYS];
    chn_probe_rsp_t rsp[MAX_TABLES];
    logic [MAX_OVERFLOW_ENTRIES-1:0] ovf_match;
  endclass

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // Plays the lookup pipeline, the tables, the overflow array and the
  // command and status FIFOs around the engine. Inputs change at the falling
  // edge and everything is sampled a quarter period later, before the
  // rising edge that acts on it.
  class chn_eng_env;
    virtual chn_eng_tb_if vif;
    int unsigned num_tables;
    int unsigned rows;
    int unsigned ovf_entries;
    string test_name = "none";
    int unsigned seed;

    chn_eng_tables model;
    chn_eng_rule_set pending;
    chn_eng_rule_set committed;
    chn_eng_rule_set retired;

    // KNOBS
    int unsigned header_load = 30;  // percent of cycles with a header in the probe slot
    int unsigned sts_stall = 20;  // percent of bursts with the status FIFO full
    int unsigned cmd_gap = 20;  // percent of cycles a ready command is held back
    int unsigned kick_bound = KICK_BOUND_MAX;
    longint watchdog_limit = 30000;

    // STATE
    longint cycle;
    bit in_reset = 1'b1;
    longint init_left;
    bit init_done;
    bit init_done_last;
    chn_eng_cmd_rec waiting[$];
    chn_eng_cmd_rec presented;
    chn_eng_cmd_rec running[$];
    int unsigned serial;
    chn_eng_probe_rec probes[$];
    logic [HEADER_STAGES-1:0] header_pipe;
    int unsigned header_run;
    bit header_on;
    int unsigned stall_run;
    bit stall_on;
    logic [BUBBLE_CNT_W-1:0] bubble_count;
    bit probe_hold;
    chn_probe_t probe_last;
    bit sts_hold;
    chn_sts_t sts_last;
    bit gen_last;
    chn_desc_t desc_last[MAX_TABLES];
    longint retired_until = -1;
    bit wrote;

    // RESULTS
    int errors;
    bit aborted;
    int code_count[string];
    int moves_count[int];
    int missed_paths;  // spills although a path within the bound existed
    longint max_busy[string];
    int unsigned probe_count;
    int unsigned sync_count;

    function new(virtual chn_eng_tb_if vif, int unsigned num_tables, int unsigned rows,
                 int unsigned ovf_entries);
      this.vif = vif;
      this.num_tables = num_tables;
      this.rows = rows;
      this.ovf_entries = ovf_entries;
      model = new(num_tables, rows, ovf_entries);
      pending = new(model);
      committed = new(model);
      retired = new(model);
    endfunction

    // ---------------------------------------------------------------------------
    // REPORTING
    // ---------------------------------------------------------------------------
    function void error(string message);
      errors++;
      if (errors <= MAX_PRINTED) begin
        $display("eng_tb: ERROR test %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
      end
      if (errors == MAX_ERRORS) begin
        $display("eng_tb: test %s stopped after %0d errors", test_name, errors);
        aborted = 1'b1;
      end
    endfunction

    function string describe(chn_eng_cmd_rec rec);
      string text;
      text = $sformatf("#%0d %s tag %0d", rec.serial, op_name(rec.cmd.opcode), rec.cmd.tag);
      case (rec.cmd.opcode)
        OP_TABLE_INSERT, OP_TABLE_DELETE: begin
          text = {text, $sformatf(" table %0d key %h", rec.cmd.table_id, rec.key)};
        end
        OP_OVF_INSERT, OP_OVF_DELETE: begin
          text = {text, $sformatf(" desc %h key %h", rec.cmd.desc, rec.key)};
        end
        OP_SET_TUPLE:
        text = {text, $sformatf(" table %0d desc %h", rec.cmd.table_id, rec.cmd.desc)};
        default: ;
      endcase
      if (rec.cmd.opcode == OP_TABLE_INSERT || rec.cmd.opcode == OP_OVF_INSERT) begin
        text = {text, $sformatf(" prio %0d rule %0d", rec.cmd.prio, rec.cmd.rule)};
      end
      return text;
    endfunction

    function string sts_text(chn_sts_t sts);
      return $sformatf(
          "%s ovf %0d way %0d slot %0d row %0d table %0d tag %0d",
          code_name(
              sts.code
          ),
          sts.overflow,
          sts.way,
          sts.slot,
          sts.row,
          sts.table_id,
          sts.tag
      );
    endfunction

    // ---------------------------------------------------------------------------
    // COMMANDS
    // ---------------------------------------------------------------------------
    function chn_eng_cmd_rec issue(logic [3:0] opcode, int unsigned table_index, chn_desc_t d,
                                   logic [PRIO_W-1:0] prio, logic [RULE_W-1:0] rule, chn_key_t key);
      chn_eng_cmd_rec rec;
      rec = new();
      rec.serial = serial++;
      rec.cmd.opcode = opcode;
      rec.cmd.table_id = TABLE_W'(table_index);
      rec.cmd.tag = TAG_W'(rec.serial * 37 + 11);
      rec.cmd.desc = d;
      rec.cmd.prio = prio;
      rec.cmd.rule = rule;
      rec.cmd.key = key;
      waiting.push_back(rec);
      return rec;
    endfunction

    task wait_done(chn_eng_cmd_rec rec);
      while (!rec.done && !aborted) @(posedge vif.clk);
    endtask

    function bit busy();
      return waiting.size() > 0 || presented != null || running.size() > 0;
    endfunction

    task wait_idle();
      while (busy() && !aborted) @(posedge vif.clk);
    endtask

    // the command FIFO holds CMD_FIFO_DEPTH entries
    task wait_room();
      while (waiting.size() + (presented != null ? 1 : 0) >= CMD_FIFO_DEPTH && !aborted) begin
        @(posedge vif.clk);
      end
    endtask

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    // ---------------------------------------------------------------------------
    // RESET
    // ---------------------------------------------------------------------------
    task reset(string name, int unsigned test_seed, int unsigned init_extra);
      test_name = name;
      seed = test_seed;
      void'($urandom(test_seed));
      in_reset  = 1'b1;
      init_done = 1'b0;
      model.clear($urandom);
      pending.clear();
      committed.clear();
      retired.clear();
      waiting.delete();
      presented = null;
      running.delete();
      probes.delete();
      header_pipe = '0;
      header_run = 0;
      stall_run = 0;
      bubble_count = '0;
      probe_hold = 1'b0;
      sts_hold = 1'b0;
      gen_last = 1'b0;
      foreach (desc_last[table_index]) desc_last[table_index] = '0;
      retired_until = -1;
      errors = 0;
      aborted = 1'b0;
      code_count.delete();
      moves_count.delete();
      missed_paths = 0;
      max_busy.delete();
      probe_count = 0;
      sync_count = 0;
      serial = 0;
      header_load = 30;
      sts_stall = 20;
      cmd_gap = 20;
      kick_bound = KICK_BOUND_MAX;
      watchdog_limit = 30000;
      repeat (4) @(posedge vif.clk);
      // two synchronizer flops, the row-by-row clear, then a few cycles
      init_left = 2 + rows + 2 + init_extra;
      in_reset  = 1'b0;
    endtask

    // ---------------------------------------------------------------------------
    // CYCLE LOOP
    // ---------------------------------------------------------------------------
    task run();
      forever begin
        @(negedge vif.clk);
        cycle++;
        drive();
        #2;
        sample ();
      end
    endtask

    function void drive();
      chn_eng_probe_rec probe;
      logic [1023:0] bits;
      vif.rst_n = !in_reset;
      vif.init_done = init_done;

      // COMMAND FIFO
      if (in_reset) presented = null;
      if (!in_reset && presented == null && waiting.size() > 0 && $urandom_range(
              99
          ) >= cmd_gap) begin
        presented = waiting.pop_front();
      end
      vif.csr_eng_cmd_valid = presented != null;
      if (presented != null) begin
        vif.csr_eng_cmd = presented.cmd;
      end else begin
        bits = random_wide();
        vif.csr_eng_cmd = bits[$bits(chn_cmd_t)-1:0];
      end

      // STATUS FIFO
      if (stall_run == 0) begin
        stall_on  = $urandom_range(99) < sts_stall;
        stall_run = $urandom_range(24, 1);
      end
      stall_run--;
      vif.csr_eng_sts_ready = !stall_on && !in_reset;
      vif.csr_eng_kick_bound = KICK_BOUND_W'(kick_bound);

      // PROBE SLOT AND RESPONSES
      vif.hash_eng_probe_ready = !header_pipe[HEADER_STAGES-1] && !in_reset;
      if (probes.size() > 0 && probes[0].accept_cycle + PROBE_LAT == cycle) begin
        probe = probes.pop_front();
        vif.probe_rsp_valid_s21 = 1'b1;
        for (int table_index = 0; table_index < MAX_TABLES; table_index++) begin
          if (table_index < num_tables) begin
            vif.tbl_eng_rsp_s21[table_index] = probe.rsp[table_index];
          end else begin
            vif.tbl_eng_rsp_s21[table_index] = '0;
          end
        end
        vif.ovf_eng_match_s21 = probe.ovf_match;
      end else begin
        // header traffic in the slot: nothing the engine may use
        vif.probe_rsp_valid_s21 = 1'b0;
        for (int table_index = 0; table_index < MAX_TABLES; table_index++) begin
          bits = random_wide();
          vif.tbl_eng_rsp_s21[table_index] = bits[$bits(chn_probe_rsp_t)-1:0];
        end
        bits = random_wide();
        vif.ovf_eng_match_s21 = bits[MAX_OVERFLOW_ENTRIES-1:0];
      end
      vif.ovf_eng_valid = model.ovf_valid_bits();
    endfunction

    function void sample ();
      bit cmd_accept;
      bit probe_accept;
      bit sts_push;
      bit admitted;
      bit was_running;

      if (in_reset) begin
        init_done_last = 1'b0;
        return;
      end
      cmd_accept = vif.csr_eng_cmd_valid && vif.eng_csr_cmd_ready;
      probe_accept = vif.eng_hash_probe_valid && vif.hash_eng_probe_ready;
      sts_push = vif.eng_csr_sts_valid && vif.csr_eng_sts_ready;
      was_running = running.size() > 0;

      // HANDSHAKES
      if (probe_hold && !(vif.eng_hash_probe_valid && vif.eng_hash_probe == probe_last)) begin
        error("probe dropped or changed before it was accepted");
      end
      probe_hold = vif.eng_hash_probe_valid && !vif.hash_eng_probe_ready;
      probe_last = vif.eng_hash_probe;
      if (vif.eng_adm_probe_waiting != (vif.eng_hash_probe_valid && !vif.hash_eng_probe_ready)) begin
        error($sformatf(
              "eng_adm_probe_waiting %0d with probe valid %0d ready %0d",
              vif.eng_adm_probe_waiting,
              vif.eng_hash_probe_valid,
              vif.hash_eng_probe_ready
              ));
      end
      if (sts_hold && !(vif.eng_csr_sts_valid && vif.eng_csr_sts == sts_last)) begin
        error("status dropped or changed while the status FIFO was full");
      end
      sts_hold = vif.eng_csr_sts_valid && !vif.csr_eng_sts_ready;
      sts_last = vif.eng_csr_sts;
      check_state(was_running);

      // HEADERS ENTERING ADMISSION
      if (header_run == 0) begin
        header_on  = $urandom_range(99) < header_load;
        header_run = $urandom_range(16, 1);
      end
      header_run--;
      admitted = header_on && init_done && !(bubble_count == '0 && vif.eng_adm_probe_waiting);
      header_pipe = {header_pipe[HEADER_STAGES-2:0], admitted};
      bubble_count = bubble_count + 1'b1;

      // WRITES, GENERATION, STATUS, COMMAND, PROBE
      wrote = 1'b0;
      handle_writes();
      handle_generation();
      handle_descriptors();
      if (sts_push) begin
        handle_status();
      end else if (vif.eng_csr_sts_valid && running.size() == 0) begin
        error("status presented with no command running");
      end
      if (cmd_accept) handle_accept();
      if (probe_accept) handle_probe();
      foreach (probes[index]) begin
        if (probes[index].accept_cycle + PROBE_READ == cycle) read_tables(probes[index]);
      end

      cycle_checks();
      watchdog(sts_push);

      foreach (desc_last[table_index]) desc_last[table_index] = vif.eng_tbl_desc[table_index];
      init_done_last = init_done;
      if (!init_done) begin
        if (init_left == 0) init_done = 1'b1;
        else init_left--;
      end
    endfunction

    // ---------------------------------------------------------------------------
    // ENGINE STATE
    // ---------------------------------------------------------------------------
    function void check_state(bit was_running);
      chn_eng_state_e state;
      state = vif.eng_state;
      if (!(state inside {ENG_INIT, ENG_IDLE, ENG_PROBE, ENG_KICK, ENG_MOVE, ENG_WRITE, ENG_DRAIN,
                          ENG_SYNC, ENG_STATUS})) begin
        error($sformatf("engine state %0d is not defined", state));
      end
      if (!init_done && !init_done_last && state != ENG_INIT) begin
        error($sformatf("engine state %0d during initialization", state));
      end
      if (init_done_last && !was_running && state != ENG_IDLE) begin
        error($sformatf("engine state %0d with no command running", state));
      end
      if (was_running && (state == ENG_IDLE || state == ENG_INIT)) begin
        error($sformatf("engine state %0d while %s runs", state, describe(running[0])));
      end
    endfunction

    // ---------------------------------------------------------------------------
    // WRITES
    // ---------------------------------------------------------------------------
    function void handle_writes();
      chn_eng_cmd_rec rec;
      rec = running.size() > 0 ? running[0] : null;
      if (vif.eng_tbl_wr.en || vif.eng_ovf_wr.en) begin
        wrote = 1'b1;
        if (!init_done) error("write before init_done");
        if (rec == null) error("write with no command running");
      end
      if (vif.eng_tbl_wr.en) table_write(rec, vif.eng_tbl_wr);
      if (vif.eng_ovf_wr.en) ovf_write(rec, vif.eng_ovf_wr);
    endfunction

    function void table_write(chn_eng_cmd_rec rec, chn_tbl_wr_t wr);
      string complaint;
      int unsigned table_index;
      int unsigned slot_number;
      chn_entry_t prior;
      chn_entry_t after;
      bit is_new;

      if (wr.sync) begin
        sync_count++;
        if (rec != null) begin
          rec.tbl_syncs++;
          if (rec.cmd.opcode != OP_COMMIT) error($sformatf("sync write during %s", describe(rec)));
          else if (rec.flips == 0) error("table sync write before the generation flip");
        end
        if (wr.valid_en != (NUM_GENS'(1) << !vif.eng_gen)) begin
          error($sformatf(
                "table sync write with valid_en %b in generation %0d", wr.valid_en, vif.eng_gen));
        end
        complaint = model.apply_tbl_write(wr, vif.eng_tbl_sync_bits);
        if (complaint != "") error(complaint);
        return;
      end

      table_index = wr.table_id;
      if (table_index >= num_tables || 32'(wr.row) >= rows) begin
        error($sformatf("table write to table %0d row %0d", wr.table_id, wr.row));
        return;
      end
      slot_number = model.index(table_index, wr.way, wr.row, wr.slot);
      prior = model.slot[slot_number];
      after = prior;
      if (wr.entry_en) begin
        after.key  = wr.entry.key;
        after.prio = wr.entry.prio;
        after.rule = wr.entry.rule;
      end
      for (int gen = 0; gen < NUM_GENS; gen++) begin
        if (wr.valid_en[gen]) after.valid[gen] = wr.entry.valid[gen];
      end

      if (rec != null) begin
        rec.tbl_writes++;
        case (rec.cmd.opcode)
          OP_TABLE_INSERT: begin
            if (table_index != 32'(rec.cmd.table_id)) begin
              error($sformatf("%s writes table %0d", describe(rec), table_index));
            end
            if (rec.new_written) begin
              error($sformatf(
                    "%s writes %s after the new rule", describe(rec), model.where(slot_number)));
            end
            if (after.valid == '0) begin
              error($sformatf("%s frees %s", describe(rec), model.where(slot_number)));
            end
            if ((after.key & model.mask_of(model.desc[table_index])) != after.key) begin
              error($sformatf(
                    "%s writes a key not masked by the table descriptor at %s",
                    describe(
                        rec
                    ),
                    model.where(
                        slot_number
                    )
                    ));
            end
            if (after.valid != '0 && model.row_of(
                    table_index, wr.way, after.key
                ) != 32'(wr.row)) begin
              error($sformatf(
                    "%s places key %h at %s outside its bucket (row %0d)",
                    describe(
                        rec
                    ),
                    after.key,
                    model.where(
                        slot_number
                    ),
                    model.row_of(
                        table_index, wr.way, after.key
                    )
                    ));
            end
            is_new = after.key == rec.key && after.prio == rec.cmd.prio
                && after.rule == rec.cmd.rule && after.valid[!rec.gen];
            if (is_new) begin
              rec.new_written = 1'b1;
              rec.new_slot = slot_number;
            end else begin
              rec.moves++;
              if (!wr.entry_en || wr.valid_en != 2'b11) begin
                error($sformatf(
                      "%s move to %s writes entry_en %0d valid_en %b",
                      describe(
                          rec
                      ),
                      model.where(
                          slot_number
                      ),
                      wr.entry_en,
                      wr.valid_en
                      ));
              end
              if (model.exact_copies(table_index, after) == 0) begin
                error($sformatf(
                      "%s move writes an entry (key %h valid %b) that is not resident",
                      describe(
                          rec
                      ),
                      after.key,
                      after.valid
                      ));
              end
            end
          end
          OP_TABLE_DELETE: begin
            if (32'(slot_number) != rec.pend_slot) begin
              error(
                  $sformatf(
                  "%s writes %s, not the slot of the rule", describe(rec), model.where(slot_number)
                  ));
            end
          end
          default: error($sformatf("table write during %s", describe(rec)));
        endcase
      end

      complaint = model.apply_tbl_write(wr, vif.eng_tbl_sync_bits);
      if (complaint != "") error(complaint);

      // copy before overwrite
      if (rec != null && rec.cmd.opcode == OP_TABLE_INSERT && prior.valid != '0 && model.tbl_exact(
              table_index, prior
          ) != model.tbl_exact(
              table_index, after
          ) && model.exact_copies(
              table_index, prior
          ) == 0) begin
        error($sformatf(
              "%s overwrites key %h (valid %b) at %s before it was copied",
              describe(
                  rec
              ),
              prior.key,
              prior.valid,
              model.where(
                  slot_number
              )
              ));
      end
    endfunction

    function void ovf_write(chn_eng_cmd_rec rec, chn_ovf_wr_t wr);
      string complaint;
      chn_eng_ovf_entry_t prior;

      if (wr.sync) begin
        if (rec != null) begin
          rec.ovf_syncs++;
          if (rec.cmd.opcode != OP_COMMIT)
            error($sformatf("overflow sync during %s", describe(rec)));
          else if (rec.flips == 0) error("overflow sync write before the generation flip");
        end
        if (wr.valid_en != (NUM_GENS'(1) << !vif.eng_gen)) begin
          error($sformatf(
                "overflow sync write with valid_en %b in generation %0d", wr.valid_en, vif.eng_gen
                ));
        end
        complaint = model.apply_ovf_write(wr);
        if (complaint != "") error(complaint);
        return;
      end

      if (32'(wr.index) >= ovf_entries) begin
        error($sformatf("overflow write to entry %0d", wr.index));
        return;
      end
      prior = model.ovf[wr.index];
      if (rec != null) begin
        rec.ovf_writes++;
        rec.ovf_index.push_back(int'(wr.index));
        case (rec.cmd.opcode)
          OP_TABLE_INSERT, OP_OVF_INSERT: begin
            if (wr.entry_en && prior.valid != '0) begin
              error($sformatf("%s overwrites live overflow entry %0d", describe(rec), wr.index));
            end
            if (wr.entry_en && (wr.entry.key & model.mask_of(wr.desc)) != wr.entry.key) begin
              error($sformatf(
                    "%s writes an overflow value not masked by its descriptor", describe(rec)));
            end
          end
          OP_TABLE_DELETE, OP_OVF_DELETE: begin
            if (int'(wr.index) != rec.pend_ovf) begin
              error($sformatf(
                    "%s writes overflow entry %0d, not the rule's", describe(rec), wr.index));
            end
          end
          default: error($sformatf("overflow write during %s", describe(rec)));
        endcase
      end
      complaint = model.apply_ovf_write(wr);
      if (complaint != "") error(complaint);
    endfunction

    // ---------------------------------------------------------------------------
    // GENERATION AND DESCRIPTORS
    // ---------------------------------------------------------------------------
    function void handle_generation();
      chn_eng_cmd_rec rec;
      if (vif.eng_gen == gen_last) return;
      rec = running.size() > 0 ? running[0] : null;
      if (rec == null || rec.cmd.opcode != OP_COMMIT) begin
        error("generation flipped outside a commit");
      end else begin
        if (rec.flips > 0) error($sformatf("%s flips the generation twice", describe(rec)));
        rec.flips++;
      end
      retired = committed;
      committed = pending.copy();
      retired_until = cycle + RETIRE_CYCLES;
      gen_last = vif.eng_gen;
      full_check(vif.eng_gen, committed, "new active generation");
      full_check(!vif.eng_gen, retired, "retiring generation");
    endfunction

    function void handle_descriptors();
      chn_eng_cmd_rec rec;
      rec = running.size() > 0 ? running[0] : null;
      for (int table_index = 0; table_index < num_tables; table_index++) begin
        if (vif.eng_tbl_desc[table_index] != desc_last[table_index]
            && !(rec != null && rec.cmd.opcode == OP_SET_TUPLE
                 && 32'(rec.cmd.table_id) == table_index)) begin
          error($sformatf(
                "descriptor of table %0d changed to %h outside its set tuple",
                table_index,
                vif.eng_tbl_desc[table_index]
                ));
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // COMMAND ACCEPTANCE
    // ---------------------------------------------------------------------------
    function void handle_accept();
      chn_eng_cmd_rec rec;
      int unsigned table_index;
      rec = presented;
      presented = null;
      if (!init_done) error($sformatf("%s accepted before init_done", describe(rec)));
      if (running.size() > 0) begin
        error($sformatf("%s accepted while %s runs", describe(rec), describe(running[0])));
      end
      rec.accept_cycle = cycle;
      rec.gen = vif.eng_gen;
      // a value above KICK_BOUND_MAX is stored as KICK_BOUND_MAX
      rec.kick_bound = (kick_bound > KICK_BOUND_MAX) ? KICK_BOUND_MAX : kick_bound;
      rec.ovf_free = model.ovf_free_map();
      rec.pend_slot = -1;
      rec.pend_ovf = -1;
      rec.path_length = -2;
      table_index = rec.cmd.table_id;
      case (rec.cmd.opcode)
        OP_TABLE_INSERT, OP_TABLE_DELETE: begin
          if (table_index < num_tables) begin
            rec.desc = model.desc[table_index];
            rec.key = model.masked(table_index, rec.cmd.key);
            rec.pend_slot = model.find_slot(table_index, rec.key, !rec.gen);
            rec.pend_ovf = model.find_ovf(rec.desc, rec.key, !rec.gen);
            if (rec.cmd.opcode == OP_TABLE_INSERT) begin
              rec.path_length = model.path_length(table_index, rec.key);
            end
          end
        end
        OP_OVF_INSERT, OP_OVF_DELETE: begin
          rec.desc = rec.cmd.desc;
          if (chn_desc_legal(rec.desc)) begin
            rec.key = rec.cmd.key & model.mask_of(rec.desc);
            rec.pend_ovf = model.find_ovf(rec.desc, rec.key, !rec.gen);
          end
        end
        default: ;
      endcase
      if (rec.pend_slot >= 0) rec.pend_entry = model.slot[rec.pend_slot];
      if (rec.pend_ovf >= 0) rec.pend_ovf_entry = model.ovf[rec.pend_ovf];
      running.push_back(rec);
    endfunction

    // ---------------------------------------------------------------------------
    // PROBES
    // ---------------------------------------------------------------------------
    function void handle_probe();
      chn_eng_probe_rec probe;
      chn_probe_t request;
      request = vif.eng_hash_probe;
      probe_count++;
      if (running.size() == 0) error("probe with no command running");
      else running[0].probes++;
      if (request.row_mode && 32'(request.row) >= rows) begin
        error($sformatf("row probe of row %0d", request.row));
      end
      probe = new();
      probe.accept_cycle = cycle;
      probe.probe = request;
      for (int table_index = 0; table_index < num_tables; table_index++) begin
        probe.key[table_index] = request.key & model.mask_of(desc_last[table_index]);
        for (int way = 0; way < NUM_WAYS; way++) begin
          probe.row[table_index][way] = request.row_mode ? 32'(request.row) % rows :
              model.row_of(table_index, way, probe.key[table_index]);
        end
      end
      probe.ovf_match = model.ovf_match(request.key, request.desc);
      probes.push_back(probe);
    endfunction

    // the RAMs are read with this cycle's writes already in
    function void read_tables(chn_eng_probe_rec probe);
      for (int table_index = 0; table_index < num_tables; table_index++) begin
        probe.rsp[table_index] = model.table_response(
            table_index,
            probe.key[table_index],
            probe.row[table_index][0],
            probe.row[table_index][1],
            probe.probe.readback_way,
            probe.probe.readback_slot
        );
      end
    endfunction

    // ---------------------------------------------------------------------------
    // INVARIANTS
    // ---------------------------------------------------------------------------
    function void full_check(bit gen, chn_eng_rule_set expected, string name);
      int missing;
      if (model.counts[gen].rule_count.num() != expected.size()) begin
        error($sformatf(
              "%s (valid[%0d]) holds %0d rules, expected %0d",
              name,
              gen,
              model.counts[gen].rule_count.num(),
              expected.size()
              ));
      end
      foreach (expected.contents[content]) begin
        if (!model.counts[gen].rule_count.exists(content)) begin
          missing++;
          if (missing <= 3) error($sformatf("%s (valid[%0d]) lacks rule %s", name, gen, content));
        end
      end
    endfunction

    function void crossed_check(bit gen, chn_eng_rule_set expected, string name);
      chn_eng_gen_counts counts;
      counts = model.counts[gen];
      foreach (counts.crossed[content]) begin
        if (model.counts[gen].rule_count.exists(content) != expected.contents.exists(content)) begin
          error($sformatf(
                "%s (valid[%0d]) %s rule %s",
                name,
                gen,
                model.counts[gen].rule_count.exists(
                    content
                ) ? "gained" : "lost",
                content
                ));
        end
      end
      if (model.counts[gen].rule_count.num() != expected.size()) begin
        error($sformatf(
              "%s (valid[%0d]) holds %0d rules, expected %0d",
              name,
              gen,
              model.counts[gen].rule_count.num(),
              expected.size()
              ));
      end
    endfunction

    // Two slots of one generation may hold one key only as the two
    // identical copies of a move, and only while an insert runs.
    function void multi_key_check(bit at_status);
      int unsigned found[$];
      chn_eng_key_ref_t key_ref;
      chn_eng_gen_counts counts;
      for (int gen = 0; gen < NUM_GENS; gen++) begin
        counts = model.counts[gen];
        foreach (counts.multi_key[identity]) begin
          key_ref = model.counts[gen].multi_key[identity];
          if (key_ref.table_index >= num_tables) begin
            error($sformatf("overflow rule %s held twice in valid[%0d]", identity, gen));
            continue;
          end
          // a commit copies the active bits row by row, so the shadow may
          // hold an old and a re-inserted copy of a key until the sync ends
          if (!at_status && running.size() > 0 && running[0].cmd.opcode == OP_COMMIT
              && gen != vif.eng_gen) begin
            continue;
          end
          if (at_status || running.size() == 0 || running[0].cmd.opcode != OP_TABLE_INSERT) begin
            error($sformatf(
                  "key %s held by %0d slots of valid[%0d] %s",
                  identity,
                  model.counts[gen].key_count[identity],
                  gen,
                  running.size() > 0 ? {"during ", describe(
                      running[0]
                  )} : "with no command running"
                  ));
            continue;
          end
          model.slots_of(key_ref.table_index, key_ref.key, gen, found);
          if (found.size() != 2 || model.slot[found[0]] != model.slot[found[1]]) begin
            error($sformatf(
                  "key %s held by %0d differing slots of valid[%0d] during a move",
                  identity,
                  model.counts[gen].key_count[identity],
                  gen
                  ));
          end
        end
      end
    endfunction

    function void merge_crossed(chn_eng_cmd_rec rec, int unsigned gen);
      chn_eng_gen_counts counts;
      counts = model.counts[gen];
      foreach (counts.crossed[content]) rec.crossed[gen].names[content] = 1'b1;
    endfunction

    function void cycle_checks();
      bit gen;
      gen = vif.eng_gen;
      crossed_check(gen, committed, "active generation");
      if (cycle <= retired_until) crossed_check(!gen, retired, "retiring generation");
      if (wrote) multi_key_check(1'b0);
      if (running.size() > 0) begin
        for (int gen_index = 0; gen_index < NUM_GENS; gen_index++) begin
          merge_crossed(running[0], gen_index);
        end
      end
      for (int gen_index = 0; gen_index < NUM_GENS; gen_index++)
      model.counts[gen_index].crossed.delete();
    endfunction

    function void watchdog(bit sts_push);
      if (running.size() == 0) return;
      if (!(vif.eng_csr_sts_valid && !vif.csr_eng_sts_ready)) running[0].busy_cycles++;
      if (running[0].busy_cycles == watchdog_limit) begin
        error($sformatf(
              "%s not complete after %0d cycles (state %0d)",
              describe(
                  running[0]
              ),
              watchdog_limit,
              vif.eng_state
              ));
        aborted = 1'b1;
      end
    endfunction

    // ---------------------------------------------------------------------------
    // STATUS
    // ---------------------------------------------------------------------------
    function void handle_status();
      chn_eng_cmd_rec rec;
      string key;
      if (running.size() == 0) begin
        error($sformatf("status %s with no command running", sts_text(vif.eng_csr_sts)));
        return;
      end
      rec = running.pop_front();
      rec.sts = vif.eng_csr_sts;
      rec.status_cycle = cycle;
      // the last cycle's contents changes belong to this command too
      for (int gen = 0; gen < NUM_GENS; gen++) merge_crossed(rec, gen);
      check_status(rec);
      rec.done = 1'b1;
      key = {op_name(rec.cmd.opcode), "/", code_name(rec.sts.code)};
      if (!code_count.exists(key)) code_count[key] = 0;
      code_count[key]++;
      key = op_name(rec.cmd.opcode);
      if (!max_busy.exists(key) || max_busy[key] < rec.busy_cycles) max_busy[key] = rec.busy_cycles;
    endfunction

    // The table field of a status without a location may be zero or echo
    // the command's table; the specification does not say which.
    function bit location_zero(chn_eng_cmd_rec rec);
      return !rec.sts.overflow && !rec.sts.way && rec.sts.slot == '0 && rec.sts.row == '0
          && (rec.sts.table_id == '0 || rec.sts.table_id == rec.cmd.table_id);
    endfunction

    function void expect_code(chn_eng_cmd_rec rec, chn_status_e code, string why);
      if (rec.sts.code != code) begin
        error($sformatf(
              "%s: status %s, expected %s (%s)",
              describe(
                  rec
              ),
              sts_text(
                  rec.sts
              ),
              code_name(
                  code
              ),
              why
              ));
      end
    endfunction

    function void expect_no_writes(chn_eng_cmd_rec rec);
      if (rec.tbl_writes != 0 || rec.ovf_writes != 0 || rec.tbl_syncs != 0 || rec.ovf_syncs != 0) begin
        error($sformatf(
              "%s with status %s wrote %0d table, %0d overflow, %0d sync entries",
              describe(
                  rec
              ),
              code_name(
                  rec.sts.code
              ),
              rec.tbl_writes,
              rec.ovf_writes,
              rec.tbl_syncs + rec.ovf_syncs
              ));
      end
    endfunction

    function void expect_location_zero(chn_eng_cmd_rec rec);
      if (!location_zero(rec)) begin
        error($sformatf("%s: status %s carries a location", describe(rec), sts_text(rec.sts)));
      end
    endfunction

    function void check_status(chn_eng_cmd_rec rec);
      if (rec.sts.tag != rec.cmd.tag) begin
        error($sformatf("%s: status tag %0d", describe(rec), rec.sts.tag));
      end
      if (rec.cmd.opcode != OP_COMMIT && rec.flips != 0) begin
        error($sformatf("%s flipped the generation", describe(rec)));
      end
      case (rec.cmd.opcode)
        OP_TABLE_INSERT: check_insert(rec);
        OP_TABLE_DELETE: check_delete(rec);
        OP_OVF_INSERT:   check_ovf_insert(rec);
        OP_OVF_DELETE:   check_ovf_delete(rec);
        OP_SET_TUPLE:    check_set_tuple(rec);
        OP_COMMIT:       check_commit(rec);
        default: begin
          expect_code(rec, STS_INVALID, "unknown opcode");
          expect_no_writes(rec);
          expect_location_zero(rec);
        end
      endcase
      if (rec.cmd.opcode != OP_COMMIT) shadow_check(rec);
      multi_key_check(1'b1);
      occupancy_check(rec);
      foreach (desc_last[table_index]) begin
        if (table_index < num_tables && vif.eng_tbl_desc[table_index] != model.desc[table_index]) begin
          error($sformatf(
                "after %s table %0d descriptor is %h, expected %h",
                describe(
                    rec
                ),
                table_index,
                vif.eng_tbl_desc[table_index],
                model.desc[table_index]
                ));
        end
      end
    endfunction

    // Slots holding a rule in either generation, per table.
    function void occupancy_check(chn_eng_cmd_rec rec);
      for (int table_index = 0; table_index < num_tables; table_index++) begin
        if (32'(vif.eng_csr_occupancy[table_index]) != model.occupied[table_index]) begin
          error($sformatf(
                "after %s table %0d occupancy is %0d, the tables hold %0d",
                describe(
                    rec
                ),
                table_index,
                vif.eng_csr_occupancy[table_index],
                model.occupied[table_index]
                ));
        end
      end
    endfunction

    // The shadow must equal the pending list once a command is done.
    function void shadow_check(chn_eng_cmd_rec rec);
      bit shadow;
      chn_eng_name_set crossed;
      shadow  = !rec.gen;
      crossed = rec.crossed[shadow];
      foreach (crossed.names[content]) begin
        if (model.counts[shadow].rule_count.exists(
                content
            ) != pending.contents.exists(
                content
            )) begin
          error($sformatf(
                "after %s the shadow (valid[%0d]) %s rule %s",
                describe(
                    rec
                ),
                shadow,
                model.counts[shadow].rule_count.exists(
                    content
                ) ? "holds stray" : "lacks",
                content
                ));
        end
      end
      if (model.counts[shadow].rule_count.num() != pending.size()) begin
        error($sformatf(
              "after %s the shadow holds %0d rules, the pending list %0d",
              describe(
                  rec
              ),
              model.counts[shadow].rule_count.num(),
              pending.size()
              ));
      end
    endfunction

    function chn_eng_rule_t table_rule(chn_eng_cmd_rec rec);
      chn_eng_rule_t rule;
      rule.is_ovf = 1'b0;
      rule.table_index = rec.cmd.table_id;
      rule.desc = rec.desc;
      rule.value = rec.key;
      rule.prio = rec.cmd.prio;
      rule.rule = rec.cmd.rule;
      return rule;
    endfunction

    function chn_eng_rule_t ovf_rule(chn_eng_cmd_rec rec);
      chn_eng_rule_t rule;
      rule = table_rule(rec);
      rule.is_ovf = 1'b1;
      rule.table_index = 0;
      return rule;
    endfunction

    // overflow entry at a status location, checked against the rule
    function void check_ovf_location(chn_eng_cmd_rec rec, chn_eng_rule_t rule, bit table_cmd);
      chn_eng_ovf_entry_t entry;
      int unsigned index;
      if (!rec.sts.overflow || rec.sts.way || rec.sts.slot != '0
          || 32'(rec.sts.row) >= ovf_entries) begin
        error($sformatf("%s: status %s is no overflow location", describe(rec), sts_text(rec.sts)));
        return;
      end
      if (!(rec.sts.table_id == '0 || (table_cmd && rec.sts.table_id == rec.cmd.table_id))) begin
        error($sformatf(
              "%s: status %s names table %0d", describe(rec), sts_text(rec.sts), rec.sts.table_id));
      end
      index = rec.sts.row;
      entry = model.ovf[index];
      if (entry.desc != rule.desc || entry.value != rule.value || entry.prio != rule.prio
          || entry.rule != rule.rule) begin
        error($sformatf(
              "%s: overflow entry %0d holds desc %h value %h prio %0d rule %0d",
              describe(
                  rec
              ),
              index,
              entry.desc,
              entry.value,
              entry.prio,
              entry.rule
              ));
      end
      foreach (rec.ovf_index[write]) begin
        if (rec.ovf_index[write] != int'(index)) begin
          error($sformatf(
                "%s wrote overflow entry %0d, reported %0d",
                describe(
                    rec
                ),
                rec.ovf_index[write],
                index
                ));
        end
      end
    endfunction

    function void check_insert(chn_eng_cmd_rec rec);
      int unsigned table_index;
      bit duplicate;
      bit ok_allowed;
      bit ok_required;
      chn_status_e fail_code;
      chn_eng_rule_t rule;
      chn_entry_t entry;
      int unsigned slot_number;

      table_index = rec.cmd.table_id;
      if (table_index >= num_tables) begin
        expect_code(rec, STS_INVALID, "table out of range");
        expect_no_writes(rec);
        expect_location_zero(rec);
        return;
      end
      duplicate = pending.has(model.tbl_identity(table_index, rec.key)) ||
          pending.has(model.ovf_identity(rec.desc, rec.key));
      if (duplicate) begin
        expect_code(rec, STS_DUPLICATE, "the pending list holds the masked key");
        expect_no_writes(rec);
        expect_location_zero(rec);
        return;
      end

      rule = table_rule(rec);
      ok_required = rec.path_length == 0;
      ok_allowed = rec.path_length >= 0 && rec.path_length <= int'(rec.kick_bound);
      fail_code = rec.ovf_free != '0 ? STS_SPILLED : STS_FULL;
      case (rec.sts.code)
        STS_OK: begin
          if (!ok_allowed) begin
            error($sformatf(
                  "%s: OK although %s",
                  describe(
                      rec
                  ),
                  rec.path_length < 0 ? "no cuckoo path exists" : $sformatf(
                      "the shortest path needs %0d moves, bound %0d",
                      rec.path_length,
                      rec.kick_bound
                  )
                  ));
          end
          if (rec.sts.overflow || rec.sts.table_id != rec.cmd.table_id || 32'(rec.sts.row) >= rows) begin
            error($sformatf(
                  "%s: status %s is no slot of the table", describe(rec), sts_text(rec.sts)));
          end else begin
            slot_number = model.index(table_index, rec.sts.way, rec.sts.row, rec.sts.slot);
            entry = model.slot[slot_number];
            if (entry.key != rec.key || entry.prio != rec.cmd.prio || entry.rule != rec.cmd.rule
                || !entry.valid[!rec.gen]) begin
              error($sformatf(
                    "%s: reported %s holds key %h prio %0d rule %0d valid %b",
                    describe(
                        rec
                    ),
                    model.where(
                        slot_number
                    ),
                    entry.key,
                    entry.prio,
                    entry.rule,
                    entry.valid
                    ));
            end
            if (!rec.new_written || rec.new_slot != int'(slot_number)) begin
              error($sformatf(
                    "%s: new rule written last to %s, reported %s",
                    describe(
                        rec
                    ),
                    rec.new_slot < 0 ? "nowhere" : model.where(
                        rec.new_slot
                    ),
                    model.where(
                        slot_number
                    )
                    ));
            end
          end
          if (rec.moves > int'(rec.kick_bound)) begin
            error($sformatf("%s: %0d moves with bound %0d", describe(rec), rec.moves, rec.kick_bound
                  ));
          end
          if (rec.ovf_writes != 0 || rec.tbl_syncs != 0 || rec.ovf_syncs != 0) begin
            error($sformatf("%s: OK with overflow or sync writes", describe(rec)));
          end
          if (!moves_count.exists(rec.moves)) moves_count[rec.moves] = 0;
          moves_count[rec.moves]++;
          pending.add(rule);
        end
        STS_SPILLED, STS_FULL: begin
          if (rec.sts.code != fail_code) begin
            expect_code(
                rec, fail_code,
                rec.ovf_free != '0 ? "an overflow entry is free" : "no overflow entry is free");
          end
          if (ok_required) begin
            error($sformatf(
                  "%s: %s although a bucket has a free slot", describe(rec), code_name(rec.sts.code)
                  ));
          end
          if (ok_allowed) missed_paths++;
          if (rec.tbl_writes != 0 || rec.tbl_syncs != 0 || rec.ovf_syncs != 0) begin
            error($sformatf(
                  "%s: %s after %0d table writes",
                  describe(
                      rec
                  ),
                  code_name(
                      rec.sts.code
                  ),
                  rec.tbl_writes + rec.tbl_syncs
                  ));
          end
          if (rec.sts.code == STS_SPILLED) begin
            rule.is_ovf  = 1'b1;
            rule.spilled = 1'b1;
            check_ovf_location(rec, rule, 1'b1);
            if (!rec.ovf_free[rec.sts.row]) begin
              error($sformatf(
                    "%s: spilled into overflow entry %0d, which was not free",
                    describe(
                        rec
                    ),
                    rec.sts.row
                    ));
            end
            if (model.ovf[rec.sts.row].valid != (NUM_GENS'(1) << !rec.gen)) begin
              error($sformatf(
                    "%s: spilled entry %0d valid %b",
                    describe(
                        rec
                    ),
                    rec.sts.row,
                    model.ovf[rec.sts.row].valid
                    ));
            end
            pending.add(rule);
          end else begin
            expect_no_writes(rec);
            expect_location_zero(rec);
          end
        end
        default: begin
          error($sformatf(
                "%s: status %s, expected OK, %s",
                describe(
                    rec
                ),
                sts_text(
                    rec.sts
                ),
                code_name(
                    fail_code
                )
                ));
        end
      endcase
    endfunction

    function void check_delete(chn_eng_cmd_rec rec);
      int unsigned table_index;
      string table_id;
      string ovf_id;
      chn_entry_t entry;
      chn_eng_ovf_entry_t ovf_entry;
      chn_eng_rule_t rule;

      table_index = rec.cmd.table_id;
      if (table_index >= num_tables) begin
        expect_code(rec, STS_INVALID, "table out of range");
        expect_no_writes(rec);
        expect_location_zero(rec);
        return;
      end
      table_id = model.tbl_identity(table_index, rec.key);
      ovf_id   = model.ovf_identity(rec.desc, rec.key);
      if (pending.has(
              table_id
          ) != (rec.pend_slot >= 0) || pending.has(
              ovf_id
          ) != (rec.pend_ovf >= 0)) begin
        error($sformatf("%s: the tables and the pending list disagree about the key", describe(rec)
              ));
        return;
      end
      if (pending.has(table_id)) begin
        expect_code(rec, STS_OK, "the table holds the key");
        if (rec.sts.overflow || rec.sts.table_id != rec.cmd.table_id || model.index(
                table_index, rec.sts.way, rec.sts.row, rec.sts.slot
            ) != rec.pend_slot) begin
          error($sformatf(
                "%s: status %s, the rule sat at %s",
                describe(
                    rec
                ),
                sts_text(
                    rec.sts
                ),
                model.where(
                    rec.pend_slot
                )
                ));
        end
        entry = rec.pend_entry;
        entry.valid[!rec.gen] = 1'b0;
        if (model.slot[rec.pend_slot] != entry) begin
          error($sformatf(
                "%s: %s holds key %h valid %b after the delete",
                describe(
                    rec
                ),
                model.where(
                    rec.pend_slot
                ),
                model.slot[rec.pend_slot].key,
                model.slot[rec.pend_slot].valid
                ));
        end
        if (rec.ovf_writes != 0) error($sformatf("%s wrote the overflow", describe(rec)));
        pending.remove(table_id);
      end else if (pending.has(ovf_id)) begin
        expect_code(rec, STS_OK, "a spilled rule with the table's descriptor holds the key");
        rule = ovf_rule(rec);
        rule.prio = rec.pend_ovf_entry.prio;
        rule.rule = rec.pend_ovf_entry.rule;
        check_ovf_location(rec, rule, 1'b1);
        if (32'(rec.sts.row) != rec.pend_ovf) begin
          error($sformatf(
                "%s: status %s, the rule sat in overflow entry %0d",
                describe(
                    rec
                ),
                sts_text(
                    rec.sts
                ),
                rec.pend_ovf
                ));
        end
        ovf_entry = rec.pend_ovf_entry;
        ovf_entry.valid[!rec.gen] = 1'b0;
        if (model.ovf[rec.pend_ovf] != ovf_entry) begin
          error($sformatf(
                "%s: overflow entry %0d valid %b after the delete",
                describe(
                    rec
                ),
                rec.pend_ovf,
                model.ovf[rec.pend_ovf].valid
                ));
        end
        if (rec.tbl_writes != 0) error($sformatf("%s wrote a table", describe(rec)));
        pending.remove(ovf_id);
      end else begin
        expect_code(rec, STS_ABSENT, "no pending rule has the key");
        expect_no_writes(rec);
        expect_location_zero(rec);
      end
    endfunction

    function void check_ovf_insert(chn_eng_cmd_rec rec);
      chn_eng_rule_t rule;
      if (!chn_desc_legal(rec.cmd.desc)) begin
        expect_code(rec, STS_INVALID, "illegal descriptor");
        expect_no_writes(rec);
        expect_location_zero(rec);
        return;
      end
      rule = ovf_rule(rec);
      if (pending.has(model.ovf_identity(rec.desc, rec.key))) begin
        expect_code(rec, STS_DUPLICATE, "the pending list holds descriptor and value");
        expect_no_writes(rec);
        expect_location_zero(rec);
      end else if (rec.ovf_free == '0) begin
        expect_code(rec, STS_FULL, "no overflow entry is free");
        expect_no_writes(rec);
        expect_location_zero(rec);
      end else begin
        expect_code(rec, STS_OK, "an overflow entry is free");
        if (rec.sts.code != STS_OK) return;
        check_ovf_location(rec, rule, 1'b0);
        if (32'(rec.sts.row) < ovf_entries) begin
          if (!rec.ovf_free[rec.sts.row]) begin
            error($sformatf("%s: overflow entry %0d was not free", describe(rec), rec.sts.row));
          end
          if (model.ovf[rec.sts.row].valid != (NUM_GENS'(1) << !rec.gen)) begin
            error($sformatf(
                  "%s: overflow entry %0d valid %b",
                  describe(
                      rec
                  ),
                  rec.sts.row,
                  model.ovf[rec.sts.row].valid
                  ));
          end
        end
        if (rec.tbl_writes != 0) error($sformatf("%s wrote a table", describe(rec)));
        pending.add(rule);
      end
    endfunction

    function void check_ovf_delete(chn_eng_cmd_rec rec);
      string ovf_id;
      chn_eng_rule_t rule;
      chn_eng_ovf_entry_t entry;
      if (!chn_desc_legal(rec.cmd.desc)) begin
        expect_code(rec, STS_INVALID, "illegal descriptor");
        expect_no_writes(rec);
        expect_location_zero(rec);
        return;
      end
      ovf_id = model.ovf_identity(rec.desc, rec.key);
      if (pending.has(ovf_id) != (rec.pend_ovf >= 0)) begin
        error($sformatf("%s: the overflow array and the pending list disagree", describe(rec)));
        return;
      end
      if (!pending.has(ovf_id)) begin
        expect_code(rec, STS_ABSENT, "no pending overflow rule");
        expect_no_writes(rec);
        expect_location_zero(rec);
        return;
      end
      expect_code(rec, STS_OK, "the pending list holds descriptor and value");
      if (rec.sts.code != STS_OK) return;
      rule = ovf_rule(rec);
      rule.prio = rec.pend_ovf_entry.prio;
      rule.rule = rec.pend_ovf_entry.rule;
      check_ovf_location(rec, rule, 1'b0);
      if (32'(rec.sts.row) != rec.pend_ovf) begin
        error($sformatf(
              "%s: status %s, the rule sat in entry %0d",
              describe(
                  rec
              ),
              sts_text(
                  rec.sts
              ),
              rec.pend_ovf
              ));
      end
      entry = rec.pend_ovf_entry;
      entry.valid[!rec.gen] = 1'b0;
      if (model.ovf[rec.pend_ovf] != entry) begin
        error($sformatf(
              "%s: overflow entry %0d valid %b after the delete",
              describe(
                  rec
              ),
              rec.pend_ovf,
              model.ovf[rec.pend_ovf].valid
              ));
      end
      if (rec.tbl_writes != 0) error($sformatf("%s wrote a table", describe(rec)));
      pending.remove(ovf_id);
    endfunction

    function void check_set_tuple(chn_eng_cmd_rec rec);
      int unsigned table_index;
      bit holds_rules;
      table_index = rec.cmd.table_id;
      expect_no_writes(rec);
      expect_location_zero(rec);
      if (table_index >= num_tables || !chn_desc_legal(rec.cmd.desc)) begin
        expect_code(rec, STS_INVALID,
                    table_index >= num_tables ? "table out of range" : "illegal descriptor");
        return;
      end
      holds_rules = pending.per_table[table_index] != 0 || committed.per_table[table_index] != 0;
      if (holds_rules == model.table_empty(table_index)) begin
        error($sformatf("%s: table contents and rule lists disagree", describe(rec)));
      end
      if (holds_rules) begin
        expect_code(rec, STS_INVALID, "the table holds rules");
        return;
      end
      if (pending.spilled_per_table[table_index] != 0 ||
          committed.spilled_per_table[table_index] != 0) begin
        expect_code(rec, STS_INVALID, "rules spilled from the table are live");
        return;
      end
      expect_code(rec, STS_OK, "the table is empty in both generations");
      if (rec.sts.code == STS_OK) model.desc[table_index] = rec.cmd.desc;
    endfunction

    function void check_commit(chn_eng_cmd_rec rec);
      int unequal;
      expect_code(rec, STS_OK, "commit");
      expect_location_zero(rec);
      if (rec.flips != 1) begin
        error($sformatf("%s flipped the generation %0d times", describe(rec), rec.flips));
      end
      if (rec.tbl_writes != 0 || rec.ovf_writes != 0) begin
        error($sformatf("%s made %0d entry writes", describe(rec), rec.tbl_writes + rec.ovf_writes
              ));
      end
      if (retired_until >= cycle) begin
        error($sformatf(
              "%s complete %0d cycles after the flip",
              describe(
                  rec
              ),
              cycle - (retired_until - RETIRE_CYCLES)
              ));
      end
      foreach (model.slot[slot_number]) begin
        if (model.slot[slot_number].valid[0] != model.slot[slot_number].valid[1]) begin
          unequal++;
          if (unequal <= 3) begin
            error($sformatf(
                  "after %s %s has valid %b",
                  describe(
                      rec
                  ),
                  model.where(
                      slot_number
                  ),
                  model.slot[slot_number].valid
                  ));
          end
        end
      end
      foreach (model.ovf[entry_index]) begin
        if (model.ovf[entry_index].valid[0] != model.ovf[entry_index].valid[1]) begin
          error($sformatf(
                "after %s overflow entry %0d has valid %b",
                describe(
                    rec
                ),
                entry_index,
                model.ovf[entry_index].valid
                ));
        end
      end
      full_check(vif.eng_gen, committed, "active generation after commit");
      full_check(!vif.eng_gen, pending, "shadow after commit");
    endfunction

    // final checks of a test
    function void final_check();
      if (busy())
        error($sformatf(
              "%0d commands never completed",
              waiting.size() + running.size() + (presented != null ? 1 : 0)
              ));
      full_check(vif.eng_gen, committed, "active generation at the end");
      full_check(!vif.eng_gen, pending, "shadow at the end");
    endfunction

    function string stats();
      string text;
      text = "";
      foreach (code_count[key]) text = {text, $sformatf(" %s=%0d", key, code_count[key])};
      text = {text, " moves:"};
      foreach (moves_count[moves]) text = {text, $sformatf(" %0d:%0d", moves, moves_count[moves])};
      text = {
        text,
        $sformatf(
            " missed_paths=%0d probes=%0d syncs=%0d max_cycles:",
            missed_paths,
            probe_count,
            sync_count
        )
      };
      foreach (max_busy[key]) text = {text, $sformatf(" %s=%0d", key, max_busy[key])};
      return text;
    endfunction

  endclass

endpackage
