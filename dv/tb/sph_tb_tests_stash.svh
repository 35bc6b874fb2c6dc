// Stash tests, included in sph_tb_tests.svh

// Register offsets and CTRL bits as the specification gives them
localparam logic [APB_ADDR_W-1:0] STASH_CTRL_OFFSET = 12'h010;
localparam logic [APB_ADDR_W-1:0] STASH_COUNTER_OFFSETS[3] = '{12'h0A0, 12'h0A4, 12'h0A8};
localparam logic [31:0] CTRL_SPEC_READ = 32'h1;
localparam logic [31:0] CTRL_STASH_EN = 32'h4;
localparam logic [31:0] CTRL_RESET = CTRL_SPEC_READ | CTRL_STASH_EN;

localparam int STASH_ACCEPTED = 0;
localparam int STASH_DECLINED = 1;
localparam int STASH_DROPPED = 2;

// Drop-acks by line, for the write-back entry test
longint drop_ack_cycles[longint][$];

// Data link idle cycles of the throughput run while a stash fill was owed,
// and of those the ones in which an agent's fill was owed as well
longint stash_idle_owed;
longint stash_idle_both_owed;
longint stash_fills_probed;

// Data link idle cycles with an agent's fill owed, split by what the
// router's stash fill was doing: asking for the write-back array's read port,
// granted in the cycle before or the one before that, or neither
longint fill_idle_owed;
longint fill_idle_stash_asking;
longint fill_idle_after_grant;
longint stash_read_asks;
longint stash_read_refusals;
bit     stash_grant_q[2];

always @(posedge clk) begin
  if (!rst_n) begin
    drop_ack_cycles.delete();
  end else begin
    if (rsp_out_valid && rsp_out_flit.op == ROUT_DROP_ACK) begin
      drop_ack_cycles[longint'(rsp_out_flit.line)].push_back(cycle);
    end
`ifndef SPH_NETLIST
    if (port_probe_on) begin
      bit asking;
      bit granted;
      asking = u_dut.u_rsp_router.wb_rd_valid_o === 1'b1;
      granted = asking && u_dut.u_rsp_router.wb_rd_ready_i === 1'b1;
      stash_read_asks += longint'(asking);
      stash_read_refusals += longint'(asking && !granted);
      if (!dat_out_valid && fill_owed.num() != 0) begin
        fill_idle_owed++;
        if (asking && !granted) fill_idle_stash_asking++;
        else if (stash_grant_q[0] || stash_grant_q[1]) fill_idle_after_grant++;
      end
      stash_grant_q[1] = stash_grant_q[0];
      stash_grant_q[0] = granted;
    end
`endif
    if (port_probe_on) begin
      if (!dat_out_valid && stash_fills_owed() != 0) begin
        stash_idle_owed++;
        if (fill_owed.num() != 0) stash_idle_both_owed++;
      end
      if (dat_out_valid && dat_out_flit.beat == 1'b0 && dat_out_flit.op == DOUT_FILL && dat_out_flit.txn == '0) begin
        stash_fills_probed++;
      end
    end
  end
end

class StashTests extends ModelRaceTests;

  // Stash hints, declines and model counts

  static function int post_stash_at(int unsigned id, longint unsigned addr, int unsigned len, int unsigned size,
                                    logic [1:0] burst, line_data_t image, longint unsigned mask, int target);
    return u_io.post_write(id, addr, len, size, burst, image, mask, 1'b1, target);
  endfunction

  static function int post_stash(int unsigned id, longint line, int unsigned offset, int unsigned len,
                                 int unsigned size, line_data_t image, longint unsigned mask, int target);
    return post_stash_at(id, (line << LINE_OFFSET_W) + offset, len, size, IO_INCR, image, mask, target);
  endfunction

  static task set_decline(int agent_id, int unsigned pct);
    knobs[agent_id].pct_stash_decline = pct;
    agent_op(agent_id, CMD_CONFIGURE, 0);
  endtask

  static task decline_all(int unsigned pct);
    for (int a = 0; a < NUM_PORTS; a++) set_decline(a, pct);
  endtask

  static function void model_counts(output longint counts[3]);
    int accepted;
    int declined;
    int dropped;
    sph_model_stash_counts(accepted, declined, dropped);
    counts[STASH_ACCEPTED] = accepted;
    counts[STASH_DECLINED] = declined;
    counts[STASH_DROPPED] = dropped;
  endfunction

  // Counters

  static task read_stash_counters(output longint counts[3]);
    logic [31:0] value;
    bit error;
    foreach (STASH_COUNTER_OFFSETS[i]) begin
      u_apb.read(STASH_COUNTER_OFFSETS[i], value, error);
      check(!error, $sformatf("read of stash counter at 0x%03h raised PSLVERR", STASH_COUNTER_OFFSETS[i]));
      counts[i] = longint'(value);
    end
  endtask

  static longint counter_base[3];
  static longint model_base[3];
  static int unsigned accepts_base;
  static int unsigned declines_base;

  static task counts_begin();
    read_stash_counters(counter_base);
    model_counts(model_base);
    accepts_base = stash_accepts_seen;
    declines_base = stash_declines_seen;
  endtask

  // Accepts and declines seen at the ports since counts_begin
  static function int port_accepts();
    return int'(stash_accepts_seen - accepts_base);
  endfunction

  static function int port_declines();
    return int'(stash_declines_seen - declines_base);
  endfunction

  static function string stash_counter_name(int index);
    if (index == STASH_ACCEPTED) return "CNT_STASH_ACCEPTED";
    if (index == STASH_DECLINED) return "CNT_STASH_DECLINED";
    return "CNT_STASH_DROPPED";
  endfunction

  // Counter moves since counts_begin against the model's, and against the
  // test's own expectation where it gives one (-1 for none)
  static task expect_counts(string what, int accepted, int declined, int dropped);
    longint counters[3];
    longint model[3];
    int expected[3];
    expected = '{accepted, declined, dropped};
    read_stash_counters(counters);
    model_counts(model);
    for (int i = 0; i < 3; i++) begin
      longint moved = (counters[i] - counter_base[i]) & 64'hffff_ffff;
      longint model_moved = model[i] - model_base[i];
      check(moved == model_moved, $sformatf("%s: %s moved by %0d, the model counts %0d", what, stash_counter_name(i),
                                            moved, model_moved));
      if (expected[i] >= 0) begin
        check(moved == expected[i], $sformatf("%s: %s moved by %0d, expected %0d", what, stash_counter_name(i), moved,
                                              expected[i]));
      end
    end
    $display("%s: %s: stashes accepted %0d, declined %0d, dropped %0d", test_name, what,
             (counters[0] - counter_base[0]) & 64'hffff_ffff, (counters[1] - counter_base[1]) & 64'hffff_ffff,
             (counters[2] - counter_base[2]) & 64'hffff_ffff);
  endtask

  static task write_ctrl(logic [31:0] value);
    bit error;
    u_apb.write(STASH_CTRL_OFFSET, value, error);
    check(!error, "write of CTRL raised PSLVERR");
  endtask

  static task expect_ctrl(logic [31:0] expected, string what);
    logic [31:0] value;
    bit error;
    u_apb.read(STASH_CTRL_OFFSET, value, error);
    check(!error && value == expected, $sformatf("%s: CTRL reads 0x%08h, expected 0x%08h", what, value, expected));
  endtask

  // Stash records of the port monitor

  static function int stash_of(longint line, int target = -1);
    for (int i = stash_log.size() - 1; i >= 0; i--) begin
      if (stash_log[i].line == line && (target < 0 || stash_log[i].target == target)) return i;
    end
    return -1;
  endfunction

  static function int stashes_on(longint line);
    int count = 0;
    foreach (stash_log[i]) count += int'(stash_log[i].line == line);
    return count;
  endfunction

  static task wait_stash_snoop(longint line, int target, string what, int timeout = 8000);
    int waited = 0;
    while (stash_of(line, target) < 0) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: %s: no stash snoop of line 0x%0h to agent %0d", test_name, what, line,
                                   target);
    end
  endtask

  static task wait_stash_answer(longint line, int target, string what, int timeout = 8000);
    int waited = 0;
    wait_stash_snoop(line, target, what, timeout);
    while (stash_log[stash_of(line, target)].answered < 0) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: %s: agent %0d did not answer the stash of line 0x%0h", test_name, what,
                                   target, line);
    end
  endtask

  static task expect_accepted(longint line, int target, string what);
    int index = stash_of(line, target);
    check(index >= 0, $sformatf("%s: no stash snoop of line 0x%0h to agent %0d", what, line, target));
    if (index < 0) return;
    check(stashes_on(line) == 1, $sformatf("%s: %0d stash snoops of line 0x%0h", what, stashes_on(line), line));
    check(stash_log[index].accepted, $sformatf("%s: agent %0d declined the stash of line 0x%0h", what, target, line));
    check(stash_log[index].fill_sent > stash_log[index].answered,
          $sformatf("%s: no stash fill of line 0x%0h after the accept", what, line));
    check(stash_log[index].fill_last == stash_log[index].fill_sent + 1,
          $sformatf("%s: stash fill beats in cycles %0d and %0d", what, stash_log[index].fill_sent,
                    stash_log[index].fill_last));
    check(stash_log[index].done_ack > stash_log[index].fill_sent,
          $sformatf("%s: no done-ack for the stash fill of line 0x%0h", what, line));
    expect_state(target, line, ST_E);
  endtask

  static task expect_declined(longint line, int target, string what);
    int index = stash_of(line, target);
    check(index >= 0, $sformatf("%s: no stash snoop of line 0x%0h to agent %0d", what, line, target));
    if (index < 0) return;
    check(stashes_on(line) == 1, $sformatf("%s: %0d stash snoops of line 0x%0h", what, stashes_on(line), line));
    check(stash_log[index].answered >= 0 && !stash_log[index].accepted,
          $sformatf("%s: agent %0d did not decline the stash of line 0x%0h", what, target, line));
    check(stash_log[index].fill_sent < 0, $sformatf("%s: a declined stash of line 0x%0h was filled", what, line));
  endtask

  static task expect_no_stash(longint line, string what);
    check(stashes_on(line) == 0, $sformatf("%s: line 0x%0h got %0d stash snoops", what, line, stashes_on(line)));
  endtask

  static task expect_no_entry(longint line, string what);
`ifndef SPH_NETLIST
    int way;
    u_home_check.find_way(line, way);
    check(way < 0, $sformatf("%s: line 0x%0h keeps a snoop filter entry in way %0d", what, line, way));
`endif
  endtask

  static task expect_entry(longint line, string what);
`ifndef SPH_NETLIST
    int way;
    u_home_check.find_way(line, way);
    check(way >= 0, $sformatf("%s: line 0x%0h has no snoop filter entry", what, line));
`endif
  endtask

  static task expect_full_strobes(longint line, string what);
    check(strobes_of_line.exists(line), $sformatf("%s: line 0x%0h was not written to memory", what, line));
    if (!strobes_of_line.exists(line)) return;
    check(strobes_of_line[line] == '1, $sformatf("%s: memory write of line 0x%0h with strobes %h", what, line,
                                                 strobes_of_line[line]));
  endtask

  static task expect_strobes(longint line, longint unsigned mask, string what);
    check(strobes_of_line.exists(line), $sformatf("%s: line 0x%0h was not written to memory", what, line));
    if (!strobes_of_line.exists(line)) return;
    check(strobes_of_line[line] == mask, $sformatf("%s: memory write of line 0x%0h with strobes %h, written %h", what,
                                                   line, strobes_of_line[line], mask));
  endtask

  // First-phase answer of the target, from the snoop log of the line: the
  // cycle its last snoop before the stash left
  static function longint first_phase_sent(longint line, int target);
    longint sent = -1;
    if (!snoop_log.exists(line)) return -1;
    foreach (snoop_log[line][i]) begin
      if (snoop_log[line][i].dst == target && snoop_log[line][i].op != SNP_STASH) sent = snoop_log[line][i].cycle;
    end
    return sent;
  endfunction

  // Writes

  static function line_data_t stash_image();
    return random_line();
  endfunction

  // A whole line in one of three shapes, or 16 bytes in the middle
  static task stash_write(int unsigned id, longint line, int target, bit full, output int handle, input int shape = 0);
    if (!full) begin
      handle = post_stash(id, line, 16, 0, 4, stash_image(), '1, target);
    end else begin
      unique case (shape % 3)
        0: handle = post_stash(id, line, 0, 1, 5, stash_image(), '1, target);
        1: handle = post_stash(id, line, 0, 3, 4, stash_image(), '1, target);
        default: handle = post_stash(id, line, 0, 7, 3, stash_image(), '1, target);
      endcase
    end
  endtask

  static task stash_write_done(int unsigned id, longint line, int target, bit full, input int shape = 0);
    int handle;
    stash_write(id, line, target, full, handle, shape);
    expect_okay(handle, $sformatf("stashed write of line 0x%0h", line));
  endtask

  static task expect_okay(int handle, string what);
    u_io.wait_done(handle);
    check(u_io.accesses[handle].done && u_io.accesses[handle].resp == IO_OKAY,
          $sformatf("%s answered %0d", what, u_io.accesses[handle].resp));
  endtask

  static task stash_setup();
    io_setup();
    clear_stash_log();
    decline_all(0);
    counts_begin();
  endtask

  static task wait_handled(longint line, int target, int timeout = 8000);
    int waited = 0;
    while (stash_of(line, target) < 0 || stash_log[stash_of(line, target)].answered < 0 ||
           (stash_log[stash_of(line, target)].accepted && stash_log[stash_of(line, target)].done_ack < 0)) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: the stash of line 0x%0h to agent %0d did not end", test_name, line,
                                   target);
    end
  endtask

  // Tests

  // Stashed writes to idle lines that no cache holds, accepted
  static task test_stash_accept();
    int others[4];
    stash_setup();
    expect_ctrl(CTRL_RESET, "out of reset");
    for (int round = 0; round < 6; round++) begin
      longint line = line_of(70, round + 1);
      int target = (3 * round + 1) % NUM_PORTS;
      int other = (target + 2) % NUM_PORTS;
      int unsigned requests_before;
      int index;
      clear_watch(line);
      stash_write_done(round % 4, line, target, 1'b1, round);
      wait_quiet();
      index = stash_of(line, target);
      check(snoop_log.exists(line) && snoop_log[line][0].op == SNP_STASH,
            $sformatf("round %0d: the first snoop of line 0x%0h is not the stash", round, line));
      check(snoops_on_line(line) == 1, $sformatf("round %0d: %0d snoops of line 0x%0h", round, snoops_on_line(line),
                                                 line));
      expect_accepted(line, target, $sformatf("round %0d", round));
      expect_entry(line, $sformatf("round %0d", round));
      expect_memory_current(line);

      // The line is in the target's cache: a load and a store need no request
      requests_before = u_monitor.requests_seen;
      agent_op(target, CMD_LOAD, line);
      agent_op(target, CMD_STORE, line);
      check(u_monitor.requests_seen == requests_before,
            $sformatf("round %0d: the target sent a request for its stashed line", round));
      expect_state(target, line, ST_M);
      agent_op(other, CMD_LOAD, line);
      expect_state(target, line, ST_O);
      expect_state(other, line, ST_S);
    end
    expect_counts("six accepted stashes", 6, 0, 0);
    drain_caches();
    for (int round = 0; round < 6; round++) expect_memory_current(line_of(70, round + 1));

    // Checked last, so that a header without them leaves the rest checked
    check(sph_regs_find("CNT_STASH_ACCEPTED") == 'h0A0 && sph_regs_find("CNT_STASH_DECLINED") == 'h0A4 &&
              sph_regs_find("CNT_STASH_DROPPED") == 'h0A8, "the header does not give the stash counters' offsets");
  endtask

  // The same writes declined: nothing is cached and the way ends invalid
  static task test_stash_decline();
    stash_setup();
    decline_all(100);
    for (int round = 0; round < 6; round++) begin
      longint line = line_of(71, round + 1);
      int target = (5 * round + 2) % NUM_PORTS;
      bit full = round % 3 != 2;
      clear_watch(line);
      stash_write_done(round % 4, line, target, full, round);
      wait_quiet();
      expect_declined(line, target, $sformatf("round %0d", round));
      expect_uncached(line);
      expect_no_entry(line, $sformatf("round %0d", round));
      expect_memory_current(line);
      if (!full) expect_full_strobes(line, $sformatf("round %0d: declined partial write", round));
    end
    expect_counts("six declined stashes", 0, 6, 0);
    decline_all(0);

    // The lines are served as usual afterwards
    for (int round = 0; round < 6; round++) begin
      longint line = line_of(71, round + 1);
      agent_op(round % NUM_PORTS, CMD_LOAD, line);
      expect_state(round % NUM_PORTS, line, ST_E);
    end
    drain_caches();
    for (int round = 0; round < 6; round++) expect_memory_current(line_of(71, round + 1));
  endtask

  // The target's own request for the line is in the fabric when the stash
  // snoop arrives, so it declines, and its request is served after the stash
  // phase. In the second round the request is at the slice first, so the write
  // waits for it and the target is then a listed holder.
  static task test_stash_target_in_flight();
    int target = 2;
    longint line = line_of(72, 1);
    longint later = line_of(72, 2);
    int handle;
    stash_setup();

    u_fabric.hold(CH_REQ, target);
    command(target, CMD_START_LOAD, line);
    wait_pending(CH_REQ, target, line, -1, "the target's fetch");
    stash_write(0, line, target, 1'b1, handle);
    wait_stash_answer(line, target, "request in flight");
    expect_okay(handle, "stashed write");
    check(u_fabric.pending(CH_REQ, target, line, -1) == 1, "the target's fetch left the fabric before its answer");
    u_fabric.release_hold(CH_REQ, target);
    wait_agent(target);
    wait_quiet();
    expect_declined(line, target, "request in flight");
    expect_state(target, line, ST_E);
    expect_counts("request in flight", 0, 1, 0);

    // Fill held: the write waits in the line's wait list behind the target's request
    counts_begin();
    u_fabric.hold(CH_DAT_OUT, target);
    command(target, CMD_START_STORE, later);
    wait_pending(CH_DAT_OUT, target, later, int'(DOUT_FILL), "the target's fill");
    stash_write(1, later, target, 1'b0, handle);
    repeat (100) @(posedge clk);
    check(stashes_on(later) == 0, "the stash snoop left while the target's own request held the line");
    check(!u_io.is_done(handle), "the write ended while the target's own request held the line");
    u_fabric.release_hold(CH_DAT_OUT, target);
    expect_okay(handle, "stashed write behind the target's request");
    wait_agent(target);
    wait_quiet();
    check(snoops_on(later, SNP_RECALL, target) == 1, "the target's M copy was not recalled");
    check(first_phase_sent(later, target) < stash_log[stash_of(later, target)].sent,
          "the stash snoop did not follow the recall");
    expect_accepted(later, target, "behind the target's request");
    expect_full_strobes(later, "behind the target's request");
    expect_counts("behind the target's request", 1, 0, 0);
    drain_caches();
    expect_memory_current(line);
    expect_memory_current(later);
  endtask

  // The target's request is parked when the stash snoop arrives. Trackers free
  // one every 40 cycles, the bridge takes one of the first two and the
  // target's request has three others parked ahead of it.
  static task test_stash_target_parked();
    int target = PHANTOM;
    longint line = line_of(73, 1);
    int handle;
    int index;
    stash_setup();
    park_setup(2, 20);
    fill_trackers(74, 300, 40);
    send_fetches(75, 0, 3);
    wait_park(3);
    command(target, CMD_START_LOAD, line);
    wait_park(4);
    stash_write(0, line, target, 1'b1, handle);
    wait_stash_answer(line, target, "parked request", 4000);
    index = stash_of(line, target);
    check(stash_log[index].target_unallocated, "the target's request had left the park before the stash snoop");
    expect_okay(handle, "stashed write");
    wait_all_idle();
    wait_quiet();
    expect_declined(line, target, "parked request");
    expect_state(target, line, ST_E);
    check(u_monitor.retries_seen == 0, "a request was refused");
    expect_counts("parked request", 0, 1, 0);
    drain_caches();
    expect_memory_current(line);
  endtask

  // The target's request waits in the line's wait list behind the stashed
  // write, whose stash snoop is held until the request is in
  static task test_stash_target_waiting();
    int target = 3 % NUM_PORTS;
    stash_setup();
    for (int round = 0; round < 2; round++) begin
      longint line = line_of(76, round + 1);
      int handle;
      counts_begin();
      clear_watch(line);
      u_fabric.hold(CH_SNP, target);
      stash_write(round, line, target, round == 0, handle);
      wait_pending(CH_SNP, target, line, int'(SNP_STASH), "stash snoop");
      command(target, round == 0 ? CMD_START_LOAD : CMD_START_STORE, line);
      while (u_fabric.pending(CH_REQ, target, line, -1) != 0) @(posedge clk);
      repeat (60) @(posedge clk);
      check(completions_to(target) == 0, "the target's request was served during the stash phase");
      u_fabric.release_hold(CH_SNP, target);
      expect_okay(handle, "stashed write");
      wait_agent(target);
      wait_quiet();
      expect_declined(line, target, $sformatf("round %0d", round));
      expect_state(target, line, round == 0 ? ST_E : ST_M);
      check(completions_to(target) == 1, "the target's request got no completion, or two");
      expect_counts($sformatf("round %0d", round), 0, 1, 0);
    end
    drain_caches();
    for (int round = 0; round < 2; round++) expect_memory_current(line_of(76, round + 1));
  endtask

  // The target's request was refused and its resend grant is held in the
  // fabric when the stash snoop arrives
  static task test_stash_target_refused();
    int target = PHANTOM;
    longint line = line_of(77, 1);
    int handle;
    int waited = 0;
    stash_setup();
    park_setup(4, 20);
    u_fabric.hold_op(CH_RSP_OUT, int'(ROUT_RESEND));
    fill_trackers(78, 400);
    send_fetches(79, 0, int'(PARK_SIZE));
    wait_park(int'(PARK_SIZE));
    command(target, CMD_START_LOAD, line);
    while (agent_retries[target] == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) $fatal(1, "%s: the target's request was not refused", test_name);
    end
    stash_write(0, line, target, 1'b1, handle);
    wait_stash_answer(line, target, "refused request", 8000);
    check(agent_resends[target] == 0, "the target resent before its stash answer");
    u_fabric.release_op(CH_RSP_OUT, int'(ROUT_RESEND));
    expect_okay(handle, "stashed write");
    wait_all_idle();
    wait_quiet();
    u_fabric.clear_hooks();
    expect_declined(line, target, "refused request");
    expect_state(target, line, ST_E);
    check(agent_resends[target] == 1, $sformatf("the target resent %0d times", agent_resends[target]));
    expect_counts("refused request", 0, 1, 0);
    drain_caches();
    expect_memory_current(line);
  endtask

  // Design review row 47. The target is snooped in the first phase, the snoop is held
  // in the fabric, and the target evicts meanwhile. The stash snoop must wait
  // for the target's own answer, not for the absorbed eviction.
  //   round 0  sharer in S beside another, whole-line write: kill, drop
  //   round 1  E owner, partial write: recall, drop
  //   round 2  M owner, whole-line write: kill, flush
  //   round 3  sharer, drop-ack held as well, so the target holds its answer
  static task test_stash_evict_crossing_kill();
    int target = 1;
    int sharer = 4 % NUM_PORTS;
    stash_setup();
    for (int round = 0; round < 4; round++) begin
      longint line = line_of(80, round + 1);
      string what = $sformatf("round %0d", round);
      int handle;
      bit full = round != 1;
      unique case (round)
        1: agent_op(target, CMD_LOAD, line);
        2: agent_op(target, CMD_STORE, line);
        default: begin
          agent_op(sharer, CMD_LOAD, line);
          agent_op(target, CMD_LOAD, line);
        end
      endcase
      wait_quiet();
      counts_begin();
      clear_snoop_log();
      u_fabric.hold(CH_SNP, target);
      if (round == 3) u_fabric.hold(CH_RSP_OUT, target);
      stash_write(round, line, target, full, handle);
      wait_pending(CH_SNP, target, line, full ? int'(SNP_KILL) : int'(SNP_RECALL), "first-phase snoop");
      if (round == 3) begin
        command(target, CMD_START_EVICT, line);
        wait_pending(CH_RSP_OUT, target, line, int'(ROUT_DROP_ACK), "drop-ack");
        u_fabric.release_hold(CH_SNP, target);
        repeat (100) @(posedge clk);
        check(stashes_on(line) == 0, $sformatf("%s: stash snoop left while the target held its answer", what));
        u_fabric.release_hold(CH_RSP_OUT, target);
      end else begin
        agent_op(target, CMD_EVICT, line);
        repeat (150) @(posedge clk);
        check(stashes_on(line) == 0, $sformatf("%s: stash snoop left after the eviction, before the answer", what));
        check(u_fabric.pending(CH_SNP, target, line, int'(SNP_STASH)) == 0,
              $sformatf("%s: stash snoop in the fabric behind the held first-phase snoop", what));
        u_fabric.release_hold(CH_SNP, target);
      end
      expect_okay(handle, what);
      wait_handled(line, target);
      wait_quiet();
      expect_accepted(line, target, what);
      if (round == 0 || round == 3) expect_state(sharer, line, ST_I);
      if (!full) expect_full_strobes(line, what);
      expect_memory_current(line);
      expect_counts(what, 1, 0, 0);
    end
    drain_caches();
    for (int round = 0; round < 4; round++) expect_memory_current(line_of(80, round + 1));
  endtask

  // Count mode, large build. All agents share the line, so the first phase is
  // a kill-all to every agent. With four snoop credits the broadcast is still
  // going out when the target answers. In the second round the target's
  // kill-all is held and it evicts, so the absorbed eviction completes the
  // count before the target's own answer. In the third the target is not a
  // sharer and still gets a kill-all. In the fourth the target declines.
  static task test_stash_count_mode();
    fabric_knobs_t fabric_knobs = fabric_default_knobs();
    int target = 20;
    if (NUM_PORTS <= 8) begin
      $display("%s: count mode exists only in the large build", test_name);
      return;
    end
    fabric_knobs.snp_credit_limit = 4;
    u_fabric.configure(fabric_knobs);
    reset_all(4, 1'b0);
    wait_link_up();
    repeat (20) @(posedge clk);
    stash_setup();
    for (int round = 0; round < 4; round++) begin
      longint line = line_of(81, round + 1);
      string what = $sformatf("round %0d", round);
      int handle;
      int index;
      longint last_kill_all = -1;
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (round == 2 && a == target) continue;
        if (round == 2 && a >= 8) continue;
        agent_op(a, CMD_LOAD, line);
      end
      wait_quiet();
      counts_begin();
      clear_snoop_log();
      set_decline(target, round == 3 ? 100 : 0);
      if (round == 1) u_fabric.hold(CH_SNP, target);
      stash_write(round, line, target, round != 1, handle);
      if (round == 1) begin
        wait_pending(CH_SNP, target, line, int'(SNP_KILL_ALL), "kill-all to the target");
        agent_op(target, CMD_EVICT, line);
        repeat (200) @(posedge clk);
        check(stashes_on(line) == 0, "stash snoop left on the count, before the target's own answer");
        u_fabric.release_hold(CH_SNP, target);
      end
      expect_okay(handle, what);
      wait_handled(line, target);
      wait_quiet();
      index = stash_of(line, target);
      for (int a = 0; a < NUM_PORTS; a++) begin
        check(snoops_on(line, SNP_KILL_ALL, a) == 1, $sformatf("%s: agent %0d got %0d kill-all", what, a,
                                                               snoops_on(line, SNP_KILL_ALL, a)));
      end
      foreach (snoop_log[line][i]) begin
        if (snoop_log[line][i].op == SNP_KILL_ALL) last_kill_all = snoop_log[line][i].cycle;
      end
      $display("%s: %s: the last kill-all left in cycle %0d, the stash snoop %0d cycles after it", test_name, what,
               last_kill_all, index >= 0 ? stash_log[index].sent - last_kill_all : -1);
      for (int a = 0; a < NUM_PORTS; a++) if (a != target) expect_state(a, line, ST_I);
      if (round == 1) expect_full_strobes(line, what);
      expect_memory_current(line);
      if (round == 3) begin
        expect_declined(line, target, what);
        expect_uncached(line);
        expect_no_entry(line, what);
        expect_counts(what, 0, 1, 0);
      end else begin
        expect_accepted(line, target, what);
        expect_counts(what, 1, 0, 0);

        // The entry left count mode: a write by another agent snoops the target alone
        clear_watch(line);
        agent_op(0, CMD_STORE, line);
        check(snoops_to(target) == 1 && snoops_total() == 1,
              $sformatf("%s: the next write sent %0d snoops", what, snoops_total()));
      end
    end
    set_decline(target, 0);
    drain_caches();
  endtask

  // Design review row 48. The stashed write's memory write is answered at once while
  // its stash snoop is held, and every other write-back entry holds a flush
  // with a slow write response. A flush of one more line must wait until the
  // stash has ended, and the stash fill must carry the stashed line. In the
  // second round the target declines, which frees the entry for the flush.
  static task test_stash_bresp_before_accept();
    int target = 1;
    int flusher = 2;
    int entries = sph_cfg_pkg::WB_ENTRIES;
    int first_flushes = entries - 1 < AXI_WRITE_SLOTS - 1 ? entries - 1 : AXI_WRITE_SLOTS - 1;
    int more_flushes = entries - 1 - first_flushes;
    stash_setup();
    steady_timing(2, 4);
    for (int round = 0; round < 2; round++) begin
      int region = 82 + 2 * round;
      longint line = line_of(region, 0);
      longint late = line_of(region + 1, 0);
      string what = $sformatf("round %0d", round);
      int handle;
      int index;
      int waited = 0;
      longint late_ack;

      // Dirty lines to flush, then slow write responses for them, and the late one
      for (int k = 1; k <= first_flushes + more_flushes; k++) begin
        agent_op((k + 3) % NUM_PORTS, CMD_STORE, line_of(region, k));
      end
      agent_op(flusher, CMD_STORE, late);
      wait_quiet();
      for (int k = 1; k <= first_flushes + more_flushes; k++) u_mem.slow_line(line_of(region, k), 3000);
      counts_begin();
      set_decline(target, round == 0 ? 0 : 100);
      for (int k = 1; k <= first_flushes; k++) command((k + 3) % NUM_PORTS, CMD_START_EVICT, line_of(region, k));
      wait_writes_in_flight(first_flushes);

      // The stashed write takes the last AXI slot and is answered at once
      u_fabric.hold(CH_SNP, target);
      stash_write(0, line, target, 1'b1, handle);
      expect_okay(handle, what);
      check(stash_of(line, target) < 0 || stash_log[stash_of(line, target)].answered < 0,
            $sformatf("%s: the stash was answered before BRESP", what));
      for (int k = first_flushes + 1; k <= first_flushes + more_flushes; k++) begin
        command((k + 3) % NUM_PORTS, CMD_START_EVICT, line_of(region, k));
      end
      for (int k = first_flushes + 1; k <= first_flushes + more_flushes; k++) begin
        while (!drop_ack_cycles.exists(line_of(region, k))) begin
          @(posedge clk);
          waited++;
          if (waited > 6000) $fatal(1, "%s: %s: flush of line 0x%0h not taken", test_name, what, line_of(region, k));
        end
      end

      // Every entry is taken, so the late flush waits
      command(flusher, CMD_START_EVICT, late);
      repeat (300) @(posedge clk);
      check(!drop_ack_cycles.exists(late),
            $sformatf("%s: the late flush took an entry while the stash was open", what));
      u_fabric.release_hold(CH_SNP, target);
      wait_stash_answer(line, target, what);
      index = stash_of(line, target);
      waited = 0;
      while (!drop_ack_cycles.exists(late)) begin
        @(posedge clk);
        waited++;
        if (waited > 6000) $fatal(1, "%s: %s: the late flush was never taken", test_name, what);
      end
      late_ack = drop_ack_cycles[late][0];
      if (round == 0) begin
        wait_handled(line, target);
        check(late_ack > stash_log[index].fill_last,
              $sformatf("%s: the late flush was taken in cycle %0d, before the stash fill's second beat in %0d", what,
                        late_ack, stash_log[index].fill_last));
      end else begin
        check(late_ack > stash_log[index].answered,
              $sformatf("%s: the late flush was taken in cycle %0d, before the decline in %0d", what, late_ack,
                        stash_log[index].answered));
      end
      $display("%s: %s: BRESP in cycle %0d, stash answered in %0d, late flush taken in %0d", test_name, what,
               stash_writes[stash_log[index].write].bresp, stash_log[index].answered, late_ack);
      wait_quiet();
      if (round == 0) expect_accepted(line, target, what);
      else expect_declined(line, target, what);
      expect_memory_current(line);
      for (int k = 1; k <= first_flushes + more_flushes; k++) expect_flushed(line_of(region, k));
      expect_flushed(late);
      expect_counts(what, round == 0 ? 1 : 0, round == 0 ? 0 : 1, 0);
    end
    set_decline(target, 0);
    drain_caches();
  endtask

  // The target is a listed sharer or the owner, so the first phase snoops it
  // and the stash snoop follows its answer
  //   round 0  S beside another sharer, whole line
  //   round 1  E owner, whole line (kill)
  //   round 2  O owner with a sharer, whole line (kill)
  //   round 3  S beside an O owner, partial (recall of the owner, kill)
  //   round 4  S beside another sharer, declined
  static task test_stash_listed_sharer();
    int target = 2;
    int other = 5 % NUM_PORTS;
    stash_setup();
    u_fabric.configure(random_fabric(8));
    for (int round = 0; round < 5; round++) begin
      longint line = line_of(86, round + 1);
      string what = $sformatf("round %0d", round);
      bit full = round != 3;
      unique case (round)
        0: begin
          agent_op(other, CMD_LOAD, line);
          agent_op(target, CMD_LOAD, line);
        end
        1: agent_op(target, CMD_LOAD, line);
        2: begin
          agent_op(target, CMD_STORE, line);
          agent_op(other, CMD_LOAD, line);
        end
        3: begin
          agent_op(other, CMD_STORE, line);
          agent_op(target, CMD_LOAD, line);
        end
        default: begin
          agent_op(other, CMD_LOAD, line);
          agent_op(target, CMD_LOAD, line);
          set_decline(target, 100);
        end
      endcase
      wait_quiet();
      counts_begin();
      clear_snoop_log();
      stash_write_done(round, line, target, full, round);
      wait_handled(line, target);
      wait_quiet();
      check(snoops_on(line, SNP_KILL, target) == 1, $sformatf("%s: the target got %0d kills", what,
                                                              snoops_on(line, SNP_KILL, target)));
      if (round != 1) begin
        check(snoops_on(line, round == 3 ? SNP_RECALL : SNP_KILL, other) == 1,
              $sformatf("%s: the other holder was not snooped once", what));
      end
      check(first_phase_sent(line, target) < stash_log[stash_of(line, target)].sent,
            $sformatf("%s: the stash snoop did not follow the kill", what));
      if (round == 4) begin
        expect_declined(line, target, what);
        expect_uncached(line);
        expect_no_entry(line, what);
      end else begin
        expect_accepted(line, target, what);
      end
      expect_state(other, line, ST_I);
      if (!full) expect_full_strobes(line, what);
      expect_memory_current(line);
      expect_counts(what, round == 4 ? 0 : 1, round == 4 ? 1 : 0, 0);
    end
    set_decline(target, 0);
    drain_caches();
    for (int round = 0; round < 5; round++) expect_memory_current(line_of(86, round + 1));
  endtask

  // Partial stashed writes to owned lines: the owner is recalled, the line is
  // merged and written with every strobe, and the stash fill carries the merge
  //   round 0  target is the M owner
  //   round 1  target is the O owner, with a sharer
  //   round 2  target is the E owner
  //   round 3  another agent is the M owner, so the stash snoop goes with the recall
  static task test_stash_owner_partial();
    int target = 3 % NUM_PORTS;
    int other = 6 % NUM_PORTS;
    stash_setup();
    steady_timing(8, 30);
    for (int round = 0; round < 4; round++) begin
      longint line = line_of(87, round + 1);
      string what = $sformatf("round %0d", round);
      int owner = round == 3 ? other : target;
      int index;
      unique case (round)
        1: begin
          agent_op(target, CMD_STORE, line);
          agent_op(other, CMD_LOAD, line);
        end
        2: agent_op(target, CMD_LOAD, line);
        default: agent_op(owner, CMD_STORE, line);
      endcase
      wait_quiet();
      counts_begin();
      clear_snoop_log();
      stash_write_done(round, line, target, 1'b0);
      wait_handled(line, target);
      wait_quiet();
      index = stash_of(line, target);
      check(snoops_on(line, SNP_RECALL, owner) == 1, $sformatf("%s: the owner got %0d recalls", what,
                                                               snoops_on(line, SNP_RECALL, owner)));
      if (round == 1) check(snoops_on(line, SNP_KILL, other) == 1, $sformatf("%s: the sharer was not killed", what));
      if (round == 3) begin
        check(snoops_on(line, SNP_RECALL, target) + snoops_on(line, SNP_KILL, target) == 0,
              $sformatf("%s: the unlisted target got a first-phase snoop", what));
        check(index >= 0 && stash_log[index].sent < first_phase_sent(line, owner) + 16,
              $sformatf("%s: the stash snoop did not go with the recall of the owner", what));
      end else begin
        check(index >= 0 && first_phase_sent(line, target) < stash_log[index].sent,
              $sformatf("%s: the stash snoop did not follow the recall", what));
      end
      expect_accepted(line, target, what);
      expect_state(owner == target ? other : owner, line, ST_I);
      expect_full_strobes(line, what);
      expect_memory_current(line);
      expect_counts(what, 1, 0, 0);
    end
    drain_caches();
    for (int round = 0; round < 4; round++) expect_memory_current(line_of(87, round + 1));
  endtask

  // Partial stashed writes to lines with no owner: the rest of the line comes
  // from memory, by the speculative read or, with speculative reads off, by a
  // read of the tracker's own
  //   round 0  uncached
  //   round 1  two sharers, neither the target
  //   round 2  uncached, speculative reads off
  //   round 3  uncached, speculative reads off, declined
  static task test_stash_partial_no_owner();
    int target = 4 % NUM_PORTS;
    stash_setup();
    steady_timing(2, 40);
    for (int round = 0; round < 4; round++) begin
      longint line = line_of(88, round + 1);
      string what = $sformatf("round %0d", round);
      int unsigned reads_before;
      if (round == 1) begin
        agent_op(0, CMD_LOAD, line);
        agent_op(1, CMD_LOAD, line);
      end
      wait_quiet();
      if (round >= 2) write_ctrl(CTRL_STASH_EN);
      if (round == 3) set_decline(target, 100);
      counts_begin();
      clear_snoop_log();
      reads_before = u_mem.reads_accepted;
      stash_write_done(round, line, target, 1'b0);
      wait_handled(line, target);
      wait_quiet();
      check(u_mem.reads_accepted == reads_before + 1 && u_mem.last_ar_line == line,
            $sformatf("%s: %0d memory reads for the merge, expected one of the line", what,
                      u_mem.reads_accepted - reads_before));
      if (round == 1) begin
        check(snoops_on(line, SNP_KILL, 0) == 1 && snoops_on(line, SNP_KILL, 1) == 1,
              $sformatf("%s: the sharers were not killed", what));
      end
      if (round == 3) expect_declined(line, target, what);
      else expect_accepted(line, target, what);
      expect_full_strobes(line, what);
      expect_memory_current(line);
      expect_counts(what, round == 3 ? 0 : 1, round == 3 ? 1 : 0, 0);
      write_ctrl(CTRL_RESET);
      set_decline(target, 0);
    end
    drain_caches();
    for (int round = 0; round < 4; round++) expect_memory_current(line_of(88, round + 1));
  endtask

  // Stashed writes that miss in a set whose ways are all valid or busy are
  // dropped and counted, take no victim, and still write the line
  //   round 0  every way valid, whole line
  //   round 1  every way valid, partial write, which then writes its own bytes only
  //   round 2  one way invalid but held by a fetch whose memory data is late
  //   round 3  a hit in the full set keeps its own way and is accepted
  static task test_stash_no_way();
    int set = 'h3a1;
    int target = 1;
    stash_setup();
    steady_timing(2, 30);
    for (int k = 0; k < SET_WAYS; k++) agent_op((k + 2) % NUM_PORTS, CMD_LOAD, set_line(set, k + 1));
    wait_quiet();
    clear_snoop_log();
    for (int round = 0; round < 4; round++) begin
      longint line = set_line(set, SET_WAYS + 1 + round);
      string what = $sformatf("round %0d", round);
      int handle;
      counts_begin();
      if (round == 2) begin
        agent_op(2, CMD_EVICT, set_line(set, 1));
        wait_quiet();
        u_mem.slow_line(set_line(set, 1), 400);
        command(3 % NUM_PORTS, CMD_START_LOAD, set_line(set, 1));
        wait_memory_read(set_line(set, 1));
      end
      if (round == 3) line = set_line(set, 2);
      if (round == 1) begin
        handle = post_stash(round, line, 8, 0, 3, stash_image(), '1, target);
      end else begin
        stash_write(round, line, target, 1'b1, handle);
      end
      expect_okay(handle, what);
      wait_quiet();
      if (round == 3) begin
        expect_accepted(line, target, what);
        expect_counts(what, 1, 0, 0);
      end else begin
        expect_no_stash(line, what);
        expect_uncached(line);
        expect_no_entry(line, what);
        expect_counts(what, 0, 0, 1);
      end
      if (round == 1) expect_strobes(line, u_io.accesses[handle].mask, what);
      check(slot_snoops_in_set(set, SET_WAYS + 4) == 0, $sformatf("%s: a stash took a victim", what));
      check(cached_in_set(set, SET_WAYS + 4) == SET_WAYS, $sformatf("%s: %0d lines of the set cached, %0d ways", what,
                                                                    cached_in_set(set, SET_WAYS + 4), SET_WAYS));
      expect_memory_current(line);
    end
    drain_caches();
  endtask

  // Small build: a target of 8 or more names no agent. The write is logged
  // once as class 6 with its line, runs without its stash and ends OKAY. A
  // refused write has no stash and logs only its own event. With the enable
  // clear the hint is not looked at.
  static task test_stash_target_out_of_range();
    int targets[3] = '{8, 9, 31};
    int handle;
    longint line;
    if (NUM_PORTS > 8) begin
      $display("%s: every target names an agent in the large build", test_name);
      return;
    end
    stash_setup();
    expect_log_empty("at the start");
    foreach (targets[i]) begin
      line = line_of(89, i + 1);
      handle = post_stash(i, line, 0, 1, 5, stash_image(), '1, targets[i]);
      expect_okay(handle, $sformatf("write with target %0d", targets[i]));
      wait_quiet();
      wait_log_level(1, $sformatf("target %0d", targets[i]));
      expect_record($sformatf("target %0d", targets[i]), 6, set_of_line(line), 0, 0, line);
      expect_log_empty($sformatf("target %0d", targets[i]));
      expect_no_stash(line, $sformatf("target %0d", targets[i]));
      expect_uncached(line);
      expect_memory_current(line);
    end

    // Partial: written as an unstashed partial write to an unowned line
    line = line_of(89, 4);
    handle = post_stash(3, line, 4, 0, 2, stash_image(), '1, 12);
    expect_okay(handle, "partial write with target 12");
    wait_quiet();
    wait_log_level(1, "partial write with target 12");
    expect_strobes(line, u_io.accesses[handle].mask, "partial write with target 12");
    expect_record("partial write with target 12", 6, set_of_line(line), 0, 0, line);
    expect_log_empty("partial write with target 12");

    // Refused writes with a hint, in range and not
    for (int k = 0; k < 2; k++) begin
      line = line_of(89, 5 + k);
      handle = post_stash_at(k, (line << LINE_OFFSET_W) + 32, 1, 5, IO_INCR, stash_image(), '1, k == 0 ? 2 : 20);
      u_io.wait_done(handle);
      check(u_io.accesses[handle].resp == IO_SLVERR, $sformatf("refused write %0d answered %0d", k,
                                                               u_io.accesses[handle].resp));
      wait_quiet();
      wait_log_level(1, $sformatf("refused write %0d", k));
      expect_record($sformatf("refused write %0d", k), 6, set_of_line(line), 0, 0, line);
      expect_log_empty($sformatf("refused write %0d", k));
      expect_no_stash(line, $sformatf("refused write %0d", k));
    end

    // Enable clear: the hint is ignored
    write_ctrl(CTRL_SPEC_READ);
    line = line_of(89, 7);
    handle = post_stash(0, line, 0, 1, 5, stash_image(), '1, 9);
    expect_okay(handle, "write with target 9, enable clear");
    wait_quiet();
    repeat (20) @(posedge clk);
    expect_log_empty("write with target 9, enable clear");
    write_ctrl(CTRL_RESET);
    expect_counts("out-of-range targets", 0, 0, 0);
    register_write("INT_STATUS", class_bit(6));
    drain_caches();
  endtask

  // CTRL.STASH_EN is sampled at the AW handshake and nowhere else
  //   round 0  cleared after AW, while the line is busy: the stash still runs
  //   round 1  clear at AW: no stash, not counted, a partial write writes its own bytes
  //   round 2  set again: the stash runs
  //   round 3  set after AW while the line is busy: no stash
  static task test_stash_enable_cleared();
    int holder = 0;
    int target = 2;
    stash_setup();
    expect_ctrl(CTRL_RESET, "out of reset");
    for (int round = 0; round < 4; round++) begin
      longint line = line_of(90, round + 1);
      string what = $sformatf("round %0d", round);
      int handle;
      bit busy = round == 0 || round == 3;
      counts_begin();
      if (round == 1) write_ctrl(CTRL_SPEC_READ);
      if (round == 2) write_ctrl(CTRL_RESET);
      if (round == 3) write_ctrl(CTRL_SPEC_READ);
      if (busy) begin
        u_fabric.hold(CH_RSP_IN, holder);
        command(holder, CMD_START_LOAD, line);
        wait_pending(CH_RSP_IN, holder, -1, int'(RIN_DONE_ACK), "done-ack of the holder");
      end
      if (round == 1) handle = post_stash(round, line, 8, 0, 3, stash_image(), '1, target);
      else stash_write(round, line, target, 1'b1, handle);
      while (stash_writes.size() == 0 || stash_writes[$].line != line) @(posedge clk);
      if (round == 0) write_ctrl(CTRL_SPEC_READ);
      if (round == 3) write_ctrl(CTRL_RESET);
      if (busy) begin
        repeat (40) @(posedge clk);
        check(stashes_on(line) == 0 && !u_io.is_done(handle),
              $sformatf("%s: the write did not wait for the holder", what));
        u_fabric.release_hold(CH_RSP_IN, holder);
      end
      expect_okay(handle, what);
      wait_agent(holder);
      wait_quiet();
      if (round == 0 || round == 2) begin
        expect_accepted(line, target, what);
        expect_counts(what, 1, 0, 0);
      end else begin
        expect_no_stash(line, what);
        expect_uncached(line);
        expect_counts(what, 0, 0, 0);
      end
      if (round == 1) expect_strobes(line, u_io.accesses[handle].mask, what);
      if (busy) check(snoops_on(line, SNP_KILL, holder) == 1, $sformatf("%s: the holder was not killed", what));
      expect_memory_current(line);
    end
    expect_ctrl(CTRL_RESET, "at the end");
    drain_caches();
  endtask

  // Random agent traffic beside the stashed writes. In the large build only
  // twelve agents run, because 32 agents on a small pool keep the I/O port's
  // lines busy for most of the run. The others still answer snoops and take
  // stashes.
  static function agent_knobs_t stash_mix_knobs(int region, int pool, int agent_id);
    agent_knobs_t agent_knobs = random_knobs(region, pool);
    agent_knobs.enable = agent_id < 12;
    return agent_knobs;
  endfunction

  // Random stashed writes from the I/O port, a share of them with targets
  // outside the build, while agents load, store and evict on the same lines
  static task stash_traffic(int region, int pool, int ids, int unsigned pct_write, int unsigned pct_stash, int limit,
                            ref bit running);
    while (running) begin
      if (u_io.outstanding() < limit) begin
        longint line = line_of(region, $urandom_range(pool - 1, 0));
        bit stashed = 1'b0;
        if (chance(pct_write)) stashed = chance(pct_stash);
        if (stashed) begin
          longint unsigned addr;
          int unsigned len;
          int unsigned size;
          int target = $urandom_range(NUM_PORTS - 1, 0);
          u_io.random_shape(line, addr, len, size);
          void'(post_stash_at($urandom_range(ids - 1, 0), addr, len, size, IO_INCR, random_line(),
                              chance(30) ? '1 : {$urandom, $urandom}, target));
        end else begin
          void'(u_io.post_random(line, $urandom_range(ids - 1, 0), pct_write, 5));
        end
      end
      repeat ($urandom_range(6, 1)) @(posedge clk);
    end
  endtask

  // Snoop credit exhaustion: one snoop credit, then stashes with kills, then
  // random traffic, and credits withheld while a stash snoop waits
  static task test_stash_snoop_credits();
    fabric_knobs_t fabric_knobs = random_fabric(12);
    bit running;
    int target = 1;
    fabric_knobs.snp_credit_limit = 1;
    u_fabric.configure(fabric_knobs);
    reset_all(4, 1'b0);
    wait_link_up();
    repeat (20) @(posedge clk);
    stash_setup();
    snoop_buffer_peak = 0;
    snoop_flits_probed = 0;
    snoop_buffer_probe_on = 1'b1;

    // Directed: the target among four sharers, and not listed beside four others
    for (int round = 0; round < 2; round++) begin
      longint line = line_of(91, round + 1);
      for (int a = 0; a < 5; a++) begin
        int sharer = (round == 0 ? a + 1 : a + 2) % NUM_PORTS;
        agent_op(sharer, CMD_LOAD, line);
      end
      wait_quiet();
      counts_begin();
      clear_snoop_log();
      stash_write_done(round, line, target, 1'b1);
      wait_handled(line, target);
      wait_quiet();
      expect_accepted(line, target, $sformatf("round %0d", round));
      expect_counts($sformatf("round %0d", round), 1, 0, 0);
    end

    // Credits withheld once the slice has spent its one credit
    begin
      longint line = line_of(91, 3);
      int handle;
      int index;
      longint resumed;
      agent_op(3, CMD_STORE, line_of(91, 4));
      wait_quiet();
      counts_begin();
      u_fabric.withhold_credits(CH_SNP, 1'b1);
      io_read(0, line_of(91, 4) << LINE_OFFSET_W, 1, 5, IO_INCR, IO_OKAY);
      stash_write(1, line, target, 1'b1, handle);
      repeat (200) @(posedge clk);
      check(stashes_on(line) == 0, "a stash snoop left without a snoop credit");
      resumed = cycle;
      u_fabric.withhold_credits(CH_SNP, 1'b0);
      expect_okay(handle, "stashed write with credits withheld");
      wait_handled(line, target);
      wait_quiet();
      index = stash_of(line, target);
      check(index >= 0 && stash_log[index].sent > resumed, "the stash snoop did not wait for a credit");
      expect_accepted(line, target, "credits withheld");
      expect_counts("credits withheld", 1, 0, 0);
    end

    // Random traffic with one snoop credit and random declines
    counts_begin();
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = stash_mix_knobs(92, 6, a);
      knobs[a].think_max = 12;
      knobs[a].pct_stash_decline = 30;
      command(a, CMD_CONFIGURE);
    end
    running = 1'b1;
    fork
      stash_traffic(92, 6, 4, 80, 90, 8, running);
      begin
        repeat (plusarg_int("CYCLES", NUM_PORTS > 8 ? 12000 : 5000)) @(posedge clk);
        running = 1'b0;
      end
    join
    traffic_off();
    u_io.wait_idle();
    wait_quiet();
    snoop_buffer_probe_on = 1'b0;
    $display("%s: %0d snoops, %0d of them stash snoops, with at most %0d snoop credit held or snoop flit in the fabric",
             test_name, snoop_flits_probed, port_accepts() + port_declines(), snoop_buffer_peak);
    check(snoop_buffer_peak == 1, $sformatf("snoop credits held and snoop flits in the fabric reached %0d",
                                            snoop_buffer_peak));
    expect_counts("random traffic", port_accepts(), port_declines(), -1);
    check(port_accepts() + port_declines() > 20, "too few stash snoops to mean anything");
    decline_all(0);
    sweep_pool(92, 6);
    drain_caches();
    for (int k = 0; k < 6; k++) expect_memory_current(line_of(92, k));
  endtask

  // A reset in mid-stash resets everything. Each round holds the stash at
  // another point: the stash snoop, the fill, the done-ack. A stashed write
  // and a read are offered in the first cycle after the reset and held until
  // link-up, and STASH_EN comes back set.
  static task test_stash_reset_mid();
    for (int round = 0; round < 3; round++) begin
      int region = 93 + 2 * round;
      longint line = line_of(region, 16);
      longint probe_line = line_of(region + 1, 1);
      int target = (round + 1) % NUM_PORTS;
      int handle;
      int probe;
      int answered;
      bit running;
      longint counts[3];
      stash_setup();
      u_fabric.configure(random_fabric(6));
      u_mem.configure(random_memory());
      for (int a = 0; a < NUM_PORTS; a++) begin
        knobs[a] = stash_mix_knobs(region, 6, a);
        knobs[a].pct_stash_decline = 20;
        command(a, CMD_CONFIGURE);
      end
      running = 1'b1;
      fork
        stash_traffic(region, 6, 4, 70, 60, 6, running);
        begin
          repeat (800 + $urandom % 800) @(posedge clk);
          running = 1'b0;
        end
      join

      // The directed stash, on a line outside the random pool, held in the
      // fabric at the round's point. The traffic settles first, because a
      // held snoop or answer of the target would stall the accesses that the
      // stashed write waits behind.
      traffic_off();
      u_io.wait_idle();
      wait_quiet();
      set_decline(target, 0);
      unique case (round)
        0: u_fabric.hold(CH_SNP, target);
        1: u_fabric.hold(CH_DAT_OUT, target);
        default: u_fabric.hold_op(CH_RSP_IN, int'(RIN_DONE_ACK));
      endcase
      stash_write(0, line, target, 1'b1, handle);
      unique case (round)
        0: wait_pending(CH_SNP, target, line, int'(SNP_STASH), "stash snoop");
        1: wait_pending(CH_DAT_OUT, target, line, int'(DOUT_FILL), "stash fill");
        default: wait_pending(CH_RSP_IN, target, -1, int'(RIN_DONE_ACK), "stash done-ack");
      endcase
      if (round == 1) write_ctrl(CTRL_SPEC_READ);

      // Traffic again around the held stash, then the reset
      for (int a = 0; a < NUM_PORTS; a++) begin
        knobs[a].enable = a < 12;
        command(a, CMD_CONFIGURE);
      end
      running = 1'b1;
      fork
        stash_traffic(region, 6, 4, 70, 60, 6, running);
        begin
          repeat (200 + $urandom % 300) @(posedge clk);
          running = 1'b0;
        end
      join
      traffic_off();

      answered = u_io.probes_done;
      u_io.probe_write = 1'b1;
      reset_all(4 + 3 * round, 1'b1);
      @(posedge clk);
      u_fabric.clear_hooks();
      clear_stash_log();
      probe = post_stash(2, probe_line, 0, 1, 5, stash_image(), '1, target);
      check(u_io.outstanding() == 3, $sformatf("%0d I/O accesses offered after the reset, expected 3",
                                               u_io.outstanding()));
      wait_link_up();
      u_io.wait_idle();
      check(u_io.probes_done == answered + 2, "probes answered after link-up");
      expect_okay(probe, "stashed write offered after the reset");
      wait_handled(probe_line, target);
      wait_quiet();
      expect_ctrl(CTRL_RESET, $sformatf("round %0d: after the reset", round));
      expect_accepted(probe_line, target, $sformatf("round %0d: after the reset", round));
      read_stash_counters(counts);
      check(counts[STASH_ACCEPTED] == 1 && counts[STASH_DECLINED] == 0 && counts[STASH_DROPPED] == 0,
            $sformatf("round %0d: stash counters read %0d, %0d, %0d after the reset and one stash", round,
                      counts[0], counts[1], counts[2]));
      counter_base = '{0, 0, 0};
      model_base = '{0, 0, 0};
      expect_counts($sformatf("round %0d: after the reset", round), 1, 0, 0);
      u_io.forget_done();
    end
    drain_caches();
  endtask

  // I/O write sequences stashed into the poller, which must still see them in
  // order. One poller is the target of every write and declines a share of
  // them, the other is never the target.
  static task post_stash_sequence_write(longint line, longint unsigned value, int shape, int target);
    line_data_t image = random_line();
    image[128+:64] = value;
    unique case (shape % 3)
      0: void'(post_stash(5, line, 0, 1, 5, image, '1, target));
      1: void'(post_stash(5, line, 16, 0, 3, image, '1, target));
      default: void'(post_stash(5, line, 16, 3, 1, image, 64'h0000_0000_00ff_0000 | {$urandom, $urandom}, target));
    endcase
  endtask

  static task test_stash_io_ordering();
    int rounds = plusarg_int("ROUNDS", 40);
    int data_lines = 4;
    int poller = 1;
    int watcher = NUM_PORTS - 2;
    longint flag = line_of(99, 0);
    longint data_base = line_of(99, 1);
    stash_setup();
    u_fabric.configure(random_fabric(8));
    u_io.bready_pct = 60;
    set_decline(poller, 25);
    for (int d = 0; d <= data_lines; d++) begin
      line_data_t image = random_line();
      image[128+:64] = 0;
      io_write(5, line_of(99, d) << LINE_OFFSET_W, 1, 5, IO_INCR, image, '1, IO_OKAY);
    end
    fork
      begin
        for (int k = 1; k <= rounds; k++) begin
          for (int d = 0; d < data_lines; d++) begin
            while (u_io.outstanding() >= 10) @(posedge clk);
            post_stash_sequence_write(data_base + d * STRIDE, k, k + d, poller);
          end
          while (u_io.outstanding() >= 10) @(posedge clk);
          post_stash_sequence_write(flag, k, k % 2, poller);
        end
      end
      poll_flag(poller, flag, data_base, data_lines, rounds);
      poll_flag(watcher, flag, data_base, data_lines, rounds);
    join
    u_io.wait_idle();
    wait_quiet();
    $display("%s: %0d rounds, %0d polls, %0d stash snoops, %0d accepted, %0d declined", test_name, rounds, io_polls,
             port_accepts() + port_declines(), port_accepts(), port_declines());
    check(io_polls > rounds / 4, "the agents polled too rarely to mean anything");
    check(port_accepts() > 0 && port_declines() > 0, "the poller accepted no stash or declined none");
    foreach (stash_log[i]) check(stash_log[i].target == poller, "a stash snoop went to an agent that was not named");
    expect_counts("sequences", port_accepts(), port_declines(), -1);
    set_decline(poller, 0);
    drain_caches();
  endtask

  // How many stashes a random run accepts and declines depends on how busy the
  // targets happen to be, so a run that falls short of its minimum is topped
  // up at the quiet slice with stashed writes whose target must accept or
  // must decline
  static task stash_top_up(int pool, int min_accepts, int min_declines);
    for (int k = 0; k < 4 * (min_accepts + min_declines); k++) begin
      bit decline;
      int target = k % NUM_PORTS;
      if (port_accepts() >= min_accepts && port_declines() >= min_declines) break;
      decline = port_declines() < min_declines && (port_accepts() >= min_accepts || k % 2 == 1);
      set_decline(target, decline ? 100 : 0);
      stash_write_done(0, line_of(100, k % pool), target, 1'b1, k);
      wait_quiet();
    end
  endtask

  // Agents and the I/O port on one pool of lines, with random stash hints and
  // random declines
  static task test_stash_random_mix();
    int pool = plusarg_int("POOL", 8);
    int cycles = plusarg_int("CYCLES", 8000);
    bit running;
    stash_setup();
    u_fabric.configure(random_fabric(plusarg_int("DELAY", 12)));
    u_mem.configure(random_memory());
    u_io.bready_pct = 70;
    u_io.rready_pct = 70;
    u_io.gap_pct = 20;
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = stash_mix_knobs(100, pool, a);
      knobs[a].pct_load = 40;
      knobs[a].pct_store = 30;
      knobs[a].pct_evict = 20;
      knobs[a].pct_atomic = 10;
      knobs[a].pct_stash_decline = $urandom_range(60, 0);
      command(a, CMD_CONFIGURE);
    end
    running = 1'b1;
    fork
      stash_traffic(100, pool, 6, 60, 70, 8, running);
      begin
        repeat (cycles) @(posedge clk);
        running = 1'b0;
      end
    join
    traffic_off();
    u_io.wait_idle();
    wait_quiet();
    $display("%s: %0d I/O writes, %0d I/O reads, %0d refused, %0d stash snoops, %0d accepted, %0d declined", test_name,
             u_io.writes_done, u_io.reads_done, u_io.refused_done, port_accepts() + port_declines(), port_accepts(),
             port_declines());
    stash_top_up(pool, plusarg_int("MIN_ACCEPTS", 10), 10);
    expect_counts("random mix", port_accepts(), port_declines(), -1);
    check(port_accepts() >= plusarg_int("MIN_ACCEPTS", 10) && port_declines() >= 10,
          $sformatf("%0d accepts and %0d declines, too few to mean anything", port_accepts(), port_declines()));
    decline_all(0);
    sweep_pool(100, pool);
    drain_caches();
    for (int k = 0; k < pool; k++) expect_memory_current(line_of(100, k));
  endtask

  // A stashed write to an idle line at an idle slice. Cycle 0 is the cycle in
  // which the bridge offers the write to the request lane.
  static task measure_stash(int target, longint line, bit full, bit shared, output longint snoop_cycle,
                            output longint fill_from_aw);
    int handle;
    int index;
    longint offered;
    longint aw;
    longint first;
    string kind;
    if (full) kind = "whole-line write";
    else kind = "partial write";
    if (shared) kind = {kind, " to a line with an E owner"};
    if (shared) agent_op((target + 1) % NUM_PORTS, CMD_LOAD, line);
    wait_quiet();
    repeat (300) @(posedge clk);
    clear_snoop_log();
    io_request_probe = 1'b1;
    stash_write_done(0, line, target, full);
    wait_handled(line, target);
    io_request_probe = 1'b0;
    index = stash_of(line, target);
    aw = stash_writes[stash_log[index].write].aw;
    check(io_request_seen.exists(line), $sformatf("line 0x%0h: the bridge's request was not seen", line));
    offered = io_request_seen.exists(line) ? io_request_seen[line] : aw;
    first = snoop_log[line][0].cycle;
    snoop_cycle = stash_log[index].sent - offered;
    fill_from_aw = stash_log[index].fill_delivered - aw;
    $display("%s: stash to agent %0d, %s, line 0x%0h: first snoop at cycle %0d, stash snoop at cycle %0d", test_name,
             target, kind, line, first - offered, snoop_cycle);
    $display("%s: stash to agent %0d, %s, line 0x%0h: %0d cycles from AW to the first fill beat at the target, %0d from AW to BRESP, %0d from AW to the request",
             test_name, target, kind, line, fill_from_aw, stash_writes[stash_log[index].write].bresp - aw,
             offered - aw);
    check(first - offered <= 6, $sformatf("line 0x%0h: first snoop at cycle %0d, target 6", line, first - offered));
    if (!shared) begin
      check(snoop_log[line][0].op == SNP_STASH, $sformatf("line 0x%0h: the first snoop is not the stash", line));
    end
    expect_accepted(line, target, $sformatf("line 0x%0h", line));
  endtask

  static task test_stash_latency_idle();
    mem_knobs_t mem_knobs = mem_default_knobs();
    longint snoop_cycle;
    longint fill_cycles;
    longint worst_full = 0;
    longint worst_partial = 0;
    stash_setup();
    mem_knobs.fixed = 1'b1;
    mem_knobs.fixed_latency = 20;
    u_mem.configure(mem_knobs);
    for (int round = 0; round < 3; round++) begin
      int target = (5 * round + 3) % NUM_PORTS;
      measure_stash(target, line_of(101, 4 * round + 1), 1'b1, 1'b0, snoop_cycle, fill_cycles);
      if (fill_cycles > worst_full) worst_full = fill_cycles;
      measure_stash(target, line_of(101, 4 * round + 2), 1'b0, 1'b0, snoop_cycle, fill_cycles);
      if (fill_cycles > worst_partial) worst_partial = fill_cycles;
      measure_stash(target, line_of(101, 4 * round + 3), 1'b1, 1'b1, snoop_cycle, fill_cycles);
    end
    $display("%s: AW to the target's first fill beat at most %0d cycles for a whole line, %0d for a partial write (memory latency 20, fabric delay 1)",
             test_name, worst_full, worst_partial);
    expect_counts("latency", 9, 0, 0);
    drain_caches();
  endtask

  // The throughput run with stashed whole-line writes from the I/O port into
  // random agents, a figure without a target. The writes come about one per
  // 40 cycles, because the 16 AXI write slots at 100 cycles carry 0.16 writes
  // a cycle and the flushes of the agents' own traffic already take 0.125.
  static task test_throughput_stash_mix();
    int writes = 0;
    bit running = 1'b1;
    bit stash = plusarg_int("STASH", 1) != 0;
    int decline = plusarg_int("DECLINE", 0);
    stash_setup();
    stash_idle_owed = 0;
    stash_idle_both_owed = 0;
    stash_fills_probed = 0;
    fill_idle_owed = 0;
    fill_idle_stash_asking = 0;
    fill_idle_after_grant = 0;
    stash_read_asks = 0;
    stash_read_refusals = 0;
    fork
      run_throughput(plusarg_int("OUTSTANDING", 4), 0, 1'b0);
      begin
        repeat (20) @(posedge clk);
        for (int a = 0; a < NUM_PORTS; a++) begin
          knobs[a].pct_stash_decline = decline;
          command(a, CMD_CONFIGURE);
        end
      end
      while (running) begin
        if (u_io.outstanding() < plusarg_int("IO_OUTSTANDING", 4)) begin
          longint line = line_of(102, $urandom_range(4095, 0));
          void'(u_io.post_write(writes % 8, line << LINE_OFFSET_W, 1, 5, IO_INCR, random_line(), '1, stash,
                                $urandom_range(NUM_PORTS - 1, 0)));
          writes++;
        end
        repeat ($urandom_range(plusarg_int("IO_GAP", 80), 1)) @(posedge clk);
        if (!port_probe_on && probe_cycles != 0) running = 1'b0;
      end
    join
    $display("%s: %0d stashed writes posted, %0d stash snoops, %0d accepted, %0d declined, %0d stash fills in the window",
             test_name, writes, port_accepts() + port_declines(), port_accepts(), port_declines(), stash_fills_probed);
    $display("%s: outbound data link idle in %0d cycles while a stash fill was owed, %0d of them with an agent's fill owed too",
             test_name, stash_idle_owed, stash_idle_both_owed);
    $display("%s: outbound data link idle in %0d cycles while an agent's fill was owed: %0d with a stash fill asking for the read port and refused, %0d in the two cycles after a stash fill's grant, %0d otherwise",
             test_name, fill_idle_owed, fill_idle_stash_asking, fill_idle_after_grant,
             fill_idle_owed - fill_idle_stash_asking - fill_idle_after_grant);
    $display("%s: stash fills asked for the write-back array's read port in %0d cycles, refused in %0d", test_name,
             stash_read_asks, stash_read_refusals);
    traffic_off();
    u_io.wait_idle();
    wait_quiet();
    expect_counts("throughput", port_accepts(), port_declines(), -1);
  endtask

  // Recovery in the first phase: a lost directory field or a retired way
  // sends recover to every agent, and the stash snoop waits for the target's
  // recover answer. The stash goes on only if a way was taken.
  //   round 0  shared-by-all line, accepted
  //   round 1  shared-by-all line, declined
  //   round 2  miss in a set with a fresh retired way, with room: accepted
  //   round 3  miss in a full set with a fresh retired way: dropped
  static task test_stash_on_lost_directory();
    int target = 2;
    stash_setup();
    for (int round = 0; round < 4; round++) begin
      int set = error_set(20 + round);
      longint line = set_line(set, 1);
      longint beside = set_line(set, 2);
      longint stashed = round < 2 ? line : set_line(set, SET_WAYS + 1);
      string what = $sformatf("round %0d", round);
      int way;
      int handle;
      if (round < 2) begin
        agent_op(3, CMD_LOAD, beside);
        agent_op(0, round == 0 ? CMD_LOAD : CMD_STORE, line);
        settle();
        lose_directory(line, set, 1, CMD_LOAD, 4, beside);
      end else begin
        int lines = round == 2 ? 2 : SET_WAYS;
        for (int k = 1; k <= lines; k++) agent_op((k + 3) % NUM_PORTS, CMD_LOAD, set_line(set, k));
        settle();
        way_of(line, way);
        sph_home_allow_recover_set(set);
        arm_injection(set, way, double_flip(0), '0);
        agent_op(1, CMD_LOAD, line);
        wait_injected("tag double error");
        settle();
      end
      counts_begin();
      clear_snoop_log();
      set_decline(target, round == 1 ? 100 : 0);
      stash_write(round, stashed, target, 1'b1, handle);
      expect_okay(handle, what);
      if (round != 3) wait_handled(stashed, target);
      wait_quiet();
      check(snoops_on(stashed, SNP_RECOVER) == NUM_PORTS,
            $sformatf("%s: %0d recover snoops, %0d agents", what, snoops_on(stashed, SNP_RECOVER), NUM_PORTS));
      if (round >= 2) begin
        wait_log_level(1, what);
        expect_record(what, 2, set, way, 0, 0);
        register_write("INT_STATUS", class_bit(2));
      end else begin
        check(sph_home_recovers(line) == 1, $sformatf("%s: line recovered more than once", what));
      end
      unique case (round)
        1: expect_declined(stashed, target, what);
        3: expect_no_stash(stashed, what);
        default: begin
          check(first_phase_sent(stashed, target) < stash_log[stash_of(stashed, target)].sent,
                $sformatf("%s: the stash snoop did not follow the target's recover", what));
          expect_accepted(stashed, target, what);
        end
      endcase
      expect_counts(what, round == 0 || round == 2 ? 1 : 0, round == 1 ? 1 : 0, round == 3 ? 1 : 0);
      expect_memory_current(stashed);
      register_write("INT_STATUS", class_bit(1));
    end
    set_decline(target, 0);
    drain_caches();
  endtask

endclass

`SPH_TB_TEST("stash_accept", begin StashTests::test_stash_accept(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_decline", begin StashTests::test_stash_decline(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_target_in_flight", begin StashTests::test_stash_target_in_flight(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_target_parked", begin StashTests::test_stash_target_parked(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_target_waiting", begin StashTests::test_stash_target_waiting(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_target_refused", begin StashTests::test_stash_target_refused(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_evict_crossing_kill", begin StashTests::test_stash_evict_crossing_kill(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_count_mode", begin StashTests::test_stash_count_mode(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_bresp_before_accept", begin StashTests::test_stash_bresp_before_accept(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_listed_sharer", begin StashTests::test_stash_listed_sharer(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_owner_partial", begin StashTests::test_stash_owner_partial(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_partial_no_owner", begin StashTests::test_stash_partial_no_owner(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_no_way", begin StashTests::test_stash_no_way(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_target_out_of_range", begin StashTests::test_stash_target_out_of_range(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_enable_cleared", begin StashTests::test_stash_enable_cleared(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_snoop_credits", begin StashTests::test_stash_snoop_credits(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_reset_mid", begin StashTests::test_stash_reset_mid(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_io_ordering", begin StashTests::test_stash_io_ordering(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_random_mix", begin StashTests::test_stash_random_mix(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_latency_idle", begin StashTests::test_stash_latency_idle(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("throughput_stash_mix", begin StashTests::test_throughput_stash_mix(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("stash_on_lost_directory", begin StashTests::test_stash_on_lost_directory(); u_io.wait_idle(); u_io.forget_done(); end)
