// Atomic and I/O transactions of the engine testbench

    static function agent_vec_t agents(int unsigned list[$]);
      agent_vec_t vec;
      vec = '0;
      foreach (list[i]) vec[list[i]] = 1'b1;
      return vec;
    endfunction

    // The single memory write of a tracker, with its merge fields
    static task expect_mem_write(int unsigned tracker, line_addr_t line, line_modify_e modify,
                                 bit full);
      mem_wr_t seen;
      wait_for(SEEN_MEM_WRITES, 1, "memory write");
      if (mem_writes.size() == 0) return;
      seen = mem_writes[0].write;
      check(mem_writes.size() == 1, "more than one memory write");
      check(seen.tracker == tracker_t'(tracker) && seen.line == line,
            $sformatf("memory write of tracker %0d line %h", seen.tracker, seen.line));
      check(seen.modify == modify, $sformatf("memory write modify %0d, expected %0d", seen.modify,
                                             modify));
      check(seen.strobe == (full ? '1 : '0), $sformatf("memory write strobe %h", seen.strobe));
      if (modify == MODIFY_IO) begin
        check(seen.txn == txn_t'(tracker % IO_TXNS), "I/O merge names another bridge transaction");
      end
    endtask

    // The snoop filter write, hand-off or release of a line whose data goes to
    // memory comes only once the line is in the write-back buffer
    static task expect_line_moves_after_write();
      int unsigned done;
      if (mw_done_cycles.size() == 0) begin
        check(0, "no memory write done");
        return;
      end
      done = mw_done_cycles[0];
      foreach (writes[i]) check(writes[i].cycle > done, "snoop filter write before the memory write");
      foreach (handoffs[i]) check(handoffs[i].cycle > done, "hand-off before the memory write");
      foreach (release_cycles[i]) check(release_cycles[i] > done, "release before the memory write");
    endtask

    static task expect_io_done(int unsigned tracker);
      wait_for(SEEN_MEM_WRITES, 1, "memory write");
      for (int n = 0; n < 40 && io_dones.size() == 0; n++) step();
      check(io_dones.size() == 1, $sformatf("%0d I/O write responses", io_dones.size()));
      if (io_dones.size() == 0 || mw_done_cycles.size() == 0) return;
      check(io_dones[0].txn == txn_t'(tracker % IO_TXNS), "I/O response for another transaction");
      check(io_dones[0].cycle > mw_done_cycles[0], "I/O response before the line reached the buffer");
    endtask

    static task lookup_recover(int unsigned tracker, logic hit);
      lk_rsp_valid = 1'b1;
      lk_rsp = '0;
      lk_rsp.hid = hid_t'(tracker);
      lk_rsp.hit = hit;
      lk_rsp.way = way_t'(tracker % SF_WAYS);
      lk_rsp.dir.kind = hit ? DIR_SHARED_ALL : DIR_INVALID;
      lk_rsp.recover = 1'b1;
      step();
      lk_rsp_valid = 1'b0;
    endtask

    // Atomics
    static task test_atomic_other_owner();
      $display("test: atomic to a line held in M by another agent");
      clear_seen();
      allocate(5, HOP_ATOMIC, 2, make_line(160), 1'b1);
      lookup(5, 1'b1, make_dir(1'b1, 6, '0));
      wait_for(SEEN_SNOOPS, 1, "recall");
      expect_snoop(0, SNP_RECALL, 6, 5);
      check(rd_drop[5], "speculative data not dropped under a recall");
      step(MEMORY_LATENCY);
      check(comps.size() == 0 && mem_writes.size() == 0, "atomic went on before the owner's data");
      send_snoop_data(5, 6, ST_M);
      expect_comp(5, COMP_ATOMIC_OLD, 2, ST_I);
      wait_sends();
      check(hid_is_done_ack(tracker_ack_name(5)), "atomic-old did not name a done-ack entry");
      expect_mem_write(5, make_line(160), MODIFY_ATOMIC, 1'b1);
      done_ack(2);
      expect_finish(5, '0);
      expect_line_moves_after_write();
    endtask

    static task test_atomic_owner_requester();
      $display("test: atomic from the owner, its own copy and the sharers recalled");
      clear_seen();
      allocate(6, HOP_ATOMIC, 3, make_line(161), 1'b1);
      lookup(6, 1'b1, make_dir(1'b1, 3, agents('{1, 6})));
      wait_for(SEEN_SNOOPS, 3, "kills and recall");
      expect_snoop(0, SNP_KILL, 1, 6);
      expect_snoop(1, SNP_KILL, 6, 6);
      expect_snoop(2, SNP_RECALL, 3, 6);
      answer(6, RIN_SNOOP_ACK, 1, ST_S);
      send_snoop_data(6, 3, ST_M);
      step(MEMORY_LATENCY);
      check(comps.size() == 0 && mem_writes.size() == 0, "atomic went on before every kill");
      answer(6, RIN_SNOOP_ACK, 6, ST_S);
      expect_comp(6, COMP_ATOMIC_OLD, 3, ST_I);
      expect_mem_write(6, make_line(161), MODIFY_ATOMIC, 1'b1);
      done_ack(3);
      expect_finish(6, '0);
      expect_line_moves_after_write();
    endtask

    static task test_atomic_sharers();
      $display("test: atomic with the requester among the sharers, data from memory");
      clear_seen();
      allocate(7, HOP_ATOMIC, 4, make_line(162), 1'b1);
      lookup(7, 1'b1, make_dir(1'b0, 0, agents('{4, 7})));
      wait_for(SEEN_SNOOPS, 2, "kills");
      expect_snoop(0, SNP_KILL, 4, 7);
      expect_snoop(1, SNP_KILL, 7, 7);
      check(!rd_drop[7], "memory data dropped with no owner");
      answer(7, RIN_SNOOP_ACK, 7, ST_S);
      answer(7, RIN_SNOOP_ACK, 4, ST_S);
      expect_comp(7, COMP_ATOMIC_OLD, 4, ST_I);
      check(reads.size() == 0, "second read although the speculative one was usable");
      expect_mem_write(7, make_line(162), MODIFY_ATOMIC, 1'b1);
      check(mem_writes.size() != 0 && rd_done_cycles.size() != 0 &&
                mem_writes[0].cycle > rd_done_cycles[0],
            "slot copied to memory before the memory data landed");
      done_ack(4);
      expect_finish(7, '0);
    endtask

    static task test_atomic_uncached();
      int unsigned decided;
      $display("test: atomic to an uncached line takes no way and frees through a done-ack entry");
      clear_seen();
      allocate(8, HOP_ATOMIC, 5, make_line(163), 1'b0);
      step();
      decided = cycle;
      lookup(8, 1'b0, '0);
      wait_for(SEEN_READS, 1, "memory read");
      check(reads.size() != 0 && reads[0].cycle == decided + 1, "read not one cycle after the decision");
      expect_comp(8, COMP_ATOMIC_OLD, 5, ST_I);
      check(comps.size() != 0 && comps[0].cycle < decided + MEMORY_LATENCY,
            "atomic-old not cut through ahead of the memory data");
      expect_mem_write(8, make_line(163), MODIFY_ATOMIC, 1'b1);
      wait_for(SEEN_HANDOFFS, 1, "hand-off");
      step(4);
      check(releases.size() == 0, "line released before the done-ack");
      done_ack(5);
      expect_finish(8, '0, END_NO_WAY);
      expect_line_moves_after_write();
    endtask

    // I/O reads
    static task test_io_read_owner();
      $display("test: I/O read takes a copy from the owner and leaves the entry as it was");
      clear_seen();
      fill_hold = 1'b1;
      allocate(9, HOP_IO_READ, 0, make_line(170), 1'b0);
      lookup(9, 1'b1, make_dir(1'b1, 6, agents('{1})));
      wait_for(SEEN_SNOOPS, 1, "copy");
      expect_snoop(0, SNP_COPY, 6, 9);
      step(6);
      check(snoops.size() == 1, "sharers snooped by an I/O read");
      send_snoop_data(9, 6, ST_M);
      expect_comp(9, COMP_IO_READ, 0, ST_I);
      check(comps.size() != 0 && comps[0].comp.txn == txn_t'(9 % IO_TXNS) &&
                comps[0].comp.ack_hid == hid_t'(9),
            "I/O read completion with the wrong transaction or a done-ack name");
      check(reads.size() == 0 && mem_writes.size() == 0, "memory used although the owner sent data");
      step(10);
      check(releases.size() == 0 && !trk_free[9], "line let go before the router read the line out");
      fill_hold = 1'b0;
      expect_finish(9, make_dir(1'b1, 6, agents('{1})), END_GIVE_BACK);
      check(handoffs.size() == 0, "hand-off of an I/O read");
    endtask

    static task test_io_read_memory();
      int unsigned decided;
      $display("test: I/O read with no owner reads memory and snoops nobody");
      clear_seen();
      allocate(10, HOP_IO_READ, 0, make_line(171), 1'b0);
      step();
      decided = cycle;
      lookup(10, 1'b1, make_dir(1'b0, 0, agents('{2, 3})));
      wait_for(SEEN_READS, 1, "memory read");
      check(reads.size() != 0 && reads[0].cycle == decided + 1, "read not one cycle after the decision");
      expect_comp(10, COMP_IO_READ, 0, ST_I);
      check(snoops.size() == 0, "snoop for an I/O read without owner");
      expect_finish(10, make_dir(1'b0, 0, agents('{2, 3})), END_GIVE_BACK);

      $display("test: sharer drop during an I/O read rewrites the way given back");
      clear_seen();
      wr_ready = 1'b0;
      allocate(12, HOP_IO_READ, 0, make_line(173), 1'b0);
      lookup(12, 1'b1, make_dir(1'b0, 0, agents('{2, 3})));
      expect_comp(12, COMP_IO_READ, 0, ST_I);
      while (!wr_valid) step();
      check(!wr.write, "unchanged entry written instead of given back");
      evict(12, 3, 1'b0, ST_S);
      wr_ready = 1'b1;
      expect_finish(12, make_dir(1'b0, 0, agents('{2})));
    endtask

    static task test_io_read_owner_dropped();
      $display("test: owner drops while it owes an I/O read its copy, memory supplies the data");
      clear_seen();
      allocate(11, HOP_IO_READ, 0, make_line(172), 1'b0);
      lookup(11, 1'b1, make_dir(1'b1, 5, agents('{1})));
      wait_for(SEEN_SNOOPS, 1, "copy");
      expect_snoop(0, SNP_COPY, 5, 11);
      evict(11, 5, 1'b0, ST_E);
      step(3);
      answer(11, RIN_SNOOP_ACK, 5, ST_I);
      wait_for(SEEN_READS, 1, "memory read after the empty answer");
      expect_comp(11, COMP_IO_READ, 0, ST_I);
      expect_finish(11, make_dir(1'b0, 0, agents('{1})));
    endtask

    static task test_io_read_holds_line();
      $display("test: I/O read keeps its line until the bridge has the data");
      clear_seen();
      fill_hold = 1'b1;
      allocate(9, HOP_IO_READ, 0, make_line(178), 1'b0);
      lookup(9, 1'b1, make_dir(1'b0, 0, agents('{2})));
      expect_comp(9, COMP_IO_READ, 0, ST_I);
      step(MEMORY_LATENCY + 10);
      check(releases.size() == 0 && writes.size() == 0 && !trk_free[9],
            "line let go while the read data is still in the slot");
      fill_hold = 1'b0;
      expect_finish(9, make_dir(1'b0, 0, agents('{2})), END_GIVE_BACK);
    endtask

    // I/O writes
    static task test_io_write_partial_owner();
      $display("test: partial I/O write recalls the owner, kills the sharers, agent 0 included");
      clear_seen();
      allocate(13, HOP_IO_WRITE, 0, make_line(174), 1'b0);
      lookup(13, 1'b1, make_dir(1'b1, 4, agents('{0, 5})));
      wait_for(SEEN_SNOOPS, 3, "kills and recall");
      expect_snoop(0, SNP_KILL, 0, 13);
      expect_snoop(1, SNP_KILL, 5, 13);
      expect_snoop(2, SNP_RECALL, 4, 13);
      answer(13, RIN_SNOOP_ACK, 0, ST_S);
      send_snoop_data(13, 4, ST_M);
      step(6);
      check(mem_writes.size() == 0, "memory write before every kill was answered");
      answer(13, RIN_SNOOP_ACK, 5, ST_S);
      expect_mem_write(13, make_line(174), MODIFY_IO, 1'b1);
      expect_io_done(13);
      check(comps.size() == 0 && reads.size() == 0, "completion or memory read for an I/O write");
      expect_finish(13, '0);
      check(handoffs.size() == 0, "hand-off of an I/O write");
      expect_line_moves_after_write();
    endtask

    static task test_io_write_full_owner();
      $display("test: full I/O write kills owner agent 0 and writes only the bridge's bytes");
      clear_seen();
      allocate(14, HOP_IO_WRITE, 0, make_line(175), 1'b0, 1'b1);
      lookup(14, 1'b1, make_dir(1'b1, 0, '0));
      wait_for(SEEN_SNOOPS, 1, "kill");
      expect_snoop(0, SNP_KILL, 0, 14);
      step(4);
      check(mem_writes.size() == 0, "memory write before the owner answered");
      answer(14, RIN_SNOOP_ACK, 0, ST_M);
      expect_mem_write(14, make_line(175), MODIFY_IO, 1'b0);
      expect_io_done(14);
      expect_finish(14, '0);
    endtask

    static task test_io_write_no_owner();
      $display("test: partial I/O write with sharers only");
      clear_seen();
      allocate(15, HOP_IO_WRITE, 0, make_line(176), 1'b0);
      lookup(15, 1'b1, make_dir(1'b0, 0, agents('{0, 3})));
      wait_for(SEEN_SNOOPS, 2, "kills");
      expect_snoop(0, SNP_KILL, 0, 15);
      expect_snoop(1, SNP_KILL, 3, 15);
      answer(15, RIN_SNOOP_ACK, 3, ST_S);
      answer(15, RIN_SNOOP_ACK, 0, ST_S);
      expect_mem_write(15, make_line(176), MODIFY_IO, 1'b0);
      expect_io_done(15);
      expect_finish(15, '0);

      $display("test: I/O write to an uncached line takes no way");
      clear_seen();
      allocate(0, HOP_IO_WRITE, 0, make_line(177), 1'b0);
      lookup(0, 1'b0, '0);
      expect_mem_write(0, make_line(177), MODIFY_IO, 1'b0);
      expect_io_done(0);
      check(snoops.size() == 0, "snoop for an uncached line");
      expect_finish(0, '0, END_NO_WAY);
    endtask

    // Recovery
    static task test_recover_atomic();
      $display("test: atomic on a shared-by-all line, recovered owner data is the source");
      clear_seen();
      allocate(3, HOP_ATOMIC, 2, make_line(180), 1'b1);
      lookup_recover(3, 1'b1);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) expect_snoop(a, SNP_RECOVER, a, 3);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a == 5) send_snoop_data(3, a, ST_M);
        else answer(3, RIN_SNOOP_ACK, a, a == 2 ? ST_S : ST_I);
      end
      expect_comp(3, COMP_ATOMIC_OLD, 2, ST_I);
      expect_mem_write(3, make_line(180), MODIFY_ATOMIC, 1'b1);
      done_ack(2);
      expect_finish(3, '0);
      expect_line_moves_after_write();

      $display("test: atomic missing in a set with a retired way, no owner data");
      clear_seen();
      allocate(4, HOP_ATOMIC, 1, make_line(181), 1'b0);
      lookup_recover(4, 1'b0);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) answer(4, RIN_SNOOP_ACK, a, ST_I);
      wait_for(SEEN_READS, 1, "memory read once no owner answered with data");
      expect_comp(4, COMP_ATOMIC_OLD, 1, ST_I);
      expect_mem_write(4, make_line(181), MODIFY_ATOMIC, 1'b1);
      done_ack(1);
      expect_finish(4, '0, END_NO_WAY);
    endtask

    static task test_recover_io_read();
      $display("test: I/O read on a shared-by-all line writes the recovered dirty data");
      clear_seen();
      allocate(5, HOP_IO_READ, 0, make_line(182), 1'b0);
      lookup_recover(5, 1'b1);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a == 3) send_snoop_data(5, a, ST_O);
        else answer(5, RIN_SNOOP_ACK, a, ST_I);
      end
      expect_comp(5, COMP_IO_READ, 0, ST_I);
      expect_mem_write(5, make_line(182), MODIFY_NONE, 1'b1);
      expect_finish(5, '0);
      expect_line_moves_after_write();

      $display("test: I/O read missing in a set with a retired way");
      clear_seen();
      allocate(6, HOP_IO_READ, 0, make_line(183), 1'b0);
      lookup_recover(6, 1'b0);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) answer(6, RIN_SNOOP_ACK, a, ST_I);
      wait_for(SEEN_READS, 1, "memory read");
      expect_comp(6, COMP_IO_READ, 0, ST_I);
      check(mem_writes.size() == 0, "memory write with no dirty data");
      expect_finish(6, '0, END_NO_WAY);
    endtask

    static task test_recover_io_write();
      $display("test: partial I/O write missing in a set with a retired way merges the owner data");
      clear_seen();
      allocate(7, HOP_IO_WRITE, 0, make_line(184), 1'b0);
      lookup_recover(7, 1'b0);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a == 1) send_snoop_data(7, a, ST_E);
        else answer(7, RIN_SNOOP_ACK, a, ST_I);
      end
      expect_mem_write(7, make_line(184), MODIFY_IO, 1'b1);
      expect_io_done(7);
      expect_finish(7, '0, END_NO_WAY);

      $display("test: full I/O write on a shared-by-all line");
      clear_seen();
      allocate(8, HOP_IO_WRITE, 0, make_line(185), 1'b0, 1'b1);
      lookup_recover(8, 1'b1);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) answer(8, RIN_SNOOP_ACK, a, a == 6 ? ST_S : ST_I);
      expect_mem_write(8, make_line(185), MODIFY_IO, 1'b0);
      expect_io_done(8);
      expect_finish(8, '0);
    endtask

    // Protocol errors around atomics and I/O
    static task test_io_errors();
      $display("test: done-ack to an I/O read and a drop from an unlisted agent during an atomic");
      clear_seen();
      allocate(6, HOP_IO_READ, 0, make_line(186), 1'b0);
      lookup(6, 1'b1, make_dir(1'b1, 3, '0));
      wait_for(SEEN_SNOOPS, 1, "copy");
      answer(6, RIN_DONE_ACK, 2, ST_I);
      wait_for(SEEN_ERRORS, 1, "protocol error");
      check(errors.size() != 0 && errors[0].class_ == ERR_PROTOCOL && errors[0].agent == agent_t'(2) &&
                errors[0].line == make_line(186) && errors[0].set == line_index(make_line(186)) &&
                errors[0].way == '0,
            "done-ack to an I/O read not logged with its agent and line");
      errors.delete();
      send_snoop_data(6, 3, ST_E);
      expect_comp(6, COMP_IO_READ, 0, ST_I);
      expect_finish(6, make_dir(1'b1, 3, '0), END_GIVE_BACK);

      clear_seen();
      allocate(7, HOP_ATOMIC, 1, make_line(187), 1'b1);
      lookup(7, 1'b1, make_dir(1'b0, 0, agents('{4})));
      wait_for(SEEN_SNOOPS, 1, "kill");
      evict(7, 5, 1'b0, ST_S);
      wait_for(SEEN_ERRORS, 1, "protocol error");
      check(errors.size() != 0 && errors[0].agent == agent_t'(5) && errors[0].line == make_line(187),
            "drop from an unlisted agent not logged with its agent and line");
      errors.delete();
      answer(7, RIN_SNOOP_ACK, 4, ST_S);
      expect_comp(7, COMP_ATOMIC_OLD, 1, ST_I);
      expect_mem_write(7, make_line(187), MODIFY_ATOMIC, 1'b1);
      done_ack(1);
      expect_finish(7, '0);

      clear_seen();
      answer(9, RIN_FWD_DONE, 4, ST_I);
      wait_for(SEEN_ERRORS, 1, "protocol error");
      check(errors.size() != 0 && errors[0].agent == agent_t'(4) && errors[0].line == '0,
            "answer to a free tracker not logged with an unknown line");
      errors.delete();
    endtask

    // Count mode exists only in the large build
    static task test_atomic_count();
      int unsigned holders[$];
      int unsigned answered;
      $display("test: atomic in count mode, kill-all to every agent but the owner");
      clear_seen();
      holders = '{2, 4, 7, 9, 11, 12};
      allocate(20, HOP_ATOMIC, 2, make_line(190), 1'b1);
      lookup(20, 1'b1, make_count_dir(1'b1, 10, holders.size()));
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "kill-all broadcast and recall", 600);
      for (int a = 0; a < NUM_AGENTS - 1; a++) begin
        expect_snoop(a, SNP_KILL_ALL, a < 10 ? a : a + 1, 20);
      end
      expect_snoop(NUM_AGENTS - 1, SNP_RECALL, 10, 20);
      send_snoop_data(20, 10, ST_O);
      answered = 0;
      foreach (holders[h]) begin
        step(2);
        check(comps.size() == 0, $sformatf("atomic-old after %0d of %0d holders", answered,
                                           holders.size()));
        answer(20, RIN_SNOOP_ACK, holders[h], ST_S);
        answered++;
      end
      expect_comp(20, COMP_ATOMIC_OLD, 2, ST_I);
      step(4);
      check(mem_writes.size() == 0, "memory write before every broadcast answer");
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a != 10 && !(a inside {holders})) answer(20, RIN_SNOOP_ACK, a, ST_I);
      end
      expect_mem_write(20, make_line(190), MODIFY_ATOMIC, 1'b1);
      done_ack(2);
      expect_finish(20, '0);
    endtask

    static task test_io_write_count();
      $display("test: I/O write in count mode, kill-all reaches agent 0");
      clear_seen();
      allocate(21, HOP_IO_WRITE, 0, make_line(191), 1'b0);
      lookup(21, 1'b1, make_count_dir(1'b0, 0, 5));
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "kill-all broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) expect_snoop(a, SNP_KILL_ALL, a, 21);
      for (int a = 0; a < NUM_AGENTS; a++) answer(21, RIN_SNOOP_ACK, a, a % 6 == 1 ? ST_S : ST_I);
      expect_mem_write(21, make_line(191), MODIFY_IO, 1'b0);
      expect_io_done(21);
      expect_finish(21, '0);
    endtask
