// Stashed I/O writes of the engine testbench

    static line_addr_t stash_line[int unsigned];

    static function line_addr_t alloc_line_of(int unsigned tracker);
      return stash_line[tracker];
    endfunction

    // A bridge write with a stash hint for agent target
    static task allocate_stash(int unsigned tracker, line_addr_t line, int unsigned target,
                               bit io_full, bit spec);
      alloc_valid = 1'b1;
      alloc_tracker = tracker_t'(tracker);
      alloc_req = '0;
      alloc_req.op = HOP_IO_WRITE;
      alloc_req.txn = txn_t'(tracker % IO_TXNS);
      alloc_req.io_full = io_full;
      alloc_req.line = line;
      alloc_req.stash = 1'b1;
      alloc_req.stash_target = agent_t'(target);
      alloc_active = 1'b1;
      spec_issued_valid = spec;
      spec_issued_tracker = tracker_t'(tracker);
      step();
      alloc_valid = 1'b0;
      alloc_active = 1'b0;
      spec_issued_valid = 1'b0;
    endtask

    static task lookup_stash(int unsigned tracker, logic hit, sf_dir_t dir, logic stash_way,
                             logic recover = 1'b0);
      lk_rsp_valid = 1'b1;
      lk_rsp = '0;
      lk_rsp.hid = hid_t'(tracker);
      lk_rsp.hit = hit;
      lk_rsp.way = way_t'(tracker % SF_WAYS);
      lk_rsp.dir = dir;
      lk_rsp.recover = recover;
      lk_rsp.stash_way = stash_way;
      step();
      lk_rsp_valid = 1'b0;
    endtask

    // The memory write of a stashed write carries the stash flag
    static task expect_stash_mem_write(int unsigned tracker, line_addr_t line, bit full,
                                       bit stash = 1'b1);
      expect_mem_write(tracker, line, MODIFY_IO, full);
      check(mem_writes.size() != 0 && mem_writes[0].write.stash == stash,
            $sformatf("memory write stash flag %0d, expected %0d",
                      mem_writes.size() != 0 ? mem_writes[0].write.stash : 1'bx, stash));
    endtask

    // The fill of an accepted stash: E to the target from the write-back entry
    // that took the merged line, and only once the line is there
    static task expect_stash_fill(int unsigned tracker, int unsigned target);
      comp_req_t seen;
      wait_for(SEEN_COMPS, 1, "stash fill");
      if (comps.size() == 0 || mw_done_entries.size() == 0) begin
        check(0, "stash fill or memory write done missing");
        return;
      end
      seen = comps[0].comp;
      check(comps.size() == 1, "more than one completion for a stash");
      check(seen.tracker == tracker_t'(tracker) && seen.kind == COMP_FILL &&
                seen.dst == agent_t'(target) && seen.state == ST_E && seen.txn == '0 &&
                seen.from_wb && seen.wb_entry == mw_done_entries[0] &&
                seen.line == alloc_line_of(tracker),
            $sformatf(
            "stash fill: kind %0d to %0d state %0d txn %0d from_wb %0d entry %0d (entry %0d expected)",
            seen.kind,
            seen.dst,
            seen.state,
            seen.txn,
            seen.from_wb,
            seen.wb_entry,
            mw_done_entries[0]
            ));
      check(comps[0].cycle > mw_done_cycles[0], "stash fill before the line was in the buffer");
      wait_sends();
      check(hid_is_done_ack(tracker_ack_name(tracker)),
            "stash fill not named by a done-ack entry at its start");
    endtask

    // The end of a declined stash, for the entry of the memory write
    static task expect_stash_end();
      for (int n = 0; n < 40 && stash_ends.size() == 0; n++) step();
      check(stash_ends.size() == 1, $sformatf("%0d stash ends", stash_ends.size()));
      if (stash_ends.size() == 0 || mw_done_entries.size() == 0) return;
      check(stash_ends[0].entry == mw_done_entries[0], "stash end for another write-back entry");
      check(stash_ends[0].cycle > mw_done_cycles[0], "stash end before the memory write was done");
    endtask

    static task expect_stash_counts(int unsigned accepts, int unsigned declines,
                                    int unsigned drops);
      check(stash_accepts == accepts && stash_declines == declines && stash_drops == drops,
            $sformatf("stash counts accepted %0d declined %0d dropped %0d, expected %0d %0d %0d",
                      stash_accepts, stash_declines, stash_drops, accepts, declines, drops));
    endtask

    // The snoop filter write of an accepted stash comes after the fill's last beat
    static task expect_write_after_fill(int unsigned tracker);
      if (fill_done_cycles.size() == 0) begin
        check(0, "stash fill never left");
        return;
      end
      foreach (writes[i]) begin
        if (writes[i].write.hid == hid_t'(tracker)) begin
          check(writes[i].cycle > fill_done_cycles[0], "stash entry written before fill_done");
        end
      end
    endtask

    static task start_stash(int unsigned tracker, int unsigned line, int unsigned target, bit io_full,
                            bit spec);
      stash_line[tracker] = make_line(line);
      allocate_stash(tracker, make_line(line), target, io_full, spec);
    endtask

    static task test_stash_accept_uncached();
      int unsigned decided;
      $display("test: stashed full write to an uncached line, stash snoop in cycle 6, accepted");
      clear_seen();
      start_stash(3, 200, 6, 1'b1, 1'b0);
      step();
      decided = cycle;
      lookup_stash(3, 1'b0, '0, 1'b1);
      wait_for(SEEN_SNOOPS, 1, "stash snoop");
      expect_snoop(0, SNP_STASH, 6, 3);
      check(snoops.size() != 0 && snoops[0].cycle == decided + 2,
            "stash snoop not two cycles after the lookup result");
      check(reads.size() == 0, "memory read for a full stashed write");
      expect_stash_mem_write(3, make_line(200), 1'b0);
      expect_io_done(3);
      step(4);
      check(comps.size() == 0, "stash fill before the accept");
      answer(3, RIN_STASH_ACCEPT, 6, ST_I);
      expect_stash_fill(3, 6);
      step();
      expect_stash_counts(1, 0, 0);
      done_ack(6);
      expect_finish(3, make_dir(1'b1, 6, '0));
      expect_write_after_fill(3);
      check(stash_ends.size() == 0, "stash end after an accept");
      check(snoops.size() == 1, "more than the stash snoop");
    endtask

    static task test_stash_decline_with_kill();
      $display("test: stashed write to a line with a sharer, stash snoop with the kill, declined");
      clear_seen();
      start_stash(4, 201, 2, 1'b1, 1'b0);
      lookup_stash(4, 1'b1, make_dir(1'b0, 0, agents('{5})), 1'b1);
      wait_for(SEEN_SNOOPS, 2, "kill and stash snoop");
      expect_snoop(0, SNP_KILL, 5, 4);
      expect_snoop(1, SNP_STASH, 2, 4);
      answer(4, RIN_SNOOP_ACK, 2, ST_I);
      step();
      expect_stash_counts(0, 1, 0);
      step(4);
      check(mem_writes.size() == 0, "memory write before the kill was answered");
      answer(4, RIN_SNOOP_ACK, 5, ST_S);
      expect_stash_mem_write(4, make_line(201), 1'b0);
      expect_io_done(4);
      expect_stash_end();
      check(comps.size() == 0, "stash fill after a decline");
      expect_finish(4, '0);
      check(release_cycles.size() != 0 && stash_ends.size() != 0 &&
                release_cycles[0] > stash_ends[0].cycle,
            "line released before the stash ended");
      expect_stash_counts(0, 1, 0);
    endtask

    static task test_stash_dropped();
      $display("test: stash that found no way is dropped and the write runs unstashed");
      clear_seen();
      start_stash(5, 202, 1, 1'b0, 1'b1);
      lookup_stash(5, 1'b0, '0, 1'b0);
      step(3);
      expect_stash_counts(0, 0, 1);
      expect_stash_mem_write(5, make_line(202), 1'b0, 1'b0);
      expect_io_done(5);
      check(snoops.size() == 0 && comps.size() == 0, "snoop or fill for a dropped stash");
      expect_finish(5, '0, END_NO_WAY);
      check(stash_ends.size() == 0, "stash end for a dropped stash");
      expect_stash_counts(0, 0, 1);
    endtask

    // The target's eviction crosses its invalidate, which only its own answer settles
    static task test_stash_after_target_answer();
      $display("test: stash to a listed sharer waits for its own kill answer, not its eviction");
      clear_seen();
      start_stash(6, 203, 2, 1'b1, 1'b0);
      lookup_stash(6, 1'b1, make_dir(1'b0, 0, agents('{2, 5})), 1'b1);
      wait_for(SEEN_SNOOPS, 2, "kills");
      expect_snoop(0, SNP_KILL, 2, 6);
      expect_snoop(1, SNP_KILL, 5, 6);
      evict(6, 2, 1'b0, ST_S);
      step(8);
      check(snoops.size() == 2, "stash snoop after the target's eviction alone");
      answer(6, RIN_SNOOP_ACK, 2, ST_I);
      wait_for(SEEN_SNOOPS, 3, "stash snoop");
      expect_snoop(2, SNP_STASH, 2, 6);
      answer(6, RIN_STASH_ACCEPT, 2, ST_I);
      step(8);
      check(comps.size() == 0 && mem_writes.size() == 0, "went on before every kill was answered");
      answer(6, RIN_SNOOP_ACK, 5, ST_S);
      expect_stash_mem_write(6, make_line(203), 1'b0);
      expect_io_done(6);
      expect_stash_fill(6, 2);
      done_ack(2);
      expect_finish(6, make_dir(1'b1, 2, '0));
      expect_stash_counts(1, 0, 0);
    endtask

    static task test_stash_partial_memory();
      int unsigned decided;
      $display("test: stashed partial write without owner merges the speculative read, all strobes");
      clear_seen();
      start_stash(7, 204, 3, 1'b0, 1'b1);
      lookup_stash(7, 1'b1, make_dir(1'b0, 0, agents('{4})), 1'b1);
      wait_for(SEEN_SNOOPS, 2, "kill and stash snoop");
      expect_snoop(0, SNP_KILL, 4, 7);
      expect_snoop(1, SNP_STASH, 3, 7);
      check(!rd_drop[7], "memory data dropped with no owner");
      answer(7, RIN_STASH_ACCEPT, 3, ST_I);
      answer(7, RIN_SNOOP_ACK, 4, ST_S);
      expect_stash_mem_write(7, make_line(204), 1'b1);
      check(reads.size() == 0, "second read although the speculative one was usable");
      check(mem_writes.size() != 0 && rd_done_cycles.size() != 0 &&
                mem_writes[0].cycle > rd_done_cycles[0],
            "slot copied to memory before the memory data landed");
      expect_io_done(7);
      expect_stash_fill(7, 3);
      done_ack(3);
      expect_finish(7, make_dir(1'b1, 3, '0));

      $display("test: stashed partial write to an uncached line reads memory at once, declined");
      clear_seen();
      start_stash(8, 205, 0, 1'b0, 1'b0);
      step();
      decided = cycle;
      lookup_stash(8, 1'b0, '0, 1'b1);
      wait_for(SEEN_SNOOPS, 1, "stash snoop");
      expect_snoop(0, SNP_STASH, 0, 8);
      check(snoops.size() != 0 && snoops[0].cycle == decided + 2, "stash snoop not in cycle 6");
      check(reads.size() != 0 && reads[0].cycle == decided + 1, "read not one cycle after the decision");
      answer(8, RIN_SNOOP_ACK, 0, ST_I);
      expect_stash_mem_write(8, make_line(205), 1'b1);
      check(mem_writes.size() != 0 && rd_done_cycles.size() != 0 &&
                mem_writes[0].cycle > rd_done_cycles[0],
            "slot copied to memory before the memory data landed");
      expect_io_done(8);
      expect_stash_end();
      expect_finish(8, '0);
      expect_stash_counts(0, 1, 0);
    endtask

    static task test_stash_partial_owner();
      $display("test: stashed partial write recalls the dirty owner, stash to another agent");
      clear_seen();
      start_stash(9, 206, 1, 1'b0, 1'b1);
      lookup_stash(9, 1'b1, make_dir(1'b1, 6, '0), 1'b1);
      wait_for(SEEN_SNOOPS, 2, "recall and stash snoop");
      expect_snoop(0, SNP_RECALL, 6, 9);
      expect_snoop(1, SNP_STASH, 1, 9);
      check(rd_drop[9], "speculative data not dropped under a recall");
      answer(9, RIN_STASH_ACCEPT, 1, ST_I);
      step(MEMORY_LATENCY);
      check(mem_writes.size() == 0, "memory write before the owner's data");
      send_snoop_data(9, 6, ST_M);
      expect_stash_mem_write(9, make_line(206), 1'b1);
      expect_io_done(9);
      expect_stash_fill(9, 1);
      done_ack(1);
      expect_finish(9, make_dir(1'b1, 1, '0));

      $display("test: stash to the dirty owner of a partial write goes after its recall answer");
      clear_seen();
      start_stash(10, 207, 6, 1'b0, 1'b1);
      lookup_stash(10, 1'b1, make_dir(1'b1, 6, '0), 1'b1);
      wait_for(SEEN_SNOOPS, 1, "recall");
      expect_snoop(0, SNP_RECALL, 6, 10);
      step(6);
      check(snoops.size() == 1, "stash snoop before the owner's recall answer");
      send_snoop_data(10, 6, ST_M);
      wait_for(SEEN_SNOOPS, 2, "stash snoop");
      expect_snoop(1, SNP_STASH, 6, 10);
      answer(10, RIN_STASH_ACCEPT, 6, ST_I);
      expect_stash_mem_write(10, make_line(207), 1'b1);
      expect_stash_fill(10, 6);
      done_ack(6);
      expect_finish(10, make_dir(1'b1, 6, '0));
      expect_stash_counts(1, 0, 0);
    endtask

    // The response goes one cycle after the merged line is in the buffer, while
    // the stash snoop still waits for a credit
    static task test_stash_early_answer();
      $display("test: stashed write responds before its stash snoop has a credit");
      clear_seen();
      credit_hold = 1'b1;
      step(PARTNER_CREDITS + 2);
      start_stash(11, 208, 5, 1'b1, 1'b0);
      lookup_stash(11, 1'b1, make_dir(1'b0, 0, agents('{1, 2, 3, 4})), 1'b1);
      wait_for(SEEN_SNOOPS, PARTNER_CREDITS, "kills");
      for (int a = 1; a <= 4; a++) begin
        expect_snoop(a - 1, SNP_KILL, a, 11);
        answer(11, RIN_SNOOP_ACK, a, ST_S);
      end
      expect_stash_mem_write(11, make_line(208), 1'b0);
      expect_io_done(11);
      step(10);
      check(snoops.size() == PARTNER_CREDITS && comps.size() == 0 && releases.size() == 0,
            "stash went on without a credit, or the line was let go");
      credit_hold = 1'b0;
      wait_for(SEEN_SNOOPS, PARTNER_CREDITS + 1, "stash snoop");
      expect_snoop(PARTNER_CREDITS, SNP_STASH, 5, 11);
      answer(11, RIN_STASH_ACCEPT, 5, ST_I);
      expect_stash_fill(11, 5);
      done_ack(5);
      expect_finish(11, make_dir(1'b1, 5, '0));
      expect_stash_counts(1, 0, 0);
    endtask

    static task test_stash_recover();
      $display("test: stashed write in a set with a retired way waits for the target's recover answer");
      clear_seen();
      start_stash(12, 209, 2, 1'b1, 1'b0);
      lookup_stash(12, 1'b0, '0, 1'b1, 1'b1);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) expect_snoop(a, SNP_RECOVER, a, 12);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a != 2) answer(12, RIN_SNOOP_ACK, a, ST_I);
      end
      step(6);
      check(snoops.size() == NUM_AGENTS, "stash snoop before the target's recover answer");
      answer(12, RIN_SNOOP_ACK, 2, ST_I);
      wait_for(SEEN_SNOOPS, NUM_AGENTS + 1, "stash snoop");
      expect_snoop(NUM_AGENTS, SNP_STASH, 2, 12);
      expect_stash_mem_write(12, make_line(209), 1'b0);
      expect_io_done(12);
      answer(12, RIN_SNOOP_ACK, 2, ST_I);
      expect_stash_end();
      expect_finish(12, '0);
      expect_stash_counts(0, 1, 0);
    endtask

    static task test_stash_errors();
      $display("test: stash accept that no stash snoop asked for");
      clear_seen();
      answer(9, RIN_STASH_ACCEPT, 4, ST_I);
      wait_for(SEEN_ERRORS, 1, "protocol error");
      check(errors.size() != 0 && errors[0].class_ == ERR_PROTOCOL &&
                errors[0].agent == agent_t'(4) && errors[0].line == '0,
            "stash accept to a free tracker not logged");
      errors.delete();

      $display("test: stash accept from a target that still owes its kill answer");
      clear_seen();
      start_stash(13, 210, 3, 1'b1, 1'b0);
      lookup_stash(13, 1'b1, make_dir(1'b0, 0, agents('{3})), 1'b1);
      wait_for(SEEN_SNOOPS, 1, "kill");
      expect_snoop(0, SNP_KILL, 3, 13);
      answer(13, RIN_STASH_ACCEPT, 3, ST_I);
      wait_for(SEEN_ERRORS, 1, "protocol error");
      check(errors.size() != 0 && errors[0].class_ == ERR_PROTOCOL &&
                errors[0].agent == agent_t'(3) && errors[0].line == make_line(210),
            "early stash accept not logged with its agent and line");
      errors.delete();
      step(6);
      check(snoops.size() == 1 && mem_writes.size() == 0,
            "early stash accept taken as the kill answer");
      answer(13, RIN_SNOOP_ACK, 3, ST_S);
      wait_for(SEEN_SNOOPS, 2, "stash snoop");
      expect_snoop(1, SNP_STASH, 3, 13);
      answer(13, RIN_SNOOP_ACK, 3, ST_I);
      expect_stash_mem_write(13, make_line(210), 1'b0);
      expect_stash_end();
      expect_finish(13, '0);
      expect_stash_counts(0, 1, 0);

      $display("test: stash accept to an unstashed I/O write");
      clear_seen();
      allocate(14, HOP_IO_WRITE, 0, make_line(211), 1'b0, 1'b1);
      lookup(14, 1'b1, make_dir(1'b1, 2, '0));
      wait_for(SEEN_SNOOPS, 1, "kill");
      answer(14, RIN_STASH_ACCEPT, 2, ST_I);
      wait_for(SEEN_ERRORS, 1, "protocol error");
      check(errors.size() != 0 && errors[0].agent == agent_t'(2), "stash accept not logged");
      errors.delete();
      answer(14, RIN_SNOOP_ACK, 2, ST_M);
      expect_mem_write(14, make_line(211), MODIFY_IO, 1'b0);
      expect_finish(14, '0);
      expect_stash_counts(0, 0, 0);
    endtask

    // Count mode exists only in the large build
    static task test_stash_count();
      $display("test: stash in count mode goes after the target's kill-all answer");
      clear_seen();
      start_stash(22, 212, 3, 1'b1, 1'b0);
      lookup_stash(22, 1'b1, make_count_dir(1'b0, 0, 5), 1'b1);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "kill-all broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) expect_snoop(a, SNP_KILL_ALL, a, 22);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a != 3) answer(22, RIN_SNOOP_ACK, a, a % 6 == 1 ? ST_S : ST_I);
      end
      step(6);
      check(snoops.size() == NUM_AGENTS, "stash snoop before the target's kill-all answer");
      answer(22, RIN_SNOOP_ACK, 3, ST_S);
      wait_for(SEEN_SNOOPS, NUM_AGENTS + 1, "stash snoop");
      expect_snoop(NUM_AGENTS, SNP_STASH, 3, 22);
      answer(22, RIN_STASH_ACCEPT, 3, ST_I);
      expect_stash_mem_write(22, make_line(212), 1'b0);
      expect_io_done(22);
      expect_stash_fill(22, 3);
      done_ack(3);
      expect_finish(22, make_dir(1'b1, 3, '0));
      expect_stash_counts(1, 0, 0);
    endtask

    // With the done-ack table full the fill names its tracker, which writes the
    // entry only after the target's done-ack
    static task test_stash_self_named();
      int unsigned fills;
      int unsigned stash;
      int found;
      $display("test: stash fill with the done-ack table full names its tracker");
      clear_seen();
      fills = NUM_DONE_ACKS;
      stash = fills;
      for (int t = 0; t < fills; t++) begin
        allocate(t, HOP_FETCH_SHARED, t % NUM_AGENTS, make_line(220 + t), 1'b0);
        lookup(t, 1'b0, '0);
      end
      wait_for(SEEN_COMPS, fills, "completions that take every entry");
      wait_sends();
      start_stash(stash, 240, 7, 1'b1, 1'b0);
      lookup_stash(stash, 1'b0, '0, 1'b1);
      wait_for(SEEN_SNOOPS, 1, "stash snoop");
      expect_snoop(0, SNP_STASH, 7, stash);
      answer(stash, RIN_STASH_ACCEPT, 7, ST_I);
      wait_for(SEEN_COMPS, fills + 1, "stash fill");
      wait_sends();
      if (comps.size() > fills) begin
        check(comps[fills].comp.tracker == tracker_t'(stash) && comps[fills].comp.from_wb &&
                  comps[fills].comp.dst == agent_t'(7) && comps[fills].comp.state == ST_E &&
                  comps[fills].comp.ack_hid == hid_t'(stash),
              "stash fill with the table full did not name its tracker");
      end
      step(20);
      check(writes_of(hid_t'(stash), 1'b1) == 0 && !(hid_t'(stash) inside {releases}),
            "self-named stash wrote or released before its done-ack");
      answer(stash, RIN_DONE_ACK, 7, ST_I);
      for (int n = 0; n < 40 && !(hid_t'(stash) inside {releases}); n++) step();
      check(hid_t'(stash) inside {releases}, "self-named stash did not release its line");
      found = -1;
      foreach (writes[i]) if (writes[i].write.hid == hid_t'(stash) && writes[i].write.write) found = i;
      check(found >= 0 && !writes[found].write.handoff &&
                dir_decode(writes[found].write.dir) == dir_decode(make_dir(1'b1, 7, '0)),
            "self-named stash entry not written with the target as owner");
      for (int t = 0; t < fills; t++) answer(comps[t].comp.ack_hid, RIN_DONE_ACK, comps[t].comp.dst, ST_I);
      wait_for(SEEN_RELEASES, fills + 1, "every release", 600);
      step(MEMORY_LATENCY + 4);
      check(trk_free == '1, "trackers busy after the table drained");
      check(errors.size() == 0, "unexpected error event");
      expect_stash_counts(1, 0, 0);
    endtask

    // After its fill the target is the owner, and its eviction before the
    // hand-off is applied as any owner's is
    static task test_stash_target_evicts();
      $display("test: target evicts its stashed copy before the hand-off");
      clear_seen();
      start_stash(15, 241, 4, 1'b1, 1'b0);
      lookup_stash(15, 1'b0, '0, 1'b1);
      wait_for(SEEN_SNOOPS, 1, "stash snoop");
      answer(15, RIN_STASH_ACCEPT, 4, ST_I);
      expect_stash_fill(15, 4);
      wr_ready = 1'b0;
      while (fill_done_cycles.size() == 0) step();
      step(2);
      evict(15, 4, 1'b0, ST_E);
      wr_ready = 1'b1;
      done_ack(4);
      expect_finish(15, '0);
      expect_stash_counts(1, 0, 0);
    endtask

    // Two declined stashes that ask to end in the same cycle. The stash end
    // port is a plain round robin, so after tracker 0's own end the pointer
    // is past it and tracker 5 goes first.
    static task test_stash_end_order();
      int unsigned entry_first;
      int unsigned entry_second;
      $display("test: stash ends asked in one cycle go in round-robin order");
      clear_seen();
      start_stash(0, 250, 1, 1'b1, 1'b0);
      lookup_stash(0, 1'b0, '0, 1'b1);
      wait_for(SEEN_SNOOPS, 1, "stash snoop");
      expect_snoop(0, SNP_STASH, 1, 0);
      answer(0, RIN_SNOOP_ACK, 1, ST_I);
      expect_stash_mem_write(0, make_line(250), 1'b0);
      expect_stash_end();
      expect_finish(0, '0);

      // Tracker 0 waits in its stash phase for the answer, and tracker 5 has
      // its decline and waits for its memory write
      clear_seen();
      start_stash(0, 251, 1, 1'b1, 1'b0);
      lookup_stash(0, 1'b0, '0, 1'b1);
      wait_for(SEEN_SNOOPS, 1, "stash snoop");
      expect_stash_mem_write(0, make_line(251), 1'b0);
      expect_io_done(0);
      mw_ready = 1'b0;
      start_stash(5, 252, 2, 1'b1, 1'b0);
      lookup_stash(5, 1'b0, '0, 1'b1);
      wait_for(SEEN_SNOOPS, 2, "second stash snoop");
      expect_snoop(1, SNP_STASH, 2, 5);
      answer(5, RIN_SNOOP_ACK, 2, ST_I);
      step(2);
      mw_ready = 1'b1;

      // Tracker 0's decline in the cycle of tracker 5's mw_done
      for (int n = 0; n < 40 && !(mw_done_valid && mw_done_tracker == tracker_t'(5)); n++) step();
      check(mw_done_valid && mw_done_tracker == tracker_t'(5),
            "memory write of tracker 5 not done");
      answer(0, RIN_SNOOP_ACK, 1, ST_I);
      for (int n = 0; n < 40 && stash_ends.size() < 2; n++) step();
      check(stash_ends.size() == 2 && mw_done_entries.size() == 2,
            $sformatf("%0d stash ends after two declines", stash_ends.size()));
      if (stash_ends.size() == 2 && mw_done_entries.size() == 2) begin
        entry_first  = mw_done_entries[0];
        entry_second = mw_done_entries[1];
        check(stash_ends[1].cycle == stash_ends[0].cycle + 1, "stash ends not asked in one cycle");
        check(stash_ends[0].entry == entry_second && stash_ends[1].entry == entry_first,
              $sformatf("stash ends for entries %0d then %0d, expected %0d (tracker 5) then %0d",
                        stash_ends[0].entry, stash_ends[1].entry, entry_second, entry_first));
      end
      wait_for(SEEN_RELEASES, 2, "both releases");
      step(MEMORY_LATENCY + 4);
      check(trk_free[0] && trk_free[5], "trackers not free after their stash ends");
      check(errors.size() == 0, "unexpected error event");
      expect_stash_counts(0, 2, 0);
    endtask
