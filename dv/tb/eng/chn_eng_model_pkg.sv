package chn_eng_model_pkg;

  import chn_acl_pkg::*;

  typedef struct packed {
    chn_key_t            value;
    chn_desc_t           desc;
    logic [PRIO_W-1:0]   prio;
    logic [RULE_W-1:0]   rule;
    logic [NUM_GENS-1:0] valid;
  } chn_eng_ovf_entry_t;

  // a table key that is held by more than one slot of one generation
  typedef struct {
    int unsigned table_index;
    chn_key_t    key;
  } chn_eng_key_ref_t;

  // rules one generation sees, counted by content and by key
  class chn_eng_gen_counts;
    int rule_count[string];
    int key_count[string];
    bit crossed[string];  // contents that appeared or vanished
    chn_eng_key_ref_t multi_key[string];
  endclass

  // ---------------------------------------------------------------------------
  // ROW HASH
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] chn_eng_mix(chn_key_t key, logic [31:0] seed);
    logic [319:0] wide;
    logic [ 31:0] hash;
    wide = 320'(key);
    hash = seed;
    for (int word = 0; word < 10; word++) begin
      hash = hash ^ wide[32*word+:32];
      hash = hash * 32'h0100_0193;
      hash = hash ^ (hash >> 15);
    end
    hash = hash * 32'h85eb_ca6b;
    hash = hash ^ (hash >> 13);
    hash = hash * 32'hc2b2_ae35;
    return hash ^ (hash >> 16);
  endfunction

  // ---------------------------------------------------------------------------
  // TABLES AND OVERFLOW ARRAY
  // ---------------------------------------------------------------------------
  // Contents of every table and of the overflow array as the engine's writes
  // leave them, with running counts of the rules each generation sees.
  class chn_eng_tables;
    int unsigned num_tables;
    int unsigned rows;
    int unsigned ovf_entries;

    // hashing, fixed between resets
    logic [31:0] hash_seed;
    int unsigned hot_rows[];  // rows a table's keys hash into, per table
    int unsigned hot_base[];  // first hot row, per table and way

    chn_desc_t desc[];  // descriptors as the set tuple statuses left them
    chn_entry_t slot[];
    int unsigned occupied[];  // slots with a generation bit set, per table
    chn_eng_ovf_entry_t ovf[];

    // RULE COUNTS
    // Content strings name a rule with its priority and index, identity
    // strings only its table and key (or descriptor and value).
    chn_eng_gen_counts counts[NUM_GENS];
    int exact_count[string];  // table entries including their valid bits

    chn_key_t mask_cache[logic [DESC_W-1:0]];

    function new(int unsigned num_tables, int unsigned rows, int unsigned ovf_entries);
      this.num_tables = num_tables;
      this.rows = rows;
      this.ovf_entries = ovf_entries;
      hot_rows = new[num_tables];
      hot_base = new[num_tables * NUM_WAYS];
      desc = new[num_tables];
      occupied = new[num_tables];
      slot = new[num_tables * NUM_WAYS * rows * SLOTS_PER_BUCKET];
      ovf = new[ovf_entries];
      clear(32'h1);
    endfunction

    // RESET
    function void clear(logic [31:0] seed);
      hash_seed = seed;
      foreach (hot_rows[table_index]) hot_rows[table_index] = rows;
      foreach (hot_base[index]) hot_base[index] = 0;
      foreach (desc[table_index]) desc[table_index] = '0;
      foreach (occupied[table_index]) occupied[table_index] = 0;
      foreach (slot[index]) slot[index] = '0;
      foreach (ovf[index]) ovf[index] = '0;
      for (int gen = 0; gen < NUM_GENS; gen++) counts[gen] = new();
      exact_count.delete();
    endfunction

    // Keys of the table then hash into `count` rows of each way from a
    // random base, so buckets fill and kicks happen.
    function void set_hot_rows(int unsigned table_index, int unsigned count);
      hot_rows[table_index] = (count == 0) ? 1 : (count > rows ? rows : count);
      for (int way = 0; way < NUM_WAYS; way++) begin
        hot_base[table_index*NUM_WAYS+way] = $urandom_range(rows - 1, 0);
      end
    endfunction

    // ADDRESSING
    function int unsigned index(int unsigned table_index, int unsigned way, int unsigned row,
                                int unsigned slot_index);
      return ((table_index * NUM_WAYS + way) * rows + row) * SLOTS_PER_BUCKET + slot_index;
    endfunction

    function int unsigned table_of(int unsigned slot_number);
      return slot_number / (NUM_WAYS * rows * SLOTS_PER_BUCKET);
    endfunction

    function int unsigned way_of(int unsigned slot_number);
      return (slot_number / (rows * SLOTS_PER_BUCKET)) % NUM_WAYS;
    endfunction

    function int unsigned row_of_slot(int unsigned slot_number);
      return (slot_number / SLOTS_PER_BUCKET) % rows;
    endfunction

    function string where(int unsigned slot_number);
      return $sformatf("table %0d way %0d row %0d slot %0d", table_of(slot_number),
                       way_of(slot_number), row_of_slot(slot_number),
                       slot_number % SLOTS_PER_BUCKET);
    endfunction

    function chn_key_t mask_of(chn_desc_t d);
      if (!mask_cache.exists(d)) mask_cache[d] = chn_desc_mask(d);
      return mask_cache[d];
    endfunction

    function chn_key_t masked(int unsigned table_index, chn_key_t key);
      return key & mask_of(desc[table_index]);
    endfunction

    // row of a masked key in one way of a table
    function int unsigned row_of(int unsigned table_index, int unsigned way, chn_key_t key);
      logic [31:0] hash;
      hash = chn_eng_mix(key, hash_seed ^ (32'(table_index * NUM_WAYS + way) * 32'h9e37_79b9));
      return (hot_base[table_index*NUM_WAYS+way] + hash % hot_rows[table_index]) % rows;
    endfunction

    // NAMES
    function string tbl_identity(int unsigned table_index, chn_key_t key);
      return $sformatf("T%0d:%h", table_index, key);
    endfunction

    function string tbl_content(int unsigned table_index, chn_key_t key, logic [PRIO_W-1:0] prio,
                                logic [RULE_W-1:0] rule);
      return $sformatf("T%0d:%h:%h:%h", table_index, key, prio, rule);
    endfunction

    function string tbl_exact(int unsigned table_index, chn_entry_t entry);
      return $sformatf("T%0d:%h:%h:%h:%b", table_index, entry.key, entry.prio, entry.rule,
                       entry.valid);
    endfunction

    function string ovf_identity(chn_desc_t d, chn_key_t value);
      return $sformatf("O%h:%h", d, value);
    endfunction

    function string ovf_content(chn_desc_t d, chn_key_t value, logic [PRIO_W-1:0] prio,
                                logic [RULE_W-1:0] rule);
      return $sformatf("O%h:%h:%h:%h", d, value, prio, rule);
    endfunction

    // ACCOUNTING
    function void count(int unsigned gen, string content, string identity, int delta,
                        int unsigned table_index, chn_key_t key, bit is_table);
      int prior;
      int after;
      prior = counts[gen].rule_count.exists(content) ? counts[gen].rule_count[content] : 0;
      after = prior + delta;
      if (after == 0) counts[gen].rule_count.delete(content);
      else counts[gen].rule_count[content] = after;
      if ((prior == 0) != (after == 0)) counts[gen].crossed[content] = 1'b1;

      prior = counts[gen].key_count.exists(identity) ? counts[gen].key_count[identity] : 0;
      after = prior + delta;
      if (after == 0) counts[gen].key_count.delete(identity);
      else counts[gen].key_count[identity] = after;
      if (after >= 2) begin
        counts[gen].multi_key[identity] = '{table_index: is_table ? table_index : 'hFFFF, key: key};
      end else if (counts[gen].multi_key.exists(identity)) begin
        counts[gen].multi_key.delete(identity);
      end
    endfunction

    function void account_slot(int unsigned table_index, chn_entry_t entry, int delta);
      string exact;
      if (entry.valid == '0) return;
      exact = tbl_exact(table_index, entry);
      if (!exact_count.exists(exact)) exact_count[exact] = 0;
      exact_count[exact] += delta;
      if (exact_count[exact] == 0) exact_count.delete(exact);
      for (int gen = 0; gen < NUM_GENS; gen++) begin
        if (entry.valid[gen]) begin
          count(gen, tbl_content(table_index, entry.key, entry.prio, entry.rule),
                tbl_identity(table_index, entry.key), delta, table_index, entry.key, 1'b1);
        end
      end
    endfunction

    function void account_ovf(chn_eng_ovf_entry_t entry, int delta);
      for (int gen = 0; gen < NUM_GENS; gen++) begin
        if (entry.valid[gen]) begin
          count(gen, ovf_content(entry.desc, entry.value, entry.prio, entry.rule),
                ovf_identity(entry.desc, entry.value), delta, 0, entry.value, 1'b0);
        end
      end
    endfunction

    function void store_slot(int unsigned slot_number, chn_entry_t entry);
      int unsigned table_index;
      table_index = table_of(slot_number);
      account_slot(table_index, slot[slot_number], -1);
      if (slot[slot_number].valid != '0) occupied[table_index]--;
      if (entry.valid != '0) occupied[table_index]++;
      slot[slot_number] = entry;
      account_slot(table_index, entry, 1);
    endfunction

    function void store_ovf(int unsigned entry_index, chn_eng_ovf_entry_t entry);
      account_ovf(ovf[entry_index], -1);
      ovf[entry_index] = entry;
      account_ovf(entry, 1);
    endfunction

    function int exact_copies(int unsigned table_index, chn_entry_t entry);
      string exact;
      exact = tbl_exact(table_index, entry);
      return exact_count.exists(exact) ? exact_count[exact] : 0;
    endfunction

    // ---------------------------------------------------------------------------
    // WRITES
    // ---------------------------------------------------------------------------
    // Applies one table write as the tables do in the cycle it is presented.
    // Returns a complaint for a write the tables cannot take.
    function string apply_tbl_write(chn_tbl_wr_t wr,
                                    logic [MAX_TABLES-1:0][SLOTS_PER_ROW-1:0] sync_bits);
      chn_entry_t entry;
      int unsigned slot_number;
      bit gen;
      if (!wr.en) return "";
      if (32'(wr.row) >= rows) return $sformatf("table write to row %0d", wr.row);
      if (wr.sync) begin
        if (wr.valid_en != 2'b01 && wr.valid_en != 2'b10) begin
          return $sformatf("sync write with valid_en %b", wr.valid_en);
        end
        gen = wr.valid_en[1];
        for (int table_index = 0; table_index < num_tables; table_index++) begin
          for (int way = 0; way < NUM_WAYS; way++) begin
            for (int slot_index = 0; slot_index < SLOTS_PER_BUCKET; slot_index++) begin
              slot_number = index(table_index, way, wr.row, slot_index);
              entry = slot[slot_number];
              entry.valid[gen] = sync_bits[table_index][way*SLOTS_PER_BUCKET+slot_index];
              store_slot(slot_number, entry);
            end
          end
        end
        return "";
      end
      if (32'(wr.table_id) >= num_tables) return $sformatf("write to table %0d", wr.table_id);
      slot_number = index(wr.table_id, wr.way, wr.row, wr.slot);
      entry = slot[slot_number];
      if (wr.entry_en) begin
        entry.key = wr.entry.key;
        entry.prio = wr.entry.prio;
        entry.rule = wr.entry.rule;
      end
      for (int gen_index = 0; gen_index < NUM_GENS; gen_index++) begin
        if (wr.valid_en[gen_index]) entry.valid[gen_index] = wr.entry.valid[gen_index];
      end
      store_slot(slot_number, entry);
      return "";
    endfunction

    function string apply_ovf_write(chn_ovf_wr_t wr);
      chn_eng_ovf_entry_t entry;
      bit gen;
      if (!wr.en) return "";
      if (wr.sync) begin
        if (wr.valid_en != 2'b01 && wr.valid_en != 2'b10) begin
          return $sformatf("overflow sync write with valid_en %b", wr.valid_en);
        end
        gen = wr.valid_en[1];
        for (int entry_index = 0; entry_index < ovf_entries; entry_index++) begin
          entry = ovf[entry_index];
          entry.valid[gen] = entry.valid[!gen];
          store_ovf(entry_index, entry);
        end
        return "";
      end
      if (32'(wr.index) >= ovf_entries) return $sformatf("overflow write to entry %0d", wr.index);
      entry = ovf[wr.index];
      if (wr.entry_en) begin
        entry.value = wr.entry.key;
        entry.desc = wr.desc;
        entry.prio = wr.entry.prio;
        entry.rule = wr.entry.rule;
      end
      for (int gen_index = 0; gen_index < NUM_GENS; gen_index++) begin
        if (wr.valid_en[gen_index]) entry.valid[gen_index] = wr.entry.valid[gen_index];
      end
      store_ovf(wr.index, entry);
      return "";
    endfunction

    // ---------------------------------------------------------------------------
    // PROBE RESPONSES
    // ---------------------------------------------------------------------------
    function chn_probe_rsp_t table_response(int unsigned table_index, chn_key_t key,
                                            int unsigned row0, int unsigned row1,
                                            logic readback_way, logic [1:0] readback_slot);
      chn_probe_rsp_t rsp;
      chn_entry_t entry;
      int unsigned row_read[NUM_WAYS];
      row_read[0] = row0;
      row_read[1] = row1;
      rsp = '0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        rsp.row[way] = ROW_W'(row_read[way]);
        for (int slot_index = 0; slot_index < SLOTS_PER_BUCKET; slot_index++) begin
          entry = slot[index(table_index, way, row_read[way], slot_index)];
          rsp.valid[way][slot_index] = entry.valid;
          rsp.key_equal[way][slot_index] = entry.key == key;
        end
      end
      rsp.readback = slot[index(table_index, readback_way, row_read[readback_way], readback_slot)];
      return rsp;
    endfunction

    function logic [MAX_OVERFLOW_ENTRIES-1:0] ovf_match(chn_key_t key, chn_desc_t d);
      logic [MAX_OVERFLOW_ENTRIES-1:0] match;
      match = '0;
      for (int entry_index = 0; entry_index < ovf_entries; entry_index++) begin
        match[entry_index] = ovf[entry_index].valid != '0 && ovf[entry_index].desc == d
            && (key & mask_of(ovf[entry_index].desc)) == ovf[entry_index].value;
      end
      return match;
    endfunction

    function logic [MAX_OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] ovf_valid_bits();
      logic [MAX_OVERFLOW_ENTRIES-1:0][NUM_GENS-1:0] bits;
      bits = '0;
      for (int entry_index = 0; entry_index < ovf_entries; entry_index++) begin
        bits[entry_index] = ovf[entry_index].valid;
      end
      return bits;
    endfunction

    // ---------------------------------------------------------------------------
    // QUERIES
    // ---------------------------------------------------------------------------
    function bit bucket_has_free(int unsigned table_index, int unsigned way, int unsigned row);
      for (int slot_index = 0; slot_index < SLOTS_PER_BUCKET; slot_index++) begin
        if (slot[index(table_index, way, row, slot_index)].valid == '0) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Fewest moves that free a slot in a bucket of the key: 0 when a bucket
    // has a free slot, -1 when no cuckoo path exists at all.
    function int path_length(int unsigned table_index, chn_key_t key);
      int unsigned frontier[$];
      int depth[$];
      bit seen[int unsigned];
      int unsigned bucket;
      int unsigned way;
      int unsigned row;
      int unsigned other;
      int level;
      chn_entry_t entry;
      for (way = 0; way < NUM_WAYS; way++) begin
        row = row_of(table_index, way, key);
        if (bucket_has_free(table_index, way, row)) return 0;
        bucket = way * rows + row;
        if (!seen.exists(bucket)) begin
          seen[bucket] = 1'b1;
          frontier.push_back(bucket);
          depth.push_back(0);
        end
      end
      while (frontier.size() > 0) begin
        bucket = frontier.pop_front();
        level = depth.pop_front();
        way = bucket / rows;
        row = bucket % rows;
        for (int slot_index = 0; slot_index < SLOTS_PER_BUCKET; slot_index++) begin
          entry = slot[index(table_index, way, row, slot_index)];
          other = row_of(table_index, 1 - way, entry.key);
          if (bucket_has_free(table_index, 1 - way, other)) return level + 1;
          if (!seen.exists((1 - way) * rows + other)) begin
            seen[(1-way)*rows+other] = 1'b1;
            frontier.push_back((1 - way) * rows + other);
            depth.push_back(level + 1);
          end
        end
      end
      return -1;
    endfunction

    // slot of the table's rule for a masked key in a generation, -1 if none
    function int find_slot(int unsigned table_index, chn_key_t key, int unsigned gen);
      int unsigned slot_number;
      for (int way = 0; way < NUM_WAYS; way++) begin
        for (int slot_index = 0; slot_index < SLOTS_PER_BUCKET; slot_index++) begin
          slot_number = index(table_index, way, row_of(table_index, way, key), slot_index);
          if (slot[slot_number].valid[gen] && slot[slot_number].key == key) return slot_number;
        end
      end
      return -1;
    endfunction

    function int find_ovf(chn_desc_t d, chn_key_t value, int unsigned gen);
      for (int entry_index = 0; entry_index < ovf_entries; entry_index++) begin
        if (ovf[entry_index].valid[gen] && ovf[entry_index].desc == d
            && ovf[entry_index].value == value) begin
          return entry_index;
        end
      end
      return -1;
    endfunction

    function logic [MAX_OVERFLOW_ENTRIES-1:0] ovf_free_map();
      logic [MAX_OVERFLOW_ENTRIES-1:0] free;
      free = '0;
      for (int entry_index = 0; entry_index < ovf_entries; entry_index++) begin
        free[entry_index] = ovf[entry_index].valid == '0;
      end
      return free;
    endfunction

    function bit table_empty(int unsigned table_index);
      for (int way = 0; way < NUM_WAYS; way++) begin
        for (int row = 0; row < rows; row++) begin
          for (int slot_index = 0; slot_index < SLOTS_PER_BUCKET; slot_index++) begin
            if (slot[index(table_index, way, row, slot_index)].valid != '0) return 1'b0;
          end
        end
      end
      return 1'b1;
    endfunction

    // the slots holding a table key in one generation
    function void slots_of(int unsigned table_index, chn_key_t key, int unsigned gen,
                           ref int unsigned found[$]);
      int unsigned slot_number;
      found.delete();
      for (int way = 0; way < NUM_WAYS; way++) begin
        for (int slot_index = 0; slot_index < SLOTS_PER_BUCKET; slot_index++) begin
          slot_number = index(table_index, way, row_of(table_index, way, key), slot_index);
          if (slot[slot_number].valid[gen] && slot[slot_number].key == key) begin
            found.push_back(slot_number);
          end
        end
      end
    endfunction

  endclass

endpackage
