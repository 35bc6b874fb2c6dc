// Bank queue room under relookups of one hot set, on a freshly reset pipeline

  class RoomCases;

    // Limits of the checks. A waiting victim read enters after its bank pops
    // one operation, which a bank of same-set lookups does every other cycle.
    static int victim_entry_limit = 64;
    static int storm_cycles = 1000;
    // The lane lookups of the ready check come every other cycle, the slice's
    // request rate, and go to two banks, so their own operations never fill a
    // queue
    static int lane_low_limit = 0;

    static int holders[$];
    static int parkers[$];

    // On a reset pipeline, every way of the hot set held for good by a tracker
    // that missed into it. With keep_one set, way 0 is first written with an
    // owner and left unheld, so that the next miss gets it as a victim.
    static task hold_set(int set, bit keep_one);
      int first;
      reset_model();
      reset_dut();
      wait_init();
      holders.delete();
      first = 0;
      hold_forever = 1'b1;
      if (keep_one) begin
        int filler;
        dir_live_t live;
        filler = free_tracker();
        lane_lookup(filler, set * POOL_TAGS, 1'b1);
        wait_for(filler, H_HOLD, 100, "filling lookup did not finish");
        live = '0;
        live.kind = DIR_EXACT;
        live.owner_valid = 1'b1;
        live.owner = agent_t'(1);
        queue_write(filler, 1'b1, set * POOL_TAGS, home_way[filler], dir_encode(live), 1'b0);
        while (state[filler] != H_IDLE) run_cycles(1);
        first = 1;
      end
      for (int w = first; w < SF_WAYS; w++) begin
        int hid;
        hid = free_tracker();
        lane_lookup(hid, set * POOL_TAGS + w, 1'b1);
        holders.push_back(hid);
        run_cycles(1);
      end
      foreach (holders[i]) wait_for(holders[i], H_HOLD, 200, "holding lookup did not finish");
      foreach (holders[i]) home_timer[holders[i]] = 1 << 30;
      hold_forever = 1'b0;
    endtask

    // Lookups of further lines of the set, each of which parks
    static task park_lookups(int set, int first_tag, int count);
      parkers.delete();
      for (int i = 0; i < count; i++) begin
        int hid;
        int line;
        hid = free_tracker();
        line = set * POOL_TAGS + first_tag + i;
        line_holder[line] = hid;
        start_lookup(hid, line, 1'b1);
        parkers.push_back(hid);
        run_cycles(1);
      end
      foreach (parkers[i]) wait_for(parkers[i], H_PARKED, 200, "lookup in a held set did not park");
    endtask

    // The holders end, the parked lookups get ways or victims, and all drains
    static task finish();
      wake_storm = 1'b0;
      vic_hold = 1'b0;
      foreach (holders[i]) begin
        if (state[holders[i]] == H_HOLD) home_timer[holders[i]] = 0;
      end
      drain();
    endtask

    // A slot's victim read waits in the pipe's input register while parked
    // lookups of its set relook without a break. The read must still enter
    // its bank queue. With lane_pct above zero, part of the relookups go
    // through the lane as well.
    static task victim_read_under_relookups(int lane_pct);
      int set;
      int requester;
      int slot;
      int waited;
      int saved_lane;
      int saved_stall;
      int saved_hold;
      int saved_victim_evict;
      set = 0;
      saved_lane = knob_lane_pct;
      saved_stall = knob_stall_pct;
      saved_hold = knob_hold_max;
      saved_victim_evict = knob_victim_evict_pct;
      knob_stall_pct = 0;
      knob_hold_max = 0;
      knob_victim_evict_pct = 0;
      knob_lane_pct = 0;

      hold_set(set, 1'b1);
      vic_hold = 1'b1;
      requester = free_tracker();
      lane_lookup(requester, set * POOL_TAGS + SF_WAYS, 1'b1);
      wait_for(requester, H_WAIT_SLOT, 100, "miss in a held set did not take the victim");
      slot = -1;
      for (int h = SLOT_HID_BASE; h < DONE_ACK_HID_BASE; h++) begin
        if (state[h] == H_VICTIM && home_partner[h] == requester) slot = h;
      end
      if (slot < 0 || vic_queue.size() != 1) begin
        fail("victim_read_under_relookups: no victim read queued");
        finish();
        return;
      end

      knob_lane_pct = lane_pct;
      park_lookups(set, SF_WAYS + 1, (NUM_TRACKERS - SF_WAYS < POOL_TAGS - SF_WAYS - 1) ?
                   NUM_TRACKERS - SF_WAYS : POOL_TAGS - SF_WAYS - 1);
      wake_storm = 1'b1;
      run_cycles(50);

      vic_hold = 1'b0;
      waited = 0;
      while (victim_event[slot] == null && waited < storm_cycles) begin
        run_cycles(1);
        waited++;
      end
      $display("victim_read_under_relookups(lane %0d%%): victim read of slot %0d entered after %0d cycles",
               lane_pct, slot, waited);
      if (waited > victim_entry_limit) begin
        fail($sformatf("victim_read_under_relookups: victim read of slot %0d waited %0d cycles %s",
                       slot, waited, "with the parked lookups of its set relooking"));
      end
      finish();
      knob_lane_pct = saved_lane;
      knob_stall_pct = saved_stall;
      knob_hold_max = saved_hold;
      knob_victim_evict_pct = saved_victim_evict;
    endtask

    // Parked lookups of a hot set relook without a break while lane lookups,
    // one every other cycle, go to another set of the same bank and to a set
    // of another bank. The relookups must not hold the lane's ready low.
    static task lane_ready_under_relookups();
      int set;
      int low;
      int started;
      int turn;
      int saved_lane;
      int saved_stall;
      int saved_hold;
      set = 0;
      saved_lane = knob_lane_pct;
      saved_stall = knob_stall_pct;
      saved_hold = knob_hold_max;
      knob_stall_pct = 0;
      knob_hold_max = 0;
      knob_lane_pct = 0;

      hold_set(set, 1'b0);
      park_lookups(set, SF_WAYS, (NUM_TRACKERS - SF_WAYS - 2 < POOL_TAGS - SF_WAYS) ?
                   NUM_TRACKERS - SF_WAYS - 2 : POOL_TAGS - SF_WAYS);
      wake_storm = 1'b1;
      run_cycles(50);

      // Lane lookups to sets 1 (same bank) and 2 (next bank) in turn
      low = 0;
      started = 0;
      turn = 0;
      for (int c = 0; c < storm_cycles; c++) begin
        if (c % 2 == 0 && free_tracker() >= 0 && lane_queue.size() == 0) begin
          int hid;
          int line;
          hid = free_tracker();
          line = (1 + turn % 2) * POOL_TAGS + (turn / 2) % POOL_TAGS;
          turn++;
          if (line_holder[line] == -1) begin
            lane_lookup(hid, line, 1'b0);
            started++;
          end
        end
        run_cycles(1);
        if (!lane_ready) low++;
      end
      $display("lane_ready_under_relookups: lane ready low in %0d of %0d cycles, %0d lane lookups",
               low, storm_cycles, started);
      if (low > lane_low_limit) begin
        fail($sformatf("lane_ready_under_relookups: lane ready low in %0d of %0d cycles %s", low,
                       storm_cycles, "with the parked lookups of one set relooking"));
      end
      finish();
      knob_lane_pct = saved_lane;
      knob_stall_pct = saved_stall;
      knob_hold_max = saved_hold;
    endtask

  endclass
