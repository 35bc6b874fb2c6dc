// Directed stash lookups, driven port by port on a freshly reset pipeline

  class StashCases;

    // Last victim way of each bank, -1 after reset
    static int last_victim[SF_BANKS];

    static function line_addr_t set_line(sf_index_t set, int tag);
      return make_line(set, sf_tag_t'(tag));
    endfunction

    static function sf_dir_t fill_dir(int way);
      return ErrorCases::sharers_dir(way % NUM_AGENTS, (way + 1) % NUM_AGENTS);
    endfunction

    static function sf_dir_t owner_dir(int agent);
      dir_live_t live;
      live = '0;
      live.kind = DIR_EXACT;
      live.owner_valid = 1'b1;
      live.owner = agent_t'(agent % NUM_AGENTS);
      return dir_encode(live);
    endfunction

    // Ways 0 to count - 1 written in order, way w with line first_tag + w
    static task fill(sf_index_t set, int first_tag, int count);
      sf_lookup_rsp_t result;
      for (int w = 0; w < count; w++) begin
        line_addr_t line;
        line = set_line(set, first_tag + w);
        ErrorCases::d_lookup(0, line, 1'b1, result);
        if (result.hit || result.need_victim || result.park || int'(result.way) != w) begin
          fail($sformatf("fill of set %0d: way %0d for way %0d", set, result.way, w));
        end
        ErrorCases::d_write(0, line, w, fill_dir(w));
      end
    endtask

    static task wait_result(int hid, output sf_lookup_rsp_t result);
      int waited;
      waited = 0;
      forever begin
        foreach (d_results[i]) begin
          if (int'(d_results[i].hid) == hid) begin
            result = d_results[i];
            d_results.delete(i);
            return;
          end
        end
        ErrorCases::d_step();
        if (++waited > 200) begin
          fail($sformatf("no lookup result for home id %0d", hid));
          result = '0;
          return;
        end
      end
    endtask

    // A stash result never parks and never asks for a victim. holds is
    // stash_way, and way is checked only when the stash holds one.
    static function void expect_stash(string what, sf_lookup_rsp_t result, bit hit, bit holds,
                                      int way, bit recover);
      if (result.hit != hit || result.stash_way != holds || result.recover != recover
          || result.park || result.need_victim || (holds && int'(result.way) != way)) begin
        fail($sformatf(
             "%s: hit %b stash way %b way %0d recover %b park %b victim %b, expected %b %b %0d %b",
             what,
             result.hit,
             result.stash_way,
             result.way,
             result.recover,
             result.park,
             result.need_victim,
             hit,
             holds,
             way,
             recover
             ));
      end
    endfunction

    // Result of a lookup without stash that hits, or misses into a free way
    static function void expect_plain(string what, sf_lookup_rsp_t result, bit hit, int way,
                                      bit recover);
      if (result.hit != hit || int'(result.way) != way || result.recover != recover
          || result.park || result.need_victim || result.stash_way) begin
        fail($sformatf(
             "%s: hit %b way %0d recover %b park %b victim %b stash way %b, %s %b %0d %b",
             what,
             result.hit,
             result.way,
             result.recover,
             result.park,
             result.need_victim,
             result.stash_way,
             "expected",
             hit,
             way,
             recover
             ));
      end
    endfunction

    // Victim of an allocating miss: the first allowed way above the bank's
    // last victim, wrapping around. allowed holds the ways that are valid and
    // not busy, narrowed to those without an owner when there are any.
    static function void expect_victim(string what, sf_lookup_rsp_t result, int bank,
                                       logic [SF_WAYS-1:0] allowed, line_addr_t line[SF_WAYS],
                                       sf_dir_t dir[SF_WAYS]);
      int way;
      sf_tag_t tag;
      way = -1;
      for (int step = 1; step <= SF_WAYS && way < 0; step++) begin
        int w;
        w = (last_victim[bank] + step + SF_WAYS) % SF_WAYS;
        if (allowed[w]) way = w;
      end
      if (result.hit || !result.need_victim || result.park || result.stash_way
          || int'(result.way) != way) begin
        fail($sformatf(
             "%s: hit %b victim %b park %b stash way %b way %0d, expected victim way %0d",
             what,
             result.hit,
             result.need_victim,
             result.park,
             result.stash_way,
             result.way,
             way
             ));
      end else begin
        tag = line_tag(line[way]);
        if (result.victim.tag != tag || result.victim.dir != dir[way]) begin
          fail($sformatf(
               "%s: victim entry %h %h, expected %h %h",
               what,
               result.victim.tag,
               result.victim.dir,
               tag,
               dir[way]
               ));
        end
      end
      if (result.need_victim) last_victim[bank] = int'(result.way);
    endfunction

    // Contents of a set filled with fill()
    static task filled(sf_index_t set, int first_tag, output line_addr_t line[SF_WAYS],
                       output sf_dir_t dir[SF_WAYS]);
      for (int w = 0; w < SF_WAYS; w++) begin
        line[w] = set_line(set, first_tag + w);
        dir[w]  = fill_dir(w);
      end
    endtask

    // A stash hit holds its way like any hit. With every other way held by
    // lookups without alloc, an allocating miss parks. Once the stash is
    // accepted, its way is the only victim left.
    static task stash_hit();
      sf_index_t set;
      int bank;
      line_addr_t line[SF_WAYS];
      sf_dir_t dir[SF_WAYS];
      line_addr_t newcomer;
      sf_lookup_rsp_t result;
      int waiter;
      set  = sf_index_t'(200);
      bank = int'(set) % SF_BANKS;
      fill(set, 10, SF_WAYS);
      filled(set, 10, line, dir);
      ErrorCases::d_lookup(1, line[2], 1'b0, result, 1'b1);
      expect_stash("stash hit", result, 1'b1, 1'b1, 2, 1'b0);
      if (result.dir != dir[2]) begin
        fail($sformatf("stash hit: directory %h, expected %h", result.dir, dir[2]));
      end

      for (int w = 0; w < SF_WAYS; w++) begin
        if (w == 2) continue;
        ErrorCases::d_lookup(2 + w, line[w], 1'b0, result);
        expect_plain($sformatf("hit without alloc in way %0d", w), result, 1'b1, w, 1'b0);
      end
      waiter   = SF_WAYS + 2;
      newcomer = set_line(set, 10 + SF_WAYS);
      ErrorCases::d_lookup(waiter, newcomer, 1'b1, result);
      if (result.hit || !result.park || result.need_victim || result.stash_way) begin
        fail($sformatf(
             "miss beside a stash hit: park %b victim %b way %0d, expected a park",
             result.park,
             result.need_victim,
             result.way
             ));
      end

      // Accept: the target owns the line in E, and the way is free of records
      dir[2] = owner_dir(5);
      ErrorCases::d_write(1, line[2], 2, dir[2]);
      ErrorCases::d_lookup(waiter, newcomer, 1'b1, result);
      expect_victim("miss after the accept", result, bank, SF_WAYS'(1) << 2, line, dir);
      ErrorCases::d_release(waiter, newcomer, int'(result.way));
      for (int w = 0; w < SF_WAYS; w++) begin
        if (w != 2) ErrorCases::d_release(2 + w, line[w], w);
      end
      d_steps_and_check("stash hit");
    endtask

    // Two invalid ways, one held by an allocating miss: a stash miss takes the
    // other one, and a second stash miss holds nothing. Its way field must not
    // have reserved anything, so the one valid way left unheld is still a
    // victim. Then the stash's way is given back and taken again, and a
    // decline writes it invalid.
    static task stash_miss();
      sf_index_t set;
      int bank;
      line_addr_t line[SF_WAYS];
      sf_dir_t dir[SF_WAYS];
      sf_lookup_rsp_t result;
      line_addr_t alloc_line;
      line_addr_t stash_line;
      line_addr_t late_line;
      line_addr_t newcomer;
      set  = sf_index_t'(201);
      bank = int'(set) % SF_BANKS;
      fill(set, 10, SF_WAYS - 2);
      filled(set, 10, line, dir);
      alloc_line = set_line(set, 10 + SF_WAYS - 2);
      stash_line = set_line(set, 10 + SF_WAYS - 1);
      late_line  = set_line(set, 10 + SF_WAYS);
      newcomer   = set_line(set, 10 + SF_WAYS + 1);

      ErrorCases::d_lookup(1, alloc_line, 1'b1, result);
      expect_plain("allocating miss", result, 1'b0, SF_WAYS - 2, 1'b0);
      ErrorCases::d_lookup(2, stash_line, 1'b0, result, 1'b1);
      expect_stash("stash miss with a free way", result, 1'b0, 1'b1, SF_WAYS - 1, 1'b0);
      ErrorCases::d_lookup(3, late_line, 1'b0, result, 1'b1);
      expect_stash("stash miss with every invalid way held", result, 1'b0, 1'b0, 0, 1'b0);

      for (int w = 0; w < SF_WAYS - 3; w++) begin
        ErrorCases::d_lookup(4 + w, line[w], 1'b0, result);
        expect_plain($sformatf("hit without alloc in way %0d", w), result, 1'b1, w, 1'b0);
      end
      ErrorCases::d_lookup(SF_WAYS + 2, newcomer, 1'b1, result);
      expect_victim("miss beside a stash that holds nothing", result, bank,
                    SF_WAYS'(1) << (SF_WAYS - 3), line, dir);
      ErrorCases::d_release(SF_WAYS + 2, newcomer, int'(result.way));

      // Give-back with write low, then a decline written invalid
      ErrorCases::d_release(2, stash_line, SF_WAYS - 1);
      ErrorCases::d_lookup(3, late_line, 1'b0, result, 1'b1);
      expect_stash("stash miss after the give-back", result, 1'b0, 1'b1, SF_WAYS - 1, 1'b0);
      ErrorCases::d_write(3, late_line, SF_WAYS - 1, '0);
      ErrorCases::d_lookup(2, stash_line, 1'b0, result, 1'b1);
      expect_stash("stash miss after the decline", result, 1'b0, 1'b1, SF_WAYS - 1, 1'b0);
      ErrorCases::d_release(2, stash_line, SF_WAYS - 1);
      ErrorCases::d_release(1, alloc_line, SF_WAYS - 2);
      for (int w = 0; w < SF_WAYS - 3; w++) ErrorCases::d_release(4 + w, line[w], w);
      d_steps_and_check("stash miss");
    endtask

    // Every way valid and none held: the stash holds nothing and leaves the
    // victim pointer alone, so the next allocating miss gets the victim that
    // the stash would have taken
    static task stash_full_set();
      sf_index_t set;
      int bank;
      line_addr_t line[SF_WAYS];
      sf_dir_t dir[SF_WAYS];
      sf_lookup_rsp_t result;
      line_addr_t newcomer;
      set  = sf_index_t'(202);
      bank = int'(set) % SF_BANKS;
      fill(set, 10, SF_WAYS);
      filled(set, 10, line, dir);
      ErrorCases::d_lookup(1, set_line(set, 10 + SF_WAYS), 1'b0, result, 1'b1);
      expect_stash("stash miss in a full set", result, 1'b0, 1'b0, 0, 1'b0);
      ErrorCases::d_release(1, set_line(set, 10 + SF_WAYS), 0);
      newcomer = set_line(set, 10 + SF_WAYS + 1);
      ErrorCases::d_lookup(2, newcomer, 1'b1, result);
      expect_victim("miss after a stash in a full set", result, bank, '1, line, dir);
      ErrorCases::d_release(2, newcomer, int'(result.way));
      d_steps_and_check("stash in a full set");
    endtask

    // One invalid way, an allocating miss and a stash miss for two new lines.
    // One comes through the lane and the other through lookup again, with the
    // lane's at every offset from three cycles before to three after. A lookup
    // again accepted in cycle N enters its bank queue in cycle N + 1, behind a
    // lane lookup of that cycle, and the first in the queue gets the way.
    static task stash_race();
      sf_index_t set;
      int bank;
      line_addr_t line[SF_WAYS];
      sf_dir_t dir[SF_WAYS];
      line_addr_t alloc_line;
      line_addr_t stash_line;
      int same_cycle;
      int rounds;
      set  = sf_index_t'(203);
      bank = int'(set) % SF_BANKS;
      fill(set, 10, SF_WAYS - 1);
      filled(set, 10, line, dir);
      alloc_line = set_line(set, 50);
      stash_line = set_line(set, 51);
      same_cycle = 0;
      rounds = 0;
      for (int stash_on_lane = 0; stash_on_lane < 2; stash_on_lane++) begin
        for (int offset = -3; offset <= 3; offset++) begin
          sf_lookup_t alloc_lookup;
          sf_lookup_t stash_lookup;
          sf_lookup_rsp_t alloc_result;
          sf_lookup_rsp_t stash_result;
          longint relk_cycle;
          longint lane_cycle;
          bit lane_first;
          bit alloc_first;
          string what;
          string port;
          port = "lookup again";
          if (stash_on_lane) port = "lane";
          alloc_lookup = '{hid: hid_t'(1), line: alloc_line, alloc: 1'b1, stash: 1'b0};
          stash_lookup = '{hid: hid_t'(2), line: stash_line, alloc: 1'b0, stash: 1'b1};
          relk_cycle   = 0;
          lane_cycle   = 0;
          for (int t = (offset < 0) ? offset : 0; t <= ((offset > 0) ? offset : 0); t++) begin
            if (t == 0) begin
              relk_valid = 1'b1;
              relk = stash_on_lane ? alloc_lookup : stash_lookup;
              relk_cycle = cycle;
            end
            if (t == offset) begin
              if (!d_lane_ready_prev) fail("stash race: lane not ready");
              lane_lk_valid = 1'b1;
              lane_lk = stash_on_lane ? stash_lookup : alloc_lookup;
              lane_cycle = cycle;
            end
            ErrorCases::d_step();
            if (t == 0 && relk_valid) fail("stash race: lookup again not taken at once");
          end
          while (relk_valid) ErrorCases::d_step();
          wait_result(1, alloc_result);
          wait_result(2, stash_result);

          lane_first  = lane_cycle <= relk_cycle + 1;
          alloc_first = stash_on_lane ? !lane_first : lane_first;
          if (lane_cycle == relk_cycle + 1) same_cycle++;
          what = $sformatf("stash race, stash on the %s, lane offset %0d", port, offset);
          if (alloc_first) begin
            expect_plain({what, ", allocating miss"}, alloc_result, 1'b0, SF_WAYS - 1, 1'b0);
            expect_stash({what, ", stash"}, stash_result, 1'b0, 1'b0, 0, 1'b0);
          end else begin
            expect_stash({what, ", stash"}, stash_result, 1'b0, 1'b1, SF_WAYS - 1, 1'b0);
            expect_victim({what, ", allocating miss"}, alloc_result, bank,
                          (SF_WAYS'(1) << (SF_WAYS - 1)) - 1'b1, line, dir);
          end
          if (stash_result.stash_way) begin
            ErrorCases::d_release(2, stash_line, int'(stash_result.way));
          end
          ErrorCases::d_release(1, alloc_line, int'(alloc_result.way));
          rounds++;
        end
      end
      $display("stash race: %0d rounds, %0d with both lookups queued in one cycle", rounds,
               same_cycle);
      if (same_cycle == 0) fail("stash race: the two lookups never entered the queue together");
      d_steps_and_check("stash race");
    endtask

    // Way 0 retired by a tag double error and way 2 turned shared-by-all by a
    // directory double error. Stash misses report recover and still take an
    // invalid way when there is one, and a stash hit on the shared-by-all line
    // reports recover and holds its way.
    static task stash_errors();
      sf_index_t set;
      sf_lookup_rsp_t result;
      seen_error_t expected[$];
      line_addr_t late_line;
      sf_dir_t dir_two;
      set = sf_index_t'(205);
      dir_two = fill_dir(2);
      late_line = set_line(set, 10 + SF_WAYS);
      ErrorCases::d_lookup(0, set_line(set, 10), 1'b1, result);
      expect_plain("first miss", result, 1'b0, 0, 1'b0);
      ErrorCases::d_arm(set, 0, ErrorCases::flip_bits(1, 4));
      ErrorCases::d_write(0, set_line(set, 10), 0, fill_dir(0));
      ErrorCases::d_check_injected("tag double", line_tag(set_line(set, 10)), fill_dir(0));

      ErrorCases::d_lookup(1, set_line(set, 11), 1'b0, result, 1'b1);
      expect_stash("stash miss beside a retired way", result, 1'b0, 1'b1, 1, 1'b1);
      expected.push_back(ErrorCases::sf_error(ERR_SF_TAG_DOUBLE, set, 0, '0, 1'b1));

      for (int w = 2; w < SF_WAYS; w++) begin
        ErrorCases::d_lookup(0, set_line(set, 10 + w), 1'b1, result);
        expect_plain($sformatf("allocating miss into way %0d", w), result, 1'b0, w, 1'b1);
        if (w == 2) ErrorCases::d_arm(set, 2, ErrorCases::flip_bits(COLUMN_W + 3, COLUMN_W + 20));
        ErrorCases::d_write(0, set_line(set, 10 + w), w, fill_dir(w));
        if (w == 2) begin
          ErrorCases::d_check_injected("directory double", line_tag(set_line(set, 12)), dir_two);
        end
      end
      expected.push_back(ErrorCases::sf_error(ERR_SF_DIR_DOUBLE, set, 2, set_line(set, 12)));

      ErrorCases::d_lookup(2, late_line, 1'b0, result, 1'b1);
      expect_stash("stash miss with every way taken and one retired", result, 1'b0, 1'b0, 0, 1'b1);
      ErrorCases::d_lookup(3, set_line(set, 12), 1'b0, result, 1'b1);
      expect_stash("stash hit on a shared-by-all line", result, 1'b1, 1'b1, 2, 1'b1);
      if (result.dir != SHARED_ALL_DIR) begin
        fail($sformatf("shared-by-all stash hit: directory %h", result.dir));
      end
      ErrorCases::d_write(3, set_line(set, 12), 2, '0);
      ErrorCases::d_lookup(2, late_line, 1'b0, result, 1'b1);
      expect_stash("stash miss after the decline", result, 1'b0, 1'b1, 2, 1'b1);
      ErrorCases::d_release(2, late_line, 2);
      ErrorCases::d_release(1, set_line(set, 11), 1);
      ErrorCases::d_steps(4);
      ErrorCases::d_expect_errors("stash beside errors", expected);
    endtask

    // An accepted stash hands its way to a done-ack entry, which keeps it busy
    // until it gives it back
    static task stash_handoff();
      sf_index_t set;
      int bank;
      line_addr_t line[SF_WAYS];
      sf_dir_t dir[SF_WAYS];
      sf_lookup_rsp_t result;
      line_addr_t newcomer;
      set  = sf_index_t'(206);
      bank = int'(set) % SF_BANKS;
      fill(set, 10, SF_WAYS - 1);
      filled(set, 10, line, dir);
      line[SF_WAYS-1] = set_line(set, 10 + SF_WAYS - 1);
      dir[SF_WAYS-1] = owner_dir(4);
      newcomer = set_line(set, 10 + SF_WAYS);
      ErrorCases::d_lookup(1, line[SF_WAYS-1], 1'b0, result, 1'b1);
      expect_stash("stash miss", result, 1'b0, 1'b1, SF_WAYS - 1, 1'b0);
      ErrorCases::d_write(1, line[SF_WAYS-1], SF_WAYS - 1, dir[SF_WAYS-1], 1'b1, DONE_ACK_HID_BASE);
      ErrorCases::d_lookup(2, newcomer, 1'b1, result);
      expect_victim("miss beside the done-ack entry's way", result, bank,
                    (SF_WAYS'(1) << (SF_WAYS - 1)) - 1'b1, line, dir);
      ErrorCases::d_release(2, newcomer, int'(result.way));
      ErrorCases::d_release(DONE_ACK_HID_BASE, line[SF_WAYS-1], SF_WAYS - 1);
      ErrorCases::d_lookup(3, line[SF_WAYS-1], 1'b0, result, 1'b1);
      expect_stash("stash hit on the stashed line", result, 1'b1, 1'b1, SF_WAYS - 1, 1'b0);
      if (result.dir != dir[SF_WAYS-1]) begin
        fail($sformatf(
             "stash hit on the stashed line: directory %h, expected %h", result.dir, dir[SF_WAYS-1]
             ));
      end
      ErrorCases::d_release(3, line[SF_WAYS-1], SF_WAYS - 1);
      d_steps_and_check("stash hand-off");
    endtask

    static task d_steps_and_check(string what);
      ErrorCases::d_steps(4);
      ErrorCases::d_expect_errors(what, no_errors);
      if (d_results.size() != 0) begin
        fail($sformatf("%s: %0d results left over", what, d_results.size()));
      end
      d_results.delete();
    endtask

    static task stash_directed();
      reset_model();
      d_results.delete();
      d_victims.delete();
      d_errors.delete();
      d_lane_ready_prev = 1'b0;
      reset_dut();
      while (!init_done) ErrorCases::d_step();
      ErrorCases::d_steps(2);
      for (int b = 0; b < SF_BANKS; b++) last_victim[b] = -1;
      stash_hit();
      stash_miss();
      stash_full_set();
      stash_race();
      stash_errors();
      stash_handoff();
      $display("directed stash cases done at cycle %0d", cycle);
    endtask

  endclass
