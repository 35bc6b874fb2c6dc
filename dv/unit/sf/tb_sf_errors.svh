// Directed snoop-filter error cases, driven port by port on a freshly reset pipeline

  typedef struct {
    err_event_t event_;
    bit         retire;
  } seen_error_t;

  sf_lookup_rsp_t d_results[$];
  sf_victim_rsp_t d_victims[$];
  seen_error_t d_errors[$];
  bit d_lane_ready_prev;
  int d_inj_pulses;
  longint d_inj_cycle;
  sph_sf_pkg::sf_word_t d_inj_word;
  seen_error_t no_errors[$];

  // RAM rows as stored, for checking where an injection landed
  int unsigned peek_row;
  sph_sf_pkg::sf_word_t peek_words[SF_BANKS][SF_WAYS];

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_peek_bank
    for (genvar w = 0; w < SF_WAYS; w++) begin : g_peek_way
      assign peek_words[b][w] = u_dut.g_bank[b].u_bank.g_way[w].u_ram.g_model.mem_q[peek_row];
    end
  end

  // Highest fill of bank 0's protocol event queue
  int d_proto_peak;

  always @(posedge clk) begin
    if (int'(u_dut.g_bank[0].u_bank.proto_count) > d_proto_peak) begin
      d_proto_peak = int'(u_dut.g_bank[0].u_bank.proto_count);
    end
  end

  // The cases and their helpers are static methods of a class, because a class
  // method is compiled once where a module task is inlined at every call.
  class ErrorCases;

    static task peek(input sf_index_t set, input int way, output sph_sf_pkg::sf_word_t word);
      peek_row = int'(set) / SF_BANKS;
      #1;
      word = peek_words[int'(set)%SF_BANKS][way];
    endtask

    // Code word as the way-word layout gives it: data in the low bits, six check
    // bits over the Hamming positions 3, 5, 6, 7, 9 and so on, then even parity
    static function logic [COLUMN_W-1:0] code_word(logic [31:0] data, int width);
      logic [5:0] check;
      logic [COLUMN_W-1:0] code;
      int position;
      check = '0;
      position = 3;
      for (int d = 0; d < width; d++) begin
        while ((position & (position - 1)) == 0) position++;
        for (int i = 0; i < 6; i++) begin
          if (((position >> i) & 1) != 0) check[i] = check[i] ^ data[d];
        end
        position++;
      end
      code = '0;
      for (int d = 0; d < width; d++) code[d] = data[d];
      code[width+:6] = check;
      code[width+6] = ^{check, data & ((64'd1 << width) - 1)};
      return code;
    endfunction

    static function sph_sf_pkg::sf_word_t way_word(sf_tag_t tag, sf_dir_t dir);
      return {code_word(32'(dir), 32), code_word(32'(tag), SF_TAG_W)};
    endfunction

    // Injection masks cover the code words only
    static function sph_sf_pkg::sf_word_t code_mask();
      sph_sf_pkg::sf_word_t mask;
      mask = '0;
      for (int i = 0; i < TAG_CODE_W; i++) mask[i] = 1'b1;
      for (int i = 0; i < COLUMN_W; i++) mask[COLUMN_W+i] = 1'b1;
      return mask;
    endfunction

    static function sph_sf_pkg::sf_word_t flip_bits(int first, int second = -1);
      sph_sf_pkg::sf_word_t flip;
      flip = '0;
      flip[first] = 1'b1;
      if (second >= 0) flip[second] = 1'b1;
      return flip;
    endfunction

    static function sf_dir_t sharers_dir(int first, int second = -1);
      dir_live_t live;
      live = '0;
      live.kind = DIR_EXACT;
      live.sharers[first] = 1'b1;
      if (second >= 0) live.sharers[second] = 1'b1;
      return dir_encode(live);
    endfunction

    // One cycle: inputs settle, handshakes and the injection pulse are taken,
    // then the registered outputs of the next cycle are collected
    static task d_step();
      bit inj_taken;
      sf_inject_t inj_target;
      #1;
      relk_fire = relk_valid && relk_ready;
      wr_fire = wr_valid && wr_ready;
      vic_fire = vic_valid && vic_ready;
      inj_fire = inj_valid && inj_ready;
      inj_taken = inj_ready;
      inj_target = inj;
      if (inj_ready && (!inj_valid || !init_done)) fail("injection applied unasked or during init");
      d_lane_ready_prev = lane_ready;
      @(posedge clk);
      cycle++;
      #1;
      if (relk_fire) relk_valid = 1'b0;
      if (wr_fire) wr_valid = 1'b0;
      if (vic_fire) vic_valid = 1'b0;
      if (inj_fire) inj_valid = 1'b0;
      lane_lk_valid = 1'b0;
      lane_rmw_valid = 1'b0;
      slot_end = 1'b0;
      if (lk_rsp_valid) d_results.push_back(lk_rsp);
      if (vic_rsp_valid) d_victims.push_back(vic_rsp);
      if (err_valid) d_errors.push_back('{event_: err, retire: retire});
      if (retire && !err_valid) fail("retire pulse without its error event");
      if (inj_taken) begin
        d_inj_pulses++;
        d_inj_cycle = cycle - 1;
        peek(inj_target.set, int'(inj_target.way), d_inj_word);
      end
    endtask

    static task d_steps(int count);
      repeat (count) d_step();
    endtask

    static task d_lookup(int hid, line_addr_t line, bit alloc, output sf_lookup_rsp_t result,
                         input bit stash = 1'b0);
      int waited;
      relk_valid = 1'b1;
      relk = '{hid: hid_t'(hid), line: line, alloc: alloc, stash: stash};
      while (relk_valid) d_step();
      waited = 0;
      forever begin
        foreach (d_results[i]) begin
          if (int'(d_results[i].hid) == hid) begin
            result = d_results[i];
            d_results.delete(i);
            return;
          end
        end
        d_step();
        if (++waited > 200) begin
          fail($sformatf("no lookup result for home id %0d", hid));
          result = '0;
          return;
        end
      end
    endtask

    static task d_write(int hid, line_addr_t line, int way, sf_dir_t dir, bit write = 1'b1,
                        int handoff_to = -1);
      wr_valid = 1'b1;
      wr = '0;
      wr.hid = hid_t'(hid);
      wr.write = write;
      wr.handoff = handoff_to >= 0;
      wr.next_hid = hid_t'(handoff_to >= 0 ? handoff_to : 0);
      wr.line = line;
      wr.way = way_t'(way);
      wr.dir = dir;
      while (wr_valid) d_step();
      d_steps(6);
    endtask

    // A hit holds its way, as a tracker would, until it is given back
    static task d_release(int hid, line_addr_t line, int way);
      d_write(hid, line, way, '0, 1'b0);
    endtask

    static task d_evict(line_addr_t line, int agent);
      while (!d_lane_ready_prev) d_step();
      lane_rmw_valid = 1'b1;
      lane_rmw = '{line: line, agent: agent_t'(agent), flush: 1'b0};
      d_step();
      d_steps(8);
    endtask

    static task d_victim(int slot, line_addr_t line, int way, output sf_victim_rsp_t answer);
      int waited;
      vic_valid = 1'b1;
      vic = '{hid: hid_t'(slot), line: line, way: way_t'(way)};
      while (vic_valid) d_step();
      waited = 0;
      while (d_victims.size() == 0) begin
        d_step();
        if (++waited > 200) begin
          fail($sformatf("no victim answer for slot %0d", slot));
          answer = '0;
          return;
        end
      end
      answer = d_victims.pop_front();
    endtask

    static task d_arm(sf_index_t set, int way, sph_sf_pkg::sf_word_t flip);
      inj_valid = 1'b1;
      inj = '{set: set, way: way_t'(way), flip: flip};
      d_inj_pulses = 0;
    endtask

    // The armed flip must have gone into exactly one write, which stored the
    // entry with exactly the code word bits of the mask flipped
    static task d_check_injected(string what, sf_tag_t tag, sf_dir_t dir);
      sph_sf_pkg::sf_word_t expected;
      expected = way_word(tag, dir) ^ (inj.flip & code_mask());
      if (inj_valid || d_inj_pulses != 1) begin
        fail($sformatf("%s: injection pulses %0d, still armed %b", what, d_inj_pulses, inj_valid));
      end else if (d_inj_word !== expected) begin
        fail($sformatf("%s: stored %h after the injection, expected %h", what, d_inj_word, expected));
      end
    endtask

    // Removes one event that may or may not have happened
    static function void d_allow_error(seen_error_t allowed);
      foreach (d_errors[i]) begin
        if (d_errors[i] == allowed) begin
          d_errors.delete(i);
          return;
        end
      end
    endfunction

    // Events seen since the last check against the expected list, in any order
    static function void d_expect_errors(string what, seen_error_t expected[$]);
      foreach (expected[j]) begin
        int found;
        found = -1;
        foreach (d_errors[i]) begin
          if (d_errors[i].event_ == expected[j].event_ && d_errors[i].retire == expected[j].retire) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("%s: missing event class %0d set %0d way %0d line %h retire %b", what,
                         expected[j].event_.class_, expected[j].event_.set, expected[j].event_.way,
                         expected[j].event_.line, expected[j].retire));
        end else begin
          d_errors.delete(found);
        end
      end
      foreach (d_errors[i]) begin
        fail($sformatf("%s: unexpected event class %0d set %0d way %0d line %h retire %b", what,
                       d_errors[i].event_.class_, d_errors[i].event_.set, d_errors[i].event_.way,
                       d_errors[i].event_.line, d_errors[i].retire));
      end
      d_errors.delete();
    endfunction

    static function seen_error_t sf_error(err_class_e class_, sf_index_t set, int way,
                                          line_addr_t line, bit retired = 1'b0);
      seen_error_t e;
      e.event_ = '{class_: class_, set: set, way: way_t'(way), line: line, agent: '0};
      e.retire = retired;
      return e;
    endfunction

    static function void d_expect_result(string what, sf_lookup_rsp_t result, bit hit, int way,
                                         bit recover, sf_dir_t dir = '0, bit check_dir = 1'b0);
      if (result.hit != hit || (hit && int'(result.way) != way) || result.recover != recover
          || (check_dir && result.dir != dir)) begin
        fail($sformatf("%s: hit %b way %0d recover %b dir %h, expected %b %0d %b %h", what,
                       result.hit, result.way, result.recover, result.dir, hit, way, recover, dir));
      end
    endfunction

    // Fill every way of a set, one line per way, each listing two sharers
    static task d_fill(sf_index_t set, int first_tag);
      sf_lookup_rsp_t result;
      for (int w = 0; w < SF_WAYS; w++) begin
        line_addr_t line;
        line = make_line(set, sf_tag_t'(first_tag + w));
        d_lookup(0, line, 1'b1, result);
        if (result.hit || result.need_victim || result.park || int'(result.way) != w) begin
          fail($sformatf("fill of set %0d: way %0d for way %0d", set, result.way, w));
        end
        d_write(0, line, int'(result.way), sharers_dir(w % NUM_AGENTS, (w + 1) % NUM_AGENTS));
      end
    endtask

    // An armed injection waits out the init sweep and goes into the first write
    static task d_inject_after_init();
      sf_index_t set;
      line_addr_t line;
      sf_lookup_rsp_t result;
      seen_error_t expected[$];
      set = sf_index_t'(16);
      line = make_line(set, sf_tag_t'(5));
      // Two tag bits and the unused top bits of the tag column
      d_arm(set, 0, flip_bits(1, 4) | flip_bits(COLUMN_W - 1, COLUMN_W - 2));
      while (!init_done) d_step();
      if (d_inj_pulses != 0) fail("injection applied during the init sweep");
      d_steps(5);
      if (!inj_valid) fail("injection taken without a write");
      d_lookup(0, line, 1'b1, result);
      d_expect_result("first lookup", result, 1'b0, 0, 1'b0);
      d_write(0, line, 0, sharers_dir(1));
      d_check_injected("first write after init", line_tag(line), sharers_dir(1));

      // A tag double error in a way that is not busy retires it. Every miss in
      // the set reports recover from then on, and hits are served normally.
      d_lookup(1, line, 1'b0, result);
      d_expect_result("lookup of the lost line", result, 1'b0, 0, 1'b1);
      expected.push_back(sf_error(ERR_SF_TAG_DOUBLE, set, 0, '0, 1'b1));
      d_steps(4);
      d_expect_errors("retired way", expected);
      line = make_line(set, sf_tag_t'(6));
      d_lookup(2, line, 1'b1, result);
      d_expect_result("miss in a set with a retired way", result, 1'b0, 0, 1'b1);
      if (result.way == '0 || result.park || result.need_victim) fail("retired way taken again");
      d_write(2, line, int'(result.way), sharers_dir(3));
      d_lookup(2, line, 1'b0, result);
      d_expect_result("hit in a set with a retired way", result, 1'b1, 1, 1'b0, sharers_dir(3),
                      1'b1);
      d_release(2, line, 1);
      d_steps(4);
      d_expect_errors("after the retired way", no_errors);
    endtask

    // Directory double error with a good tag: rewritten as shared-by-all, then an
    // eviction from an agent the entry cannot list is expected and not logged
    static task d_shared_all();
      sf_index_t set;
      line_addr_t line;
      sf_lookup_rsp_t result;
      seen_error_t expected[$];
      set = sf_index_t'(33);
      line = make_line(set, sf_tag_t'(7));
      d_lookup(0, line, 1'b1, result);
      d_arm(set, 0, flip_bits(COLUMN_W + 3, COLUMN_W + 20));
      d_write(0, line, 0, sharers_dir(2, 4));
      d_check_injected("directory double", line_tag(line), sharers_dir(2, 4));
      d_lookup(1, line, 1'b0, result);
      d_expect_result("shared-by-all hit", result, 1'b1, 0, 1'b1, SHARED_ALL_DIR, 1'b1);
      d_release(1, line, 0);
      expected.push_back(sf_error(ERR_SF_DIR_DOUBLE, set, 0, line));
      d_lookup(1, line, 1'b0, result);
      d_expect_result("shared-by-all hit again", result, 1'b1, 0, 1'b1);
      d_release(1, line, 0);
      d_evict(line, 5);
      d_steps(4);
      d_expect_errors("shared-by-all", expected);
    endtask

    // Single-bit error corrected and scrubbed. A second flip armed meanwhile
    // goes into the correction write, so the next read finds a new error.
    static task d_single_and_scrub();
      sf_index_t set;
      line_addr_t line;
      sf_lookup_rsp_t result;
      seen_error_t expected[$];
      sph_sf_pkg::sf_word_t word;
      set = sf_index_t'(50);
      line = make_line(set, sf_tag_t'(9));
      d_lookup(0, line, 1'b1, result);
      d_arm(set, 0, flip_bits(2));
      d_write(0, line, 0, sharers_dir(6 % NUM_AGENTS));
      d_check_injected("single tag bit", line_tag(line), sharers_dir(6 % NUM_AGENTS));
      d_arm(set, 0, flip_bits(COLUMN_W + 11));
      d_lookup(1, line, 1'b0, result);
      d_expect_result("corrected hit", result, 1'b1, 0, 1'b0, sharers_dir(6 % NUM_AGENTS), 1'b1);
      d_steps(2);
      d_check_injected("correction write", line_tag(line), sharers_dir(6 % NUM_AGENTS));
      d_release(1, line, 0);
      expected.push_back(sf_error(ERR_SF_SINGLE, set, 0, line));
      d_lookup(1, line, 1'b0, result);
      d_expect_result("second corrected hit", result, 1'b1, 0, 1'b0, sharers_dir(6 % NUM_AGENTS),
                      1'b1);
      d_release(1, line, 0);
      expected.push_back(sf_error(ERR_SF_SINGLE, set, 0, line));
      d_lookup(1, line, 1'b0, result);
      d_release(1, line, 0);
      d_steps(4);
      d_expect_errors("single-bit errors", expected);
      peek(set, 0, word);
      if (word !== way_word(line_tag(line), sharers_dir(6 % NUM_AGENTS))) begin
        fail($sformatf("scrubbed entry %h", word));
      end
    endtask

    // Set full, tracker 1 misses and reserves the victim's way. Returns the way
    // and the victim line, with the way still held by tracker 1.
    static task d_reserve_victim(sf_index_t set, int first_tag, output int way,
                                 output line_addr_t victim);
      sf_lookup_rsp_t result;
      d_fill(set, first_tag);
      d_lookup(1, make_line(set, sf_tag_t'(first_tag + SF_WAYS)), 1'b1, result);
      if (!result.need_victim) fail($sformatf("set %0d: no victim", set));
      way = int'(result.way);
      victim = make_line(set, result.victim.tag);
    endtask

    // A single error put into the victim's invalidating write sits in a way that
    // tracker 1 holds. Tracker 1 writes the way at a given offset from another
    // lookup of the set, between its read and any scrub. The later write must
    // survive, and the error is logged at most once, while the way is held.
    static task d_written_between(int offset);
      sf_index_t set;
      int way;
      line_addr_t victim;
      line_addr_t line;
      sf_lookup_rsp_t result;
      sf_victim_rsp_t answer;
      seen_error_t expected[$];
      set = sf_index_t'(64 + 8 * offset);
      d_reserve_victim(set, 40, way, victim);
      d_arm(set, way, flip_bits(COLUMN_W + 5));
      d_victim(SLOT_HID_BASE, victim, way, answer);
      if (!answer.valid) fail("victim read found no entry");
      d_steps(2);
      d_check_injected("victim invalidation", '0, '0);
      line = make_line(set, sf_tag_t'(40 + SF_WAYS));

      // Another lookup of the set, with the holder's write offset cycles later
      relk_valid = 1'b1;
      relk = '{hid: hid_t'(2), line: make_line(set, sf_tag_t'(99)), alloc: 1'b0, stash: 1'b0};
      for (int c = 0; c < offset; c++) d_step();
      wr_valid = 1'b1;
      wr = '0;
      wr.hid = hid_t'(1);
      wr.write = 1'b1;
      wr.line = line;
      wr.way = way_t'(way);
      wr.dir = sharers_dir(7 % NUM_AGENTS);
      d_steps(30);
      if (relk_valid || wr_valid) fail("lookup or write not taken");
      foreach (d_results[i]) begin
        if (d_results[i].hit || d_results[i].recover) fail("other line hit or recovered");
      end
      d_results.delete();
      d_lookup(3, line, 1'b0, result);
      d_expect_result($sformatf("holder's write at offset %0d", offset), result, 1'b1, way, 1'b0,
                      sharers_dir(7 % NUM_AGENTS), 1'b1);
      d_release(3, line, way);
      d_steps(4);
      d_allow_error(sf_error(ERR_SF_SINGLE, set, way, make_line(set, '0)));
      d_expect_errors($sformatf("write at offset %0d", offset), expected);
    endtask

    // Double errors put into an eviction update of the victim line while the
    // requester holds its way: logged only, never retired or rewritten, and the
    // victim read answers shared-by-all
    static task d_victim_double(bit tag_error);
      sf_index_t set;
      int way;
      line_addr_t victim;
      line_addr_t line;
      sf_lookup_rsp_t result;
      sf_victim_rsp_t answer;
      seen_error_t expected[$];
      dir_live_t live;
      int agent;
      set = sf_index_t'(tag_error ? 130 : 140);
      d_reserve_victim(set, 60, way, victim);
      live = dir_decode(sharers_dir(way % NUM_AGENTS, (way + 1) % NUM_AGENTS));
      agent = way % NUM_AGENTS;
      d_arm(set, way, tag_error ? flip_bits(0, 7) : flip_bits(COLUMN_W + 1, COLUMN_W + 30));
      d_evict(victim, agent);
      d_check_injected("eviction update", line_tag(victim), sharers_dir((way + 1) % NUM_AGENTS));

      // A lookup of the set finds the error in a held way
      d_lookup(2, make_line(set, sf_tag_t'(98)), 1'b0, result);
      d_expect_result("miss beside a held faulty way", result, 1'b0, 0, 1'b0);
      expected.push_back(tag_error ? sf_error(ERR_SF_TAG_DOUBLE, set, way, '0)
                         : sf_error(ERR_SF_DIR_DOUBLE, set, way, victim));
      d_steps(4);
      d_expect_errors("error in a held way", expected);

      d_victim(SLOT_HID_BASE + 1, victim, way, answer);
      if (!answer.valid || answer.dir != SHARED_ALL_DIR) begin
        fail($sformatf("victim with a double error answered valid %b dir %h", answer.valid,
                       answer.dir));
      end
      d_steps(4);
      d_expect_errors("victim read with a double error", expected);

      line = make_line(set, sf_tag_t'(60 + SF_WAYS));
      d_write(1, line, way, sharers_dir(3));
      d_lookup(3, line, 1'b0, result);
      d_expect_result("requester's entry", result, 1'b1, way, 1'b0, sharers_dir(3), 1'b1);
      d_release(3, line, way);
      d_lookup(3, make_line(set, sf_tag_t'(97)), 1'b0, result);
      d_expect_result("no way retired", result, 1'b0, 0, 1'b0);
      d_steps(4);
      d_expect_errors("after the victim", no_errors);
    endtask

    // Errors in ways held by done-ack entries are repaired as in idle ways: two
    // lost tags retire two ways in one read, and a lost directory field becomes
    // shared-by-all
    static task d_done_ack_ways();
      sf_index_t set;
      line_addr_t line[3];
      sf_lookup_rsp_t result;
      seen_error_t expected[$];
      set = sf_index_t'(150);
      // Ways are reserved first, so that no read repairs one before the last write
      for (int w = 0; w < 3; w++) begin
        line[w] = make_line(set, sf_tag_t'(80 + w));
        d_lookup(4 + w, line[w], 1'b1, result);
        if (int'(result.way) != w) fail($sformatf("reserved way %0d for way %0d", result.way, w));
      end
      for (int w = 0; w < 3; w++) begin
        d_arm(set, w, (w == 2) ? flip_bits(COLUMN_W + 2, COLUMN_W + 9) : flip_bits(w + 1, w + 10));
        d_write(4 + w, line[w], w, sharers_dir(w), 1'b1, DONE_ACK_HID_BASE + w);
        d_check_injected("hand-off write", line_tag(line[w]), sharers_dir(w));
      end
      d_lookup(1, make_line(set, sf_tag_t'(96)), 1'b0, result);
      d_expect_result("miss beside two lost ways", result, 1'b0, 0, 1'b1);
      expected.push_back(sf_error(ERR_SF_TAG_DOUBLE, set, 0, '0, 1'b1));
      expected.push_back(sf_error(ERR_SF_TAG_DOUBLE, set, 1, '0, 1'b1));
      expected.push_back(sf_error(ERR_SF_DIR_DOUBLE, set, 2, line[2]));
      d_steps(6);
      d_expect_errors("done-ack ways", expected);
      for (int w = 0; w < 3; w++) d_write(DONE_ACK_HID_BASE + w, line[w], w, '0, 1'b0);
      d_lookup(1, line[0], 1'b0, result);
      d_expect_result("lost line after release", result, 1'b0, 0, 1'b1);
      d_lookup(1, line[2], 1'b0, result);
      d_expect_result("shared-by-all line", result, 1'b1, 2, 1'b1);
      d_release(1, line[2], 2);
      d_lookup(1, make_line(set, sf_tag_t'(95)), 1'b1, result);
      if (result.hit || result.need_victim || result.park || int'(result.way) != 3) begin
        fail($sformatf("allocation beside retired ways took way %0d", result.way));
      end
      d_write(1, make_line(set, sf_tag_t'(95)), int'(result.way), '0, 1'b0);
      d_steps(4);
      d_expect_errors("after the done-ack ways", no_errors);
    endtask

    // Drops from agents that no entry lists, one a cycle into bank 0, while a
    // correcting pass of the same bank holds an event for every way of a set.
    // The error port serves the two queues by turns, so the protocol queue
    // fills and holds the drops back. Every event must come out once.
    static task d_protocol_queue_room();
      localparam int Drops = 4 * SF_WAYS;
      sf_index_t set;
      line_addr_t line[SF_WAYS];
      sf_lookup_rsp_t result;
      seen_error_t expected[$];
      int sent;
      set = sf_index_t'(200);
      for (int w = 0; w < SF_WAYS; w++) begin
        line[w] = make_line(set, sf_tag_t'(20 + w));
        d_lookup(4 + w, line[w], 1'b1, result);
        if (int'(result.way) != w) fail($sformatf("reserved way %0d for way %0d", result.way, w));
      end
      for (int w = 0; w < SF_WAYS; w++) begin
        d_arm(set, w, flip_bits(COLUMN_W + 4 + w));
        d_write(4 + w, line[w], w, sharers_dir(w % NUM_AGENTS));
        d_check_injected("directory single", line_tag(line[w]), sharers_dir(w % NUM_AGENTS));
        expected.push_back(sf_error(ERR_SF_SINGLE, set, w, line[w]));
      end

      // A miss in the set finds every way faulty, and the drops follow it
      d_proto_peak = 0;
      relk_valid = 1'b1;
      relk = '{hid: hid_t'(1), line: make_line(set, sf_tag_t'(90)), alloc: 1'b0, stash: 1'b0};
      while (relk_valid) d_step();
      sent = 0;
      while (sent < Drops) begin
        if (d_lane_ready_prev) begin
          seen_error_t drop_error;
          line_addr_t drop_line;
          drop_line = make_line(sf_index_t'(256 + SF_BANKS * sent), sf_tag_t'(3));
          lane_rmw_valid = 1'b1;
          lane_rmw = '{line: drop_line, agent: agent_t'(sent % NUM_AGENTS), flush: 1'b0};
          drop_error.event_ = '{
              class_: ERR_PROTOCOL,
              set: line_index(drop_line),
              way: '0,
              line: drop_line,
              agent: agent_t'(sent % NUM_AGENTS)
          };
          drop_error.retire = 1'b0;
          expected.push_back(drop_error);
          sent++;
        end
        d_step();
      end
      d_steps(4 * Drops);
      d_results.delete();
      d_expect_errors("drops beside a correcting pass", expected);
      if (d_proto_peak < 2) begin
        fail($sformatf("protocol queue peaked at %0d events, so it never held a drop back",
                       d_proto_peak));
      end
    endtask

    static task errors_directed();
      reset_model();
      d_results.delete();
      d_victims.delete();
      d_errors.delete();
      d_lane_ready_prev = 1'b0;
      reset_dut();
      d_inject_after_init();
      d_shared_all();
      d_single_and_scrub();
      for (int offset = 0; offset < 6; offset++) d_written_between(offset);
      d_victim_double(1'b1);
      d_victim_double(1'b0);
      d_done_ack_ways();
      d_protocol_queue_room();
      $display("directed error cases done at cycle %0d", cycle);
    endtask

  endclass
