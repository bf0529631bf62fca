package chn_eng_tests_pkg;

  import chn_acl_pkg::*;
  import chn_eng_model_pkg::*;
  import chn_eng_tb_pkg::*;

  class chn_eng_tests;
    chn_eng_env env;
    int unsigned num_tables;
    int unsigned rows;
    int unsigned ovf_entries;
    int unsigned random_commands = 4000;
    int passed;
    int failed;

    function new(virtual chn_eng_tb_if vif, int unsigned num_tables, int unsigned rows,
                 int unsigned ovf_entries);
      this.num_tables = num_tables;
      this.rows = rows;
      this.ovf_entries = ovf_entries;
      env = new(vif, num_tables, rows, ovf_entries);
    endfunction

    // ---------------------------------------------------------------------------
    // STIMULUS HELPERS
    // ---------------------------------------------------------------------------
    function chn_desc_t random_desc();
      chn_desc_t d;
      d.src_addr_len = 8'($urandom_range(ADDR_W, 0));
      d.dst_addr_len = 8'($urandom_range(ADDR_W, 0));
      d.src_l4_len   = 5'($urandom_range(L4_W, 0));
      d.dst_l4_len   = 5'($urandom_range(L4_W, 0));
      d.protocol_len = 4'($urandom_range(PROTO_W, 0));
      d.family_len   = 2'($urandom_range(FAMILY_W, 0));
      d.in_port_len  = 4'($urandom_range(IN_PORT_W, 0));
      return d;
    endfunction

    // addresses /24 and /16, full ports, protocol and family, no in_port
    function chn_desc_t narrow_desc();
      chn_desc_t d;
      d = '0;
      d.src_addr_len = 8'd24;
      d.dst_addr_len = 8'd16;
      d.dst_l4_len = 5'(L4_W);
      d.protocol_len = 4'(PROTO_W);
      d.family_len = 2'(FAMILY_W);
      return d;
    endfunction

    // one field out of its range
    function chn_desc_t illegal_desc(int unsigned field);
      chn_desc_t d;
      d = random_desc();
      case (field % 7)
        0: d.src_addr_len = 8'($urandom_range(255, ADDR_W + 1));
        1: d.dst_addr_len = 8'($urandom_range(255, ADDR_W + 1));
        2: d.src_l4_len = 5'($urandom_range(31, L4_W + 1));
        3: d.dst_l4_len = 5'($urandom_range(31, L4_W + 1));
        4: d.protocol_len = 4'($urandom_range(15, PROTO_W + 1));
        5: d.family_len = 2'd3;
        default: d.in_port_len = 4'($urandom_range(15, IN_PORT_W + 1));
      endcase
      return d;
    endfunction

    // a key whose bits outside the mask differ from the given key
    function chn_key_t other_unmasked(chn_key_t key, chn_desc_t d);
      chn_key_t mask;
      chn_key_t other;
      mask  = env.model.mask_of(d);
      other = random_key();
      return (key & mask) | (other & ~mask);
    endfunction

    function logic [PRIO_W-1:0] random_prio();
      return PRIO_W'($urandom);
    endfunction

    function logic [RULE_W-1:0] random_rule();
      return RULE_W'($urandom);
    endfunction

    function chn_eng_cmd_rec insert(int unsigned table_index, chn_key_t key);
      return env.issue(OP_TABLE_INSERT, table_index, '0, random_prio(), random_rule(), key);
    endfunction

    function chn_eng_cmd_rec insert_rule(int unsigned table_index, chn_key_t key,
                                         logic [PRIO_W-1:0] prio, logic [RULE_W-1:0] rule);
      return env.issue(OP_TABLE_INSERT, table_index, '0, prio, rule, key);
    endfunction

    function chn_eng_cmd_rec delete(int unsigned table_index, chn_key_t key);
      return env.issue(OP_TABLE_DELETE, table_index, '0, '0, '0, key);
    endfunction

    function chn_eng_cmd_rec ovf_insert(chn_desc_t d, chn_key_t key);
      return env.issue(OP_OVF_INSERT, 0, d, random_prio(), random_rule(), key);
    endfunction

    function chn_eng_cmd_rec ovf_delete(chn_desc_t d, chn_key_t key);
      return env.issue(OP_OVF_DELETE, 0, d, '0, '0, key);
    endfunction

    function chn_eng_cmd_rec set_tuple(int unsigned table_index, chn_desc_t d);
      return env.issue(OP_SET_TUPLE, table_index, d, '0, '0, random_key());
    endfunction

    function chn_eng_cmd_rec commit();
      return env.issue(OP_COMMIT, 0, '0, '0, '0, '0);
    endfunction

    // the test's own expectation, on top of the reference checks
    task expect_status(chn_eng_cmd_rec rec, chn_status_e code, string what);
      env.wait_done(rec);
      if (!env.aborted && rec.sts.code != code) begin
        env.error($sformatf(
                  "%s: %s gave %s, the test expects %s",
                  what,
                  env.describe(
                      rec
                  ),
                  code_name(
                      rec.sts.code
                  ),
                  code_name(
                      code
                  )
                  ));
      end
    endtask

    // SPILLED or FULL, whichever the overflow allows (the reference decides)
    task expect_refused(chn_eng_cmd_rec rec, string what);
      env.wait_done(rec);
      if (!env.aborted && rec.sts.code != STS_SPILLED && rec.sts.code != STS_FULL) begin
        env.error($sformatf(
                  "%s: %s gave %s, the test expects SPILLED or FULL",
                  what,
                  env.describe(
                      rec
                  ),
                  code_name(
                      rec.sts.code
                  )
                  ));
      end
    endtask

    task setup_tables(int unsigned count);
      chn_eng_cmd_rec rec;
      for (int table_index = 0; table_index < count; table_index++) begin
        env.wait_room();
        rec = set_tuple(table_index, random_desc());
      end
      env.wait_idle();
    endtask

    // ---------------------------------------------------------------------------
    // DIRECTED TESTS
    // ---------------------------------------------------------------------------
    task test_insert();
      chn_eng_cmd_rec rec;
      chn_key_t keys[$];
      int unsigned table_index;
      for (table_index = 0; table_index < num_tables; table_index++) begin
        env.wait_room();
        expect_status(set_tuple(table_index, random_desc()), STS_OK, "set tuple on an empty table");
      end
      for (int index = 0; index < 3 * num_tables; index++) begin
        env.wait_room();
        keys.push_back(random_key());
        rec = insert(index % num_tables, keys[index]);
      end
      env.wait_idle();
      expect_status(commit(), STS_OK, "commit");
      for (int index = 0; index < 3 * num_tables; index += 2) begin
        env.wait_room();
        rec = delete(index % num_tables, keys[index]);
      end
      expect_status(commit(), STS_OK, "commit");
    endtask

    task test_duplicate();
      chn_desc_t narrow;
      chn_desc_t broad;
      chn_key_t  key;
      chn_key_t  spilled;
      chn_key_t  covered;
      narrow = narrow_desc();
      broad = '0;
      broad.src_addr_len = 8'd8;
      expect_status(set_tuple(0, narrow), STS_OK, "set tuple");
      expect_status(set_tuple(1, narrow), STS_OK, "set tuple");
      key = random_key();
      expect_status(insert(0, key), STS_OK, "first insert");
      expect_status(insert(0, other_unmasked(key, narrow)), STS_DUPLICATE,
                    "insert differing only outside the mask");
      expect_status(insert(1, key), STS_OK, "same key in another table");
      expect_status(commit(), STS_OK, "commit");
      expect_status(insert(0, key), STS_DUPLICATE, "insert of a committed key");

      spilled = random_key();
      expect_status(ovf_insert(narrow, spilled), STS_OK, "overflow rule with the table descriptor");
      expect_status(insert(0, spilled), STS_DUPLICATE, "table insert of a key in the overflow");
      expect_status(ovf_insert(narrow, other_unmasked(spilled, narrow)), STS_DUPLICATE,
                    "overflow insert of the same descriptor and value");

      covered = random_key();
      expect_status(ovf_insert(broad, covered), STS_OK, "broad overflow rule");
      covered = other_unmasked(covered, broad);
      expect_status(insert(0, covered), STS_OK, "key only covered by a broader rule");
      expect_status(ovf_insert(broad, other_unmasked(covered, broad)), STS_DUPLICATE,
                    "broad rule again");
      expect_status(commit(), STS_OK, "commit");
      expect_status(insert(0, other_unmasked(covered, narrow)), STS_DUPLICATE, "after commit");

      // every key masks to zero, which free slots also hold after reset
      expect_status(set_tuple(3, '0), STS_OK, "empty descriptor");
      expect_status(insert(3, random_key()), STS_OK, "first rule of an empty descriptor");
      expect_status(insert(3, random_key()), STS_DUPLICATE, "second rule of an empty descriptor");
      expect_status(delete(3, random_key()), STS_OK, "delete of the only rule");
      expect_status(delete(3, random_key()), STS_ABSENT, "nothing left");
      expect_status(commit(), STS_OK, "commit");
    endtask

    task test_delete();
      chn_eng_cmd_rec first;
      chn_desc_t narrow;
      chn_key_t keys[4];
      narrow = narrow_desc();
      expect_status(set_tuple(0, narrow), STS_OK, "set tuple");
      foreach (keys[index]) keys[index] = random_key();
      first = insert(0, keys[0]);
      expect_status(first, STS_OK, "insert");
      for (int index = 1; index < 4; index++)
        expect_status(insert(0, keys[index]), STS_OK, "insert");
      expect_status(delete(0, keys[0]), STS_OK, "delete of a pending rule");
      expect_status(delete(0, keys[0]), STS_ABSENT, "second delete");
      expect_status(delete(0, random_key()), STS_ABSENT, "delete of a key never inserted");
      expect_status(delete(1, keys[1]), STS_ABSENT, "delete from another table");
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(0, other_unmasked(keys[1], narrow)), STS_OK,
                    "delete differing only outside the mask");
      expect_status(delete(0, keys[1]), STS_ABSENT, "delete after delete");
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(0, keys[1]), STS_ABSENT, "delete of a committed delete");
      expect_status(insert(0, keys[0]), STS_OK, "insert after a committed delete");
      if (num_tables < MAX_TABLES) begin
        expect_status(delete(num_tables, keys[2]), STS_INVALID, "delete from a table out of range");
        expect_status(insert(num_tables, keys[2]), STS_INVALID, "insert into a table out of range");
        expect_status(insert(MAX_TABLES - 1, keys[2]), STS_INVALID, "insert into table 15");
      end
      expect_status(commit(), STS_OK, "commit");
    endtask

    // A table delete never removes an overflow rule that only covers the key.
    task test_covered();
      chn_desc_t narrow;
      chn_desc_t broad;
      chn_key_t  covering;
      chn_key_t  key;
      chn_key_t  both;
      narrow = narrow_desc();
      broad = '0;
      broad.src_addr_len = 8'd8;
      expect_status(set_tuple(2 % num_tables, narrow), STS_OK, "set tuple");
      covering = random_key();
      expect_status(ovf_insert(broad, covering), STS_OK, "broad overflow rule");
      expect_status(commit(), STS_OK, "commit");
      key = other_unmasked(covering, broad);
      expect_status(delete(2 % num_tables, key), STS_ABSENT,
                    "delete of a key only covered by a rule");
      expect_status(commit(), STS_OK, "commit");
      if (!env.committed.has(
              env.model.ovf_identity(broad, covering & env.model.mask_of(broad))
          )) begin
        env.error("the covering overflow rule left the committed list");
      end
      expect_status(delete(2 % num_tables, key), STS_ABSENT, "delete again after the commit");

      // an overflow rule with the table's descriptor is removed when the table lacks the key
      key = random_key();
      expect_status(ovf_insert(narrow, key), STS_OK, "overflow rule with the table descriptor");
      expect_status(delete(2 % num_tables, key), STS_OK, "delete finds the overflow rule");
      expect_status(delete(2 % num_tables, key), STS_ABSENT, "second delete");

      // a deleted overflow rule still in the active generation is no duplicate
      key = random_key();
      expect_status(ovf_insert(narrow, key), STS_OK, "overflow rule with the table descriptor");
      expect_status(commit(), STS_OK, "commit");
      expect_status(ovf_delete(narrow, key), STS_OK, "overflow delete");
      expect_status(delete(2 % num_tables, key), STS_ABSENT, "only the active generation holds it");
      expect_status(insert(2 % num_tables, key), STS_OK, "insert after the overflow delete");
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(2 % num_tables, key), STS_OK, "delete the table rule");

      // table rule first, then the overflow rule
      both = random_key();
      expect_status(insert(2 % num_tables, both), STS_OK, "table rule");
      expect_status(ovf_insert(narrow, both), STS_OK, "overflow rule with the same value");
      expect_status(delete(2 % num_tables, both), STS_OK, "delete takes the table rule");
      expect_status(delete(2 % num_tables, both), STS_OK, "delete takes the overflow rule");
      expect_status(delete(2 % num_tables, both), STS_ABSENT, "nothing left");
      expect_status(commit(), STS_OK, "commit");
    endtask

    task test_overflow();
      chn_desc_t descs[$];
      chn_key_t keys[$];
      chn_key_t extra;
      chn_eng_cmd_rec rec;
      for (int index = 0; index < ovf_entries; index++) begin
        descs.push_back(random_desc());
        keys.push_back(random_key());
        env.wait_room();
        rec = ovf_insert(descs[index], keys[index]);
      end
      expect_status(commit(), STS_OK, "commit");
      extra = random_key();
      expect_status(ovf_insert(descs[0], extra), STS_FULL, "overflow full");
      expect_status(ovf_insert(descs[1], keys[1]), STS_DUPLICATE, "duplicate with the array full");
      expect_status(ovf_delete(descs[0], keys[0]), STS_OK, "overflow delete");
      expect_status(ovf_delete(descs[0], keys[0]), STS_ABSENT, "second overflow delete");
      expect_status(ovf_insert(descs[0], extra), STS_FULL, "entry not free before the commit");
      expect_status(ovf_insert(descs[0], keys[0]), STS_FULL, "re-insert before the commit");
      expect_status(set_tuple(0, narrow_desc()), STS_OK, "set tuple");
      expect_status(insert(0, random_key()), STS_OK, "table insert with the overflow full");
      expect_status(commit(), STS_OK, "commit");
      expect_status(ovf_insert(descs[0], extra), STS_OK, "entry free after the commit");
      expect_status(ovf_insert(illegal_desc(0), extra), STS_INVALID, "illegal descriptor");
      expect_status(ovf_delete(illegal_desc(4), extra), STS_INVALID, "illegal descriptor");
      expect_status(ovf_delete(random_desc(), random_key()), STS_ABSENT, "absent overflow rule");
      for (int index = 1; index < ovf_entries; index++) begin
        env.wait_room();
        rec = ovf_delete(descs[index], keys[index]);
      end
      env.wait_idle();
      expect_status(commit(), STS_OK, "commit");
      expect_status(commit(), STS_OK, "second commit");
    endtask

    task test_set_tuple();
      chn_key_t  key;
      chn_desc_t narrow;
      narrow = narrow_desc();
      expect_status(set_tuple(0, random_desc()), STS_OK, "set tuple");
      expect_status(set_tuple(0, narrow), STS_OK, "set tuple again on the empty table");
      key = random_key();
      expect_status(insert(0, key), STS_OK, "insert");
      expect_status(set_tuple(0, random_desc()), STS_INVALID, "pending rule in the table");
      expect_status(delete(0, key), STS_OK, "delete before any commit");
      expect_status(set_tuple(0, narrow), STS_OK, "table empty again");
      expect_status(insert(0, key), STS_OK, "insert");
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(0, key), STS_OK, "delete");
      expect_status(set_tuple(0, random_desc()), STS_INVALID, "committed rule still in the table");
      expect_status(commit(), STS_OK, "commit");
      expect_status(set_tuple(0, random_desc()), STS_OK, "table empty after the commit");
      for (int field = 0; field < 7; field++) begin
        expect_status(set_tuple(1 % num_tables, illegal_desc(field)), STS_INVALID,
                      "illegal descriptor");
      end
      if (num_tables < MAX_TABLES) begin
        expect_status(set_tuple(num_tables, random_desc()), STS_INVALID, "table out of range");
      end
      for (int opcode = 0; opcode < 16; opcode++) begin
        if (!(opcode inside {[OP_TABLE_INSERT : OP_COMMIT]})) begin
          expect_status(env.issue(
                        4'(opcode), 0, random_desc(), random_prio(), random_rule(), random_key()),
                        STS_INVALID, "unknown opcode");
        end
      end
      expect_status(insert(0, key), STS_OK, "insert with the new descriptor");
      expect_status(commit(), STS_OK, "commit");
    endtask

    task test_commit();
      chn_eng_cmd_rec rec;
      chn_key_t keys[$];
      setup_tables(num_tables);
      for (int index = 0; index < 4 * num_tables; index++) begin
        env.wait_room();
        keys.push_back(random_key());
        rec = insert($urandom_range(num_tables - 1), keys[index]);
      end
      expect_status(commit(), STS_OK, "commit of many dirty rows");
      for (int index = 0; index < 3; index++) rec = commit();
      expect_status(rec, STS_OK, "back-to-back commits");
      for (int index = 0; index < 12; index++) begin
        rec = insert($urandom_range(num_tables - 1), random_key());
        expect_status(commit(), STS_OK, "commit after every insert");
      end
      env.sts_stall = 80;
      for (int index = 0; index < 8; index++) begin
        env.wait_room();
        rec = delete($urandom_range(num_tables - 1), keys[index]);
      end
      rec = commit();
      rec = commit();
      expect_status(rec, STS_OK, "commits with the status FIFO mostly full");
      env.sts_stall = 20;
      for (int index = 0; index < keys.size(); index++) begin
        env.wait_room();
        rec = delete(index % num_tables, keys[index]);
        rec = delete($urandom_range(num_tables - 1), keys[index]);
      end
      expect_status(commit(), STS_OK, "final commit");
    endtask

    task test_reinsert();
      chn_eng_cmd_rec first;
      chn_eng_cmd_rec again;
      chn_desc_t narrow;
      chn_key_t key;
      narrow = narrow_desc();
      expect_status(set_tuple(0, narrow), STS_OK, "set tuple");
      key   = random_key();
      first = insert_rule(0, key, 16'd100, 14'd1);
      expect_status(first, STS_OK, "insert");
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(0, key), STS_OK, "delete");
      again = insert_rule(0, other_unmasked(key, narrow), 16'd200, 14'd2);
      expect_status(again, STS_OK, "re-insert before the commit");
      if (again.sts.code == STS_OK && again.sts == first.sts) begin
        // only possible if the committed copy was overwritten
        env.error("re-insert reported the slot the committed rule still holds");
      end
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(0, key), STS_OK, "delete the re-inserted rule");
      expect_status(insert_rule(0, key, 16'd300, 14'd3), STS_OK, "insert again");
      expect_status(delete(0, key), STS_OK, "delete the uncommitted rule");
      expect_status(insert_rule(0, key, 16'd400, 14'd4), STS_OK, "and once more");
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(0, key), STS_OK, "delete");
      expect_status(commit(), STS_OK, "commit");

      expect_status(ovf_insert(narrow, key), STS_OK, "overflow rule");
      expect_status(commit(), STS_OK, "commit");
      expect_status(ovf_delete(narrow, key), STS_OK, "overflow delete");
      expect_status(ovf_insert(narrow, key), STS_OK, "overflow re-insert before the commit");
      expect_status(commit(), STS_OK, "commit");
      expect_status(ovf_delete(narrow, key), STS_OK, "overflow delete");
      expect_status(commit(), STS_OK, "commit");
    endtask

    // Fill a few hot rows so that inserts need cuckoo paths.
    task fill_hot(int unsigned table_index, int unsigned count, ref chn_eng_cmd_rec recs[$],
                  ref chn_key_t keys[$]);
      for (int index = 0; index < count; index++) begin
        env.wait_room();
        keys.push_back(random_key());
        recs.push_back(insert(table_index, keys[keys.size()-1]));
      end
      env.wait_idle();
    endtask

    function int kicked_inserts();
      int total;
      foreach (env.moves_count[moves]) if (moves > 0) total += env.moves_count[moves];
      return total;
    endfunction

    // a random key whose shortest cuckoo path in the table's current
    // contents has between shortest and longest moves
    function bit find_path_key(int unsigned table_index, int shortest, int longest,
                               output chn_key_t key);
      int length;
      for (int attempt = 0; attempt < 400; attempt++) begin
        key = random_key();
        length = env.model.path_length(table_index, env.model.masked(table_index, key));
        if (length >= shortest && length <= longest) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Inserts random keys one at a time until a key needing a path of the
    // given length exists, then returns it.
    task grow_until_path(int unsigned table_index, int shortest, int longest,
                         ref chn_eng_cmd_rec recs[$], ref chn_key_t keys[$], output bit found,
                         output chn_key_t key);
      chn_eng_cmd_rec rec;
      int refused;
      found = 1'b0;
      // stop once the region is saturated and inserts keep spilling
      for (int index = 0; index < 64 && refused < 4 && !env.aborted; index++) begin
        if (find_path_key(table_index, shortest, longest, key)) begin
          found = 1'b1;
          return;
        end
        keys.push_back(random_key());
        rec = insert(table_index, keys[keys.size()-1]);
        recs.push_back(rec);
        env.wait_done(rec);
        refused = (rec.sts.code != STS_OK && rec.path_length < 0) ? refused + 1 : 0;
      end
    endtask

    task test_kick();
      chn_eng_cmd_rec recs[$];
      chn_eng_cmd_rec rec;
      chn_key_t keys[$];
      chn_key_t key;
      bit found;
      int moved;
      int tried;
      int slot_number;
      env.model.set_hot_rows(0, 2);
      env.model.set_hot_rows(1 % num_tables, 4);
      expect_status(set_tuple(0, narrow_desc()), STS_OK, "set tuple");
      if (num_tables > 1) expect_status(set_tuple(1, random_desc()), STS_OK, "set tuple");

      // inserts whose buckets are full while a path exists
      for (int round = 0; round < 4 && !env.aborted; round++) begin
        grow_until_path(0, 1, KICK_BOUND_MAX, recs, keys, found, key);
        if (!found) break;
        tried++;
        keys.push_back(key);
        rec = insert(0, key);
        recs.push_back(rec);
        env.wait_done(rec);
      end
      if (tried == 0) env.error("the hot region never held a full bucket pair with a path");
      else if (kicked_inserts() == 0) begin
        env.error($sformatf("%0d inserts with a cuckoo path within the bound all spilled", tried));
      end
      fill_hot(0, 8, recs, keys);

      // delete rules that a later insert moved
      foreach (recs[index]) begin
        if (recs[index].sts.code != STS_OK || moved >= 3) continue;
        slot_number = env.model.find_slot(0, recs[index].key, !env.vif.eng_gen);
        if (slot_number >= 0 && slot_number != env.model.index(
                0, recs[index].sts.way, recs[index].sts.row, recs[index].sts.slot
            )) begin
          moved++;
          expect_status(delete(0, keys[index]), STS_OK, "delete of a moved rule");
        end
      end
      if (moved == 0 && kicked_inserts() > 0) env.error("no moved rule found to delete");
      expect_status(commit(), STS_OK, "commit");
      fill_hot(0, 6, recs, keys);
      expect_status(commit(), STS_OK, "commit");
      if (num_tables > 1) begin
        fill_hot(1, 44, recs, keys);
        expect_status(commit(), STS_OK, "commit");
      end
      foreach (recs[index]) begin
        env.wait_room();
        rec = delete(recs[index].cmd.table_id, keys[index]);
      end
      expect_status(commit(), STS_OK, "commit");
    endtask

    task test_kick_bound();
      chn_eng_cmd_rec recs[$];
      chn_eng_cmd_rec rec;
      chn_key_t keys[$];
      chn_key_t key;
      bit found;
      int bounded;
      int beyond;
      env.model.set_hot_rows(0, 2);
      env.model.set_hot_rows(1, 6);
      env.model.set_hot_rows(2, 3);
      setup_tables(3);

      // bound 0: a full bucket pair always spills, even with a path
      for (int round = 0; round < 3 && !env.aborted; round++) begin
        env.kick_bound = KICK_BOUND_MAX;
        grow_until_path(0, 1, KICK_BOUND_MAX, recs, keys, found, key);
        if (!found) break;
        env.kick_bound = 0;
        bounded++;
        rec = insert(0, key);
        expect_refused(rec, "bound 0 with both buckets full");
      end
      if (bounded == 0) env.error("table 0 never held a full bucket pair with a path");
      env.kick_bound = KICK_BOUND_MAX;
      expect_status(commit(), STS_OK, "commit");

      // bound 1: a path of two moves or more is beyond the bound, one move may be taken
      for (int round = 0; round < 3 && !env.aborted; round++) begin
        env.kick_bound = 0;
        grow_until_path(1, 2, KICK_BOUND_MAX, recs, keys, found, key);
        if (!found) break;
        beyond++;
        env.kick_bound = 1;
        rec = insert(1, key);
        expect_refused(rec, "shortest path longer than the bound");
        if (find_path_key(1, 1, 1, key)) begin
          rec = insert(1, key);
          env.wait_done(rec);
        end
      end
      if (beyond == 0)
        env.error("table 1 never held a key whose shortest path has two moves or more");
      env.kick_bound = KICK_BOUND_MAX;
      expect_status(commit(), STS_OK, "commit");

      // bound 2 and 3 on random growth, moves checked against the bound
      env.kick_bound = 2;
      fill_hot(2, 32, recs, keys);
      expect_status(commit(), STS_OK, "commit");
      env.kick_bound = 3;
      fill_hot(0, 4, recs, keys);
      expect_status(commit(), STS_OK, "commit");
    endtask

    function string probe_text(int unsigned bound, int probes, int reference);
      return $sformatf(
          "a spill at bound %0d took %0d probes, at bound %0d %0d",
          bound,
          probes,
          KICK_BOUND_MAX,
          reference
      );
    endfunction

    // A bound above KICK_BOUND_MAX acts as KICK_BOUND_MAX. Every key of the table maps to one
    // full bucket pair, so no path exists and each walk runs until its bound. A spill then takes
    // as many probes at any larger bound as at KICK_BOUND_MAX, and more than one bound below it.
    task test_kick_bound_clamp();
      int unsigned bounds[5] = '{KICK_BOUND_MAX - 1, KICK_BOUND_MAX, KICK_BOUND_MAX + 1, 200, 255};
      int probes[5];
      chn_eng_cmd_rec recs[$];
      chn_eng_cmd_rec rec;
      chn_key_t keys[$];
      env.model.set_hot_rows(0, 1);
      expect_status(set_tuple(0, narrow_desc()), STS_OK, "set tuple");
      fill_hot(0, SLOTS_PER_ROW, recs, keys);
      foreach (bounds[index]) begin
        env.kick_bound = bounds[index];
        rec = insert(0, random_key());
        expect_status(rec, STS_SPILLED, $sformatf("no path at bound %0d", bounds[index]));
        probes[index] = rec.probes;
      end
      env.kick_bound = KICK_BOUND_MAX;
      $display(
          "eng_tb: probes of a spill without a path at bounds %0d/%0d/%0d/%0d/%0d: %0d/%0d/%0d/%0d/%0d",
          bounds[0], bounds[1], bounds[2], bounds[3], bounds[4], probes[0], probes[1], probes[2],
          probes[3], probes[4]);
      if (probes[0] >= probes[1]) env.error(probe_text(bounds[0], probes[0], probes[1]));
      for (int index = 2; index < 5; index++) begin
        if (probes[index] != probes[1])
          env.error(probe_text(bounds[index], probes[index], probes[1]));
      end
      expect_status(commit(), STS_OK, "commit");
    endtask

    task test_spill_full();
      chn_eng_cmd_rec recs[$];
      chn_eng_cmd_rec rec;
      chn_key_t keys[$];
      chn_key_t spilled[$];
      env.model.set_hot_rows(0, 1);
      expect_status(set_tuple(0, narrow_desc()), STS_OK, "set tuple");
      if (num_tables > 1) expect_status(set_tuple(1, random_desc()), STS_OK, "set tuple");
      for (int index = 0; index < ovf_entries - 2; index++) begin
        env.wait_room();
        rec = ovf_insert(random_desc(), random_key());
      end
      fill_hot(0, 8, recs, keys);
      expect_status(commit(), STS_OK, "commit");
      for (int index = 0; index < 2; index++) begin
        spilled.push_back(random_key());
        expect_status(insert(0, spilled[index]), STS_SPILLED, "both buckets full, no path");
      end
      expect_status(insert(0, random_key()), STS_FULL, "no path and the overflow full");
      expect_status(ovf_insert(random_desc(), random_key()), STS_FULL, "overflow insert when full");
      if (num_tables > 1)
        expect_status(insert(1, random_key()), STS_OK, "free table with the overflow full");
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(0, spilled[0]), STS_OK, "table delete of a spilled rule");
      expect_status(insert(0, random_key()), STS_FULL, "overflow entry not free before the commit");
      expect_status(commit(), STS_OK, "commit");
      spilled.push_back(random_key());
      expect_status(insert(0, spilled[2]), STS_SPILLED, "spill into the freed entry");
      expect_status(delete(0, keys[0]), STS_OK, "table delete");
      expect_status(insert(0, random_key()), STS_FULL, "slot not free before the commit");
      expect_status(commit(), STS_OK, "commit");
      expect_status(insert(0, random_key()), STS_OK, "slot free after the commit");
      expect_status(insert(0, spilled[1]), STS_DUPLICATE, "spilled rule is a duplicate");
      expect_status(ovf_delete(narrow_desc(), spilled[1]), STS_OK,
                    "overflow delete of a spilled rule");
      expect_status(commit(), STS_OK, "commit");
    endtask

    // A table whose table rules are all gone still owns its spilled rule, so
    // set tuple is refused until that rule has left both generations.
    task test_spilled_tuple();
      chn_eng_cmd_rec recs[$];
      chn_key_t keys[$];
      chn_key_t spilled;
      env.model.set_hot_rows(0, 1);
      expect_status(set_tuple(0, narrow_desc()), STS_OK, "set tuple");
      fill_hot(0, 8, recs, keys);
      spilled = random_key();
      expect_status(insert(0, spilled), STS_SPILLED, "both buckets full, no path");
      expect_status(commit(), STS_OK, "commit");
      foreach (keys[index]) begin
        expect_status(delete(0, keys[index]), STS_OK, "delete of a table rule");
      end
      expect_status(commit(), STS_OK, "commit");
      expect_status(set_tuple(0, random_desc()), STS_INVALID, "spilled rule left");
      expect_status(delete(0, spilled), STS_OK, "table delete of the spilled rule");
      expect_status(set_tuple(0, random_desc()), STS_INVALID, "spilled rule still committed");
      expect_status(commit(), STS_OK, "commit");
      expect_status(set_tuple(0, narrow_desc()), STS_OK, "nothing left of the table");
    endtask

    // A rule inserted and deleted before any commit frees its slot at once,
    // with either generation active.
    task test_pending_delete();
      chn_key_t key;
      for (int round = 0; round < 2; round++) begin
        expect_status(set_tuple(0, narrow_desc()), STS_OK, "set tuple on the empty table");
        key = random_key();
        expect_status(insert(0, key), STS_OK, "insert");
        expect_status(delete(0, key), STS_OK, "delete before any commit");
        expect_status(set_tuple(0, narrow_desc()), STS_OK, "slot free at once");
        expect_status(commit(), STS_OK, "commit");
      end
    endtask

    // A reset in mid-operation empties the tables, so every occupancy word
    // starts again from zero and set tuple finds the table empty.
    task test_reset_occupancy();
      chn_key_t keys[$];
      for (int index = 0; index < 3; index++) keys.push_back(random_key());
      expect_status(set_tuple(0, narrow_desc()), STS_OK, "set tuple");
      foreach (keys[index]) expect_status(insert(0, keys[index]), STS_OK, "insert");
      expect_status(commit(), STS_OK, "commit");
      expect_status(delete(0, keys[0]), STS_OK, "delete");
      expect_status(insert(0, random_key()), STS_OK, "insert");
      env.wait_idle();
      env.reset(env.test_name, env.seed + 1, 0);
      expect_status(set_tuple(0, narrow_desc()), STS_OK, "set tuple after the reset");
      foreach (keys[index]) expect_status(insert(0, keys[index]), STS_OK, "insert after the reset");
      expect_status(delete(0, keys[1]), STS_OK, "delete after the reset");
      expect_status(commit(), STS_OK, "commit after the reset");
    endtask

    task test_init();
      chn_eng_cmd_rec rec;
      // queued while the tables initialize
      rec = set_tuple(0, narrow_desc());
      rec = insert(0, random_key());
      rec = insert(0, random_key());
      rec = commit();
      expect_status(rec, STS_OK, "commands pushed during initialization");
      expect_status(delete(0, random_key()), STS_ABSENT, "delete");
    endtask

    task test_traffic();
      chn_eng_cmd_rec recs[$];
      chn_key_t keys[$];
      env.header_load = 100;
      env.kick_bound = 8;
      env.watchdog_limit = 400000;
      env.model.set_hot_rows(1 % num_tables, 1);
      setup_tables(2);
      fill_hot(0, 6, recs, keys);
      expect_status(delete(0, keys[0]), STS_OK, "delete under full traffic");
      expect_status(commit(), STS_OK, "commit under full traffic");
      fill_hot(1 % num_tables, 9, recs, keys);
      expect_status(commit(), STS_OK, "commit under full traffic");
    endtask

    // ---------------------------------------------------------------------------
    // RANDOM TEST
    // ---------------------------------------------------------------------------
    function int unsigned pick_bound();
      int unsigned bounds[6] = '{0, 1, 2, 4, 16, 128};
      return bounds[$urandom_range(5)];
    endfunction

    task test_random();
      chn_key_t pool[MAX_TABLES][$];
      chn_desc_t ovf_descs[$];
      int unsigned hot;
      int unsigned table_index;
      int unsigned choice;
      int unsigned commit_period;
      chn_eng_cmd_rec rec;
      chn_key_t key;
      chn_eng_rule_t pending_ovf[$];
      chn_eng_rule_t ovf_pick;

      env.header_load = $urandom_range(70);
      env.sts_stall = $urandom_range(40);
      env.cmd_gap = $urandom_range(30);
      env.kick_bound = pick_bound();
      commit_period = $urandom_range(60, 15);
      for (table_index = 0; table_index < num_tables; table_index++) begin
        case ($urandom_range(
            3
        ))
          0: hot = 1;
          1: hot = $urandom_range(4, 2);
          2: hot = rows / 16;
          default: hot = rows / 8;
        endcase
        env.model.set_hot_rows(table_index, hot);
        for (int index = 0; index < hot * 10 && index < 400; index++) begin
          pool[table_index].push_back(random_key());
        end
      end
      setup_tables(num_tables);
      for (table_index = 0; table_index < num_tables; table_index++) begin
        ovf_descs.push_back(env.model.desc[table_index]);
      end
      for (int index = 0; index < 4; index++) ovf_descs.push_back(random_desc());
      $display("eng_tb: random load %0d stall %0d gap %0d bound %0d commit period %0d",
               env.header_load, env.sts_stall, env.cmd_gap, env.kick_bound, commit_period);

      for (int count = 0; count < random_commands && !env.aborted; count++) begin
        env.wait_room();
        table_index = $urandom_range(num_tables - 1);
        key = pool[table_index][$urandom_range(pool[table_index].size()-1)];
        choice = $urandom_range(99);
        if (count % commit_period == commit_period - 1) begin
          rec = commit();
        end else if (choice < 50) begin
          rec = insert(table_index, key);
        end else if (choice < 72) begin
          rec = delete(table_index, key);
        end else if (choice < 80) begin
          rec = ovf_insert(ovf_descs[$urandom_range(ovf_descs.size()-1)], key);
        end else if (choice < 87) begin
          pending_ovf.delete();
          foreach (env.pending.rules[id]) begin
            if (env.pending.rules[id].is_ovf) pending_ovf.push_back(env.pending.rules[id]);
          end
          if (pending_ovf.size() > 0 && $urandom_range(3) != 0) begin
            ovf_pick = pending_ovf[$urandom_range(pending_ovf.size()-1)];
            rec = ovf_delete(ovf_pick.desc, other_unmasked(ovf_pick.value, ovf_pick.desc));
          end else begin
            rec = ovf_delete(ovf_descs[$urandom_range(ovf_descs.size()-1)], key);
          end
        end else if (choice < 89) begin
          rec = set_tuple(
              $urandom_range(
                  MAX_TABLES - 1
              ),
              $urandom_range(
                  3
              ) == 0 ? illegal_desc(
                  $urandom) : random_desc()
          );
        end else if (choice < 92) begin
          case ($urandom_range(
              2
          ))
            0: rec = env.issue(4'($urandom_range(15, 7)), 0, '0, '0, '0, key);
            1: rec = ovf_insert(illegal_desc($urandom), key);
            default: rec = insert($urandom_range(MAX_TABLES - 1, 0), key);
          endcase
        end else if (choice < 94) begin
          env.wait_idle();
          env.kick_bound = pick_bound();
        end else if (choice < 96) begin
          rec = commit();
        end else begin
          rec = delete($urandom_range(MAX_TABLES - 1, 0), key);
        end
      end
      env.wait_idle();
      rec = commit();
      env.wait_idle();
    endtask

    // ---------------------------------------------------------------------------
    // RUNNER
    // ---------------------------------------------------------------------------
    task run_one(string name, int unsigned seed);
      int unsigned test_seed;
      int unsigned init_extra;
      test_seed = seed;
      foreach (name[index]) test_seed = test_seed * 31 + name[index];
      init_extra = (name == "init") ? 200 : 0;
      env.reset(name, test_seed, init_extra);
      case (name)
        "insert":           test_insert();
        "duplicate":        test_duplicate();
        "delete":           test_delete();
        "covered":          test_covered();
        "overflow":         test_overflow();
        "set_tuple":        test_set_tuple();
        "commit":           test_commit();
        "reinsert":         test_reinsert();
        "kick":             test_kick();
        "kick_bound":       test_kick_bound();
        "kick_bound_clamp": test_kick_bound_clamp();
        "spill_full":       test_spill_full();
        "spilled_tuple":    test_spilled_tuple();
        "pending_delete":   test_pending_delete();
        "reset_occupancy":  test_reset_occupancy();
        "init":             test_init();
        "traffic":          test_traffic();
        "random":           test_random();
        default:            env.error($sformatf("unknown test %s", name));
      endcase
      env.wait_idle();
      env.wait_cycles(40);
      env.final_check();
      if (env.errors == 0) begin
        passed++;
        $display("eng_tb: PASS %s seed %0d cycles %0d:%s", name, seed, env.cycle, env.stats());
      end else begin
        failed++;
        $display("eng_tb: FAIL %s seed %0d with %0d errors:%s", name, seed, env.errors,
                 env.stats());
      end
    endtask

    task run(string name, int unsigned seed);
      string names[$] = '{
          "insert",
          "duplicate",
          "delete",
          "covered",
          "overflow",
          "set_tuple",
          "commit",
          "reinsert",
          "kick",
          "kick_bound",
          "kick_bound_clamp",
          "spill_full",
          "spilled_tuple",
          "pending_delete",
          "reset_occupancy",
          "init",
          "traffic",
          "random"
      };
      fork
        env.run();
      join_none
      if (name == "all") begin
        foreach (names[index]) run_one(names[index], seed);
      end else begin
        run_one(name, seed);
      end
    endtask

  endclass

endpackage
