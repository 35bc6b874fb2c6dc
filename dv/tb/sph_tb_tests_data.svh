// Data-source, done-ack and write-back buffer tests, included in sph_tb_tests.svh

localparam int AXI_WRITE_SLOTS = 16;

// Memory writes at the AXI port, per line and in flight
longint line_of_awid[int];
int     writes_to_line[longint];
int     flushes_open[longint];
int     flushes_open_peak[longint];
int     writes_in_flight;
int     writes_in_flight_peak;

always @(posedge clk) begin
  if (!rst_n) begin
    line_of_awid.delete();
    flushes_open.delete();
    writes_in_flight = 0;
  end else begin
    if (dat_in_valid && !junk && dat_in_flit.beat == 1'b0 && dat_in_flit.op == DIN_FLUSH) begin
      longint line;
      line = longint'(dat_in_flit.line);
      flushes_open[line] = flushes_open.exists(line) ? flushes_open[line] + 1 : 1;
      if (!flushes_open_peak.exists(line) || flushes_open[line] > flushes_open_peak[line]) begin
        flushes_open_peak[line] = flushes_open[line];
      end
    end
    if (awvalid && awready) begin
      longint line;
      line = longint'(awaddr >> LINE_OFFSET_W);
      line_of_awid[int'(awid)] = line;
      writes_to_line[line] = writes_to_line.exists(line) ? writes_to_line[line] + 1 : 1;
      writes_in_flight++;
      if (writes_in_flight > writes_in_flight_peak) writes_in_flight_peak = writes_in_flight;
    end
    if (bvalid && bready) begin
      writes_in_flight--;
      if (line_of_awid.exists(int'(bid))) begin
        longint line;
        line = line_of_awid[int'(bid)];
        if (flushes_open.exists(line) && flushes_open[line] > 0) flushes_open[line]--;
      end
    end
  end
end

// Home ids on the links, in order, for the tests that follow one name
typedef enum int {
  NAME_SNOOP,
  NAME_FORWARD,
  NAME_FILL,
  NAME_UPGRADED,
  NAME_DONE_ACK
} name_kind_e;

typedef struct {
  longint     cycle;
  name_kind_e kind;
  int         hid;
  longint     line;
  int         agent;
} name_event_t;

bit          name_log_on = 1'b0;
name_event_t name_log[$];

always @(posedge clk) begin
  if (rst_n && name_log_on) begin
    if (snp_valid) begin
      name_log.push_back('{cycle, NAME_SNOOP, int'(snp_flit.hid), longint'(snp_flit.line), int'(snp_flit.dst)});
    end
    if (snp_valid && snp_flit.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED}) begin
      name_log.push_back('{cycle, NAME_FORWARD, int'(snp_flit.ack_hid), longint'(snp_flit.line), int'(snp_flit.dst)});
    end
    if (dat_out_valid && dat_out_flit.beat == 1'b0) begin
      name_log.push_back('{cycle, NAME_FILL, int'(dat_out_flit.hid), longint'(dat_out_flit.line),
                           int'(dat_out_flit.dst)});
    end
    if (rsp_out_valid && rsp_out_flit.op == ROUT_UPGRADED) begin
      name_log.push_back('{cycle, NAME_UPGRADED, int'(rsp_out_flit.hid), longint'(rsp_out_flit.line),
                           int'(rsp_out_flit.dst)});
    end
    if (rsp_in_valid && !junk && rsp_in_flit.op == RIN_DONE_ACK) begin
      name_log.push_back('{cycle, NAME_DONE_ACK, int'(rsp_in_flit.hid), -1, int'(rsp_in_flit.src)});
    end
  end
end

class DataTests extends IoTests;

  // Fixed delays everywhere, so that a release from the fabric lands on a known cycle
  static task steady_timing(int unsigned fabric_delay, int unsigned memory_latency);
    fabric_knobs_t fabric_knobs = fabric_default_knobs();
    mem_knobs_t mem_knobs = mem_default_knobs();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fabric_knobs.delay_min[c] = fabric_delay;
      fabric_knobs.delay_max[c] = fabric_delay;
    end
    u_fabric.configure(fabric_knobs);
    mem_knobs.fixed = 1'b1;
    mem_knobs.fixed_latency = memory_latency;
    u_mem.configure(mem_knobs);
  endtask

  static task wait_until(longint target);
    while (cycle < target) @(posedge clk);
  endtask

  // A new read of the line on AXI, and the testbench cycle it was seen in
  static task wait_new_read(longint line, int unsigned reads_before, output longint seen, input string what,
                            input int timeout = 2000);
    int waited = 0;
    while (!(u_mem.reads_accepted > reads_before && u_mem.last_ar_line == line)) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: no %s of line 0x%0h", test_name, what, line);
    end
    seen = cycle;
  endtask

  static task wait_writes_in_flight(int target, int timeout = 8000);
    int waited = 0;
    while (writes_in_flight < target) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        $fatal(1, "%s: %0d of %0d memory writes in flight after %0d cycles", test_name, writes_in_flight, target,
               timeout);
      end
    end
  endtask

  // No done-ack entry named or held, and none held past its bound
  static task expect_done_acks_clear(string what);
    int held = 0;
    wait_quiet();
    foreach (u_home_check.done_acks[d]) held += int'(u_home_check.done_acks[d].busy);
    check(done_ack_named.num() == 0,
          $sformatf("%s: %0d done-ack names sent and not acknowledged", what, done_ack_named.num()));
    check(held == 0, $sformatf("%s: %0d done-ack entries still hold their line", what, held));
    check(u_home_check.bound_errors == 0,
          $sformatf("%s: %0d entries held past their bound", what, u_home_check.bound_errors));
  endtask

  static task report_done_ack_hold();
    $display("%s: longest done-ack entry hold %0d cycles, bound %0d", test_name, u_home_check.max_done_ack_age,
             u_home_check.done_ack_bound());
  endtask

  static function int memory_writes_of(longint line);
    return writes_to_line.exists(line) ? writes_to_line[line] : 0;
  endfunction

  // Name that a forward for the line carried, or -1
  static function int forward_name(longint line, int owner);
    for (int i = name_log.size() - 1; i >= 0; i--) begin
      if (name_log[i].kind == NAME_FORWARD && name_log[i].line == line && name_log[i].agent == owner) begin
        return name_log[i].hid;
      end
    end
    return -1;
  endfunction

  // Name of the last done-ack from the agent, or -1
  static function int done_ack_name(int agent_id);
    for (int i = name_log.size() - 1; i >= 0; i--) begin
      if (name_log[i].kind == NAME_DONE_ACK && name_log[i].agent == agent_id) return name_log[i].hid;
    end
    return -1;
  endfunction

  // A home fill that replaces a forward carries the forward's name, and the
  // requester's done-ack carries the name of its completion
  static task expect_one_name(int requester, longint line, int owner, string what);
    int index = completion_of(requester);
    int forward = forward_name(line, owner);
    int name;
    if (index < 0) return;
    name = u_monitor.watch_completions[index].op == int'(DOUT_FORWARD) ? forward :
        u_monitor.watch_completions[index].hid;
    if (u_monitor.watch_completions[index].op == int'(DOUT_FILL) && forward >= 0) begin
      check(name == forward, $sformatf("%s: the forward named %0d and the fill that replaced it %0d", what, forward,
                                       name));
    end
    check(done_ack_name(requester) == name, $sformatf("%s: done-ack named %0d, the completion %0d", what,
                                                      done_ack_name(requester), name));
  endtask

  // Stale fill window. The requester's speculative read is out, and the data
  // that replaces it (the owner's flush, its forward, or snoop data for the
  // tracker) or the owner's eviction arrives a chosen number of cycles before
  // or after the memory data. Each round moves that arrival by one cycle.
  // Kinds:
  //   0  M owner's flush crosses the forward of a fetch-shared
  //   1  M owner's flush crosses the forward of a fetch-owned
  //   2  forward of a fetch-shared reaches the M owner
  //   3  snoop of the O owner under a fetch-owned, with a sharer
  //   4  O owner's flush under a fetch-owned, with a sharer
  //   5  E owner's drop crosses the forward of a fetch-shared
  //   6  E owner forwards, then drops, and the drop overtakes its forward-done
  //   7  M owner forwards, then flushes, and the flush overtakes its forward-done
  static task fill_race_round(int kind, int offset, longint line, int unsigned latency);
    int a = 0;
    int b = 1;
    int c = 2;
    int d = 3 % NUM_PORTS;
    int unsigned reads_before;
    longint read_seen;
    bit owned = kind == 1 || kind == 3 || kind == 4;
    bit with_sharer = kind == 3 || kind == 4;
    bit clean = kind == 5 || kind == 6;
    bit forwards_first = kind == 6 || kind == 7;
    channel_e held_channel;

    case (kind)
      2, 3: held_channel = CH_SNP;
      5, 6: held_channel = CH_REQ;
      default: held_channel = CH_DAT_IN;
    endcase

    if (clean) agent_op(a, CMD_LOAD, line);
    else agent_op(a, CMD_STORE, line);
    if (with_sharer) agent_op(c, CMD_LOAD, line);
    wait_quiet();
    clear_watch(line);
    name_log.delete();
    name_log_on = 1'b1;

    u_fabric.hold(held_channel, a);
    if (forwards_first) u_fabric.hold(CH_RSP_IN, a);
    if (held_channel != CH_SNP && !forwards_first) begin
      command(a, CMD_START_EVICT, line);
      wait_pending(held_channel, a, line, -1, "eviction in the fabric");
    end
    reads_before = u_mem.reads_accepted;
    command(b, owned ? CMD_START_STORE : CMD_START_LOAD, line);
    wait_new_read(line, reads_before, read_seen, "speculative read");
    if (forwards_first) begin
      wait_pending(CH_RSP_IN, a, -1, int'(RIN_FWD_DONE), "forward-done in the fabric");
      command(b, CMD_WAIT_IDLE);
      wait_agent(b);
      command(a, CMD_START_EVICT, line);
      wait_pending(held_channel, a, line, -1, "eviction in the fabric");
    end
    wait_until(read_seen + longint'(latency) + longint'(offset));
    u_fabric.release_hold(held_channel, a);
    if (forwards_first) begin
      repeat (30) @(posedge clk);
      u_fabric.release_hold(CH_RSP_IN, a);
    end
    wait_quiet();

    check(completions_to(b) == 1, $sformatf("kind %0d offset %0d: agent %0d got %0d completions", kind, offset, b,
                                           completions_to(b)));
    if (forwards_first || kind == 2) begin
      check(completion_of(b) >= 0 && u_monitor.watch_completions[completion_of(b)].op == int'(DOUT_FORWARD),
            $sformatf("kind %0d offset %0d: the requester was not served by the forward", kind, offset));
    end
    expect_one_name(b, line, a, $sformatf("kind %0d offset %0d", kind, offset));
    name_log_on = 1'b0;
    if (owned) expect_state(b, line, ST_M);
    else expect_held(b, line);
    expect_state(a, line, kind == 2 ? ST_O : ST_I);
    if (with_sharer) expect_state(c, line, ST_I);
    agent_op(d, CMD_LOAD, line);
    expect_done_acks_clear($sformatf("kind %0d offset %0d", kind, offset));
  endtask

  // An I/O read copies the line from its M owner, which then stores and
  // flushes, so the flush reaches the tracker whose slot holds the copy while
  // the copy waits to be read out. Both answers wait in the fabric and are
  // let go on chosen cycles: the copy a number of cycles before the memory
  // data of the speculative read, which the copy made unused, and the flush a
  // number of cycles after the copy.
  static task io_copy_race_round(int copy_offset, int flush_delay, longint line, int unsigned latency);
    int a = 0;
    int d = 3 % NUM_PORTS;
    int handle;
    int unsigned reads_before;
    longint read_seen;

    agent_op(a, CMD_STORE, line);
    wait_quiet();
    u_fabric.hold_op(CH_DAT_IN, int'(DIN_SNOOP_DATA));
    u_fabric.hold_op(CH_DAT_IN, int'(DIN_FLUSH));
    reads_before = u_mem.reads_accepted;
    handle = u_io.post_read(0, line << LINE_OFFSET_W, 1, 5, IO_INCR);
    wait_new_read(line, reads_before, read_seen, "speculative read of the I/O read");
    wait_pending(CH_DAT_IN, a, line, int'(DIN_SNOOP_DATA), "copy answer in the fabric");
    agent_op(a, CMD_STORE, line);
    command(a, CMD_START_EVICT, line);
    wait_pending(CH_DAT_IN, a, line, int'(DIN_FLUSH), "flush in the fabric");
    wait_until(read_seen + longint'(latency) + longint'(copy_offset) - 1);
    u_fabric.release_op(CH_DAT_IN, int'(DIN_SNOOP_DATA));
    wait_until(read_seen + longint'(latency) + longint'(copy_offset + flush_delay) - 1);
    u_fabric.release_op(CH_DAT_IN, int'(DIN_FLUSH));
    u_io.wait_done(handle);
    check(u_io.accesses[handle].done && u_io.accesses[handle].resp == IO_OKAY,
          $sformatf("copy at %0d, flush %0d later: I/O read answered %0d", copy_offset, flush_delay,
                    u_io.accesses[handle].resp));
    wait_quiet();
    expect_state(a, line, ST_I);
    expect_flushed(line);
    agent_op(d, CMD_LOAD, line);
    u_io.forget_done();
  endtask

  // A sharer drops its copy while an I/O read of the line waits for its data,
  // so the read's tracker absorbs the drop. In round 0 the read waits for
  // memory, in round 1 for an O owner's copy, held in the fabric. The snoop
  // filter must no longer list the sharer, and a later writer must not kill it.
  static task test_io_read_absorbs_drop();
    int owner = 3;
    int sharer = 2;
    int other = 5 % NUM_PORTS;
    int writer = 1;
    io_setup();
    steady_timing(1, 200);
    for (int round = 0; round < 2; round++) begin
      for (int delay = 0; delay < 4; delay++) begin
        longint line = line_of(64, 8 * round + delay + 1);
        int handle;
        int unsigned reads_before;
        longint read_seen;

        if (round == 0) begin
          agent_op(sharer, CMD_LOAD, line);
          agent_op(other, CMD_LOAD, line);
        end else begin
          agent_op(owner, CMD_STORE, line);
          agent_op(sharer, CMD_LOAD, line);
          u_fabric.hold_op(CH_DAT_IN, int'(DIN_SNOOP_DATA));
        end
        wait_quiet();
        clear_snoop_log();
        reads_before = u_mem.reads_accepted;
        handle = u_io.post_read(0, line << LINE_OFFSET_W, 1, 5, IO_INCR);
        wait_new_read(line, reads_before, read_seen, "memory read of the I/O read");
        if (round == 1) wait_pending(CH_DAT_IN, owner, line, int'(DIN_SNOOP_DATA), "copy answer in the fabric");
        repeat (3 * delay) @(posedge clk);
        command(sharer, CMD_START_EVICT, line);
        if (round == 1) begin
          repeat (20) @(posedge clk);
          u_fabric.release_op(CH_DAT_IN, int'(DIN_SNOOP_DATA));
        end
        u_io.wait_done(handle);
        check(u_io.accesses[handle].resp == IO_OKAY, $sformatf("round %0d: I/O read answered SLVERR", round));
        wait_quiet();
        expect_state(sharer, line, ST_I);
        agent_op(writer, CMD_STORE, line);
        check(snoops_on(line, SNP_KILL, sharer) == 0,
              $sformatf("round %0d, drop %0d cycles after the read: the dropped sharer was killed again", round,
                        3 * delay));
        u_io.forget_done();
      end
    end
    drain_caches();
  endtask

  // Memory sends the two beats of a read back to back or up to three cycles apart
  static task test_stale_fill_window();
    int unsigned latency = 40;
    int rounds = 0;
    steady_timing(1, latency);
    for (int gap = 0; gap < 4; gap++) begin
      u_mem.read_beat_gap = gap;
      for (int link_gap = 0; link_gap < 2; link_gap++) begin
        u_fabric.home_beat_gap = link_gap;
        for (int copy_offset = -16; copy_offset <= -2; copy_offset++) begin
          for (int flush_delay = 1; flush_delay <= 8; flush_delay++) begin
            io_copy_race_round(copy_offset, flush_delay,
                               line_of(90 + 2 * gap + link_gap, 16 * (copy_offset + 16) + flush_delay), latency);
            rounds++;
          end
        end
      end
      u_fabric.home_beat_gap = 0;
      for (int kind = 0; kind < 8; kind++) begin
        for (int offset = -16; offset <= 12; offset++) begin
          fill_race_round(kind, offset, line_of(50 + 8 * gap + kind, offset + 20), latency);
          rounds++;
        end
      end
    end
    u_mem.read_beat_gap = 0;
    $display("%s: %0d rounds, memory data %0d cycles after its read", test_name, rounds, latency);
    report_done_ack_hold();
  endtask

  // One name per transaction. A forward names an entry. In the first rounds
  // the owner's flush crosses the forward and the home fill that replaces it
  // must carry the forward's name. In the later rounds the owner forwards and
  // then evicts, the eviction overtakes its forward-done, and the requester
  // must get the forward alone.
  static task test_forward_name_kept();
    int a = 0;
    int b = 1;
    int c = 2;
    steady_timing(4, 60);
    name_log_on = 1'b1;

    // Flush crosses the forward: fetch-shared and fetch-owned, the memory data
    // early or late against the owner's answer
    for (int round = 0; round < 4; round++) begin
      longint line = line_of(52, round + 1);
      bit owned = round[0];
      int name;
      int fill;

      agent_op(a, CMD_STORE, line);
      wait_quiet();
      if (round >= 2) u_mem.slow_line(line, 300);
      clear_watch(line);
      u_fabric.hold(CH_SNP, a);
      command(b, owned ? CMD_START_STORE : CMD_START_LOAD, line);
      wait_pending(CH_SNP, a, line, owned ? int'(SNP_FWD_OWNED) : int'(SNP_FWD_SHARED), "forward to the owner");
      name = forward_name(line, a);
      agent_op(a, CMD_EVICT, line);
      u_fabric.release_hold(CH_SNP, a);
      wait_quiet();
      u_mem.slow_line(line, 0);

      fill = completion_of(b);
      check(completions_to(b) == 1, $sformatf("round %0d: agent %0d got %0d completions", round, b, completions_to(b)));
      check(fill >= 0 && u_monitor.watch_completions[fill].op == int'(DOUT_FILL),
            $sformatf("round %0d: the requester was not served by a home fill", round));
      check(fill >= 0 && u_monitor.watch_completions[fill].hid == name,
            $sformatf("round %0d: the forward named %0d and the fill that replaced it %0d", round, name,
                      fill >= 0 ? u_monitor.watch_completions[fill].hid : -1));
      check(done_ack_name(b) == name, $sformatf("round %0d: done-ack named %0d, the forward %0d", round,
                                                done_ack_name(b), name));
      expect_state(a, line, ST_I);
      if (owned) expect_state(b, line, ST_M);
      else expect_held(b, line);
      expect_memory(line, u_monitor.flush_version[line]);
      expect_done_acks_clear($sformatf("round %0d", round));
      agent_op(c, CMD_LOAD, line);
    end

    // Forward, then the owner's eviction overtakes the forward-done: an M
    // owner flushes its O copy, an E owner drops its S copy, with the memory
    // data early or late, and the requester's done-ack held or not
    for (int round = 0; round < 8; round++) begin
      longint line = line_of(53, round + 1);
      bit dirty = round[0];
      bit late_memory = round[1];
      bit hold_ack = round[2];
      int name;

      if (dirty) agent_op(a, CMD_STORE, line);
      else agent_op(a, CMD_LOAD, line);
      wait_quiet();
      if (late_memory) u_mem.slow_line(line, 300);
      clear_watch(line);
      u_fabric.hold(CH_RSP_IN, a);
      if (hold_ack) u_fabric.hold(CH_RSP_IN, b);
      command(b, CMD_START_LOAD, line);
      wait_pending(CH_RSP_IN, a, -1, int'(RIN_FWD_DONE), "forward-done in the fabric");
      command(b, CMD_WAIT_IDLE);
      wait_agent(b);
      name = forward_name(line, a);
      agent_op(a, CMD_EVICT, line);
      repeat (20) @(posedge clk);
      check(u_fabric.pending(CH_RSP_IN, a, -1, int'(RIN_FWD_DONE)) == 1, "forward-done left early");
      u_fabric.release_hold(CH_RSP_IN, a);
      repeat (20) @(posedge clk);
      u_fabric.release_hold(CH_RSP_IN, b);
      wait_quiet();
      u_mem.slow_line(line, 0);

      check(completions_to(b) == 1, $sformatf("round %0d: agent %0d got %0d completions", round, b,
                                             completions_to(b)));
      check(completion_of(b) >= 0 && u_monitor.watch_completions[completion_of(b)].op == int'(DOUT_FORWARD),
            $sformatf("round %0d: the requester was not served by the forward", round));
      check(done_ack_name(b) == name, $sformatf("round %0d: done-ack named %0d, the forward %0d", round,
                                                done_ack_name(b), name));
      expect_state(a, line, ST_I);
      expect_state(b, line, ST_S);
      expect_done_acks_clear($sformatf("eviction round %0d", round));
      expect_clean_write(c, line, a);
    end
    name_log_on = 1'b0;
    report_done_ack_hold();
  endtask

  // A back-invalidation slot reserves a write-back entry that never gets
  // data: the owner's flush crossed the recall, or a shared-by-all victim had
  // no owner. The entry must go without a memory write, and a read of the
  // victim, sent while the slot is still busy, must not wait for it.
  static task expect_victim_read(int set, int reader, longint victim, int writes, string what);
    wait_quiet();
    expect_held(reader, victim);
    check(memory_writes_of(victim) == writes,
          $sformatf("%s: %0d memory writes of the victim, expected %0d", what, memory_writes_of(victim), writes));
    check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
          $sformatf("%s: %0d lines of the set cached, %0d ways", what, cached_in_set(set, SET_WAYS + 1), SET_WAYS));
    expect_done_acks_clear(what);
  endtask

  static task test_victim_reserved_entry_unused();
    steady_timing(4, 60);

    // Round 0: the flush reaches the slot before the recall reaches the owner.
    // Round 1: the recall reaches the owner while its flush is still in the fabric.
    for (int round = 0; round < 2; round++) begin
      int set = 'h6d1 + round;
      int requester = SET_WAYS % NUM_PORTS;
      int owner;
      int op;
      longint victim;
      longint version;

      fill_set_dirty(set, 0);
      wait_quiet();
      clear_snoop_log();
      hold_all(CH_SNP, 1'b1);
      command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
      wait_slot_snoop(owner, victim, op, "recall of a victim");
      check(op == int'(SNP_RECALL), $sformatf("dirty victim got %0d, not a recall", op));
      get_version(owner, victim, version);
      if (round == 0) begin
        agent_op(owner, CMD_EVICT, victim);
        hold_all(CH_SNP, 1'b0);
      end else begin
        u_fabric.hold(CH_DAT_IN, owner);
        command(owner, CMD_START_EVICT, victim);
        wait_pending(CH_DAT_IN, owner, victim, int'(DIN_FLUSH), "flush of the victim");
        hold_all(CH_SNP, 1'b0);
        repeat (60) @(posedge clk);
        u_fabric.release_hold(CH_DAT_IN, owner);
      end
      command((owner + 2) % NUM_PORTS, CMD_START_LOAD, victim);
      expect_victim_read(set, (owner + 2) % NUM_PORTS, victim, 1, $sformatf("flush across the recall, round %0d",
                                                                           round));
      expect_state(owner, victim, ST_I);
      expect_memory(victim, version);
    end

    // A shared-by-all victim with no owner. Every other way is held for a
    // done-ack, so the damaged line is the only way the slot can take.
    begin
      int set = error_set(5);
      longint victim = set_line(set, 1);
      longint beside = set_line(set, 2);
      int requester = NUM_PORTS - 1;
      int reader = NUM_PORTS - 2;
      agent_op(0, CMD_LOAD, victim);
      agent_op(5 % NUM_PORTS, CMD_LOAD, beside);
      settle();
      lose_directory(victim, set, 1, CMD_LOAD, 6 % NUM_PORTS, beside);
      wait_quiet();
      clear_snoop_log();

      u_fabric.hold_op(CH_RSP_IN, int'(RIN_DONE_ACK));
      for (int k = 2; k <= SET_WAYS; k++) command((k + 1) % NUM_PORTS, CMD_START_LOAD, set_line(set, k));
      wait_fabric_count(CH_RSP_IN, int'(RIN_DONE_ACK), SET_WAYS - 1, "held done-acks");
      command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
      wait_fabric_count(CH_RSP_IN, int'(RIN_DONE_ACK), SET_WAYS, "held done-acks");
      command(reader, CMD_START_LOAD, victim);
      u_fabric.release_op(CH_RSP_IN, int'(RIN_DONE_ACK));
      expect_victim_read(set, reader, victim, 0, "shared-by-all victim");
      check(slot_snoops_of(victim, int'(SNP_RECOVER)) == NUM_PORTS,
            $sformatf("shared-by-all victim got %0d recover snoops, expected %0d", slot_snoops_of(victim,
                      int'(SNP_RECOVER)), NUM_PORTS));
      expect_state(0, victim, ST_I);
      expect_state(1, victim, ST_I);
      expect_log_empty("after the recovered victim");
    end
    drain_caches();
  endtask

  // Upgrades whose grants wait for response credits while the done-ack table
  // fills up. Until a grant has left, its tracker must keep the line, so no
  // other transaction may carry that tracker's number.
  static task test_upgrade_grant_credits_withheld();
    int upgraders = 4;
    int flood = NUM_PORTS > 8 ? 32 : 8;
    int first_holder = upgraders;
    longint upgrade_line[int];
    longint asked;
    steady_timing(4, 60);

    // Each upgrader shares its line with one other agent
    for (int u = 0; u < upgraders; u++) begin
      upgrade_line[u] = line_of(54, u + 1);
      agent_op(u, CMD_LOAD, upgrade_line[u]);
      agent_op(u + upgraders, CMD_LOAD, upgrade_line[u]);
      expect_state(u, upgrade_line[u], ST_S);
    end
    wait_quiet();
    name_log.delete();
    name_log_on = 1'b1;

    // Grants wait for response credits
    u_fabric.withhold_credits(CH_RSP_OUT, 1'b1);
    asked = cycle;
    for (int u = 0; u < upgraders; u++) command(u, CMD_START_STORE, upgrade_line[u]);
    repeat (150) @(posedge clk);
    for (int u = 0; u < upgraders; u++) expect_state(u + upgraders, upgrade_line[u], ST_I);

    // Fills whose done-acks stay in the fabric take every done-ack entry
    for (int f = 0; f < DONE_ACKS; f++) begin
      u_fabric.hold(CH_RSP_IN, first_holder + f);
      command(first_holder + f, CMD_START_LOAD, line_of(55, f + 1));
    end
    wait_fabric_count(CH_RSP_IN, int'(RIN_DONE_ACK), DONE_ACKS, "held done-acks");

    // Further fetches cycle through the free trackers
    for (int k = 0; k < flood; k++) begin
      int agent = (first_holder + DONE_ACKS + k) % NUM_PORTS;
      if (agent >= first_holder && agent < first_holder + DONE_ACKS) agent = k % first_holder;
      command(agent, CMD_START_LOAD, line_of(56, k + 1));
    end
    repeat (400) @(posedge clk);
    for (int u = 0; u < upgraders; u++) begin
      check(u_fabric.pending(CH_RSP_OUT, u, upgrade_line[u], int'(ROUT_UPGRADED)) == 0,
            "a grant left while response credits were withheld");
    end
    u_fabric.withhold_credits(CH_RSP_OUT, 1'b0);
    repeat (100) @(posedge clk);
    for (int f = 0; f < DONE_ACKS; f++) u_fabric.release_hold(CH_RSP_IN, first_holder + f);
    wait_quiet();
    name_log_on = 1'b0;

    // Every grant keeps its number to itself from the request to its done-ack
    for (int u = 0; u < upgraders; u++) begin
      int name = -1;
      longint granted = -1;
      longint acked = -1;
      expect_state(u, upgrade_line[u], ST_M);
      foreach (name_log[i]) begin
        if (name_log[i].kind == NAME_UPGRADED && name_log[i].line == upgrade_line[u]) begin
          name = name_log[i].hid;
          granted = name_log[i].cycle;
        end
      end
      check(name >= 0, $sformatf("no grant for the upgrade of agent %0d", u));
      foreach (name_log[i]) begin
        if (name_log[i].kind == NAME_DONE_ACK && name_log[i].agent == u && name_log[i].hid == name &&
            name_log[i].cycle > granted && acked < 0) begin
          acked = name_log[i].cycle;
        end
      end
      check(acked >= 0, $sformatf("agent %0d sent no done-ack naming %0d", u, name));
      $display("%s: agent %0d upgrade granted under name %0d (%s) at cycle %0d, acknowledged at %0d", test_name, u,
               name, hid_is_done_ack(hid_t'(name)) ? "done-ack entry" : "tracker", granted, acked);
      foreach (name_log[i]) begin
        if (name_log[i].hid == name && name_log[i].cycle > asked && name_log[i].cycle < acked &&
            name_log[i].line != upgrade_line[u] && name_log[i].kind != NAME_DONE_ACK) begin
          check(1'b0, $sformatf("name %0d of agent %0d's upgrade was used for line 0x%0h at cycle %0d", name, u,
                                name_log[i].line, name_log[i].cycle));
        end
      end
    end
    expect_done_acks_clear("after the upgrades");
    report_done_ack_hold();
  endtask

  // A flush and a fetch of the same idle line reach the slice together while
  // the flush's write waits, either in the buffer because memory holds off
  // write addresses, or on AXI because its response comes 60 cycles late.
  // The fetch must not read memory ahead of that write.
  static task test_same_cycle_writeback_and_read();
    int a = 0;
    int b = 1;
    int c = 2;
    int rounds = 0;
    steady_timing(2, 30);
    for (int late_response = 0; late_response < 2; late_response++) begin
      u_mem.write_extra = late_response ? 60 : 0;
      for (int shift = -4; shift <= 4; shift++) begin
        for (int kind = 0; kind < 2; kind++) begin
          longint line = line_of(57 + late_response, 16 * kind + shift + 5);
          longint version;

          agent_op(a, CMD_STORE, line);
          wait_quiet();
          get_version(a, line, version);
          u_fabric.hold(CH_DAT_IN, a);
          u_fabric.hold(CH_REQ, b);
          command(a, CMD_START_EVICT, line);
          command(b, kind == 0 ? CMD_START_LOAD : CMD_START_STORE, line);
          wait_pending(CH_DAT_IN, a, line, int'(DIN_FLUSH), "flush in the fabric");
          wait_pending(CH_REQ, b, line, -1, "fetch in the fabric");
          u_mem.aw_hold = !late_response;
          if (shift < 0) begin
            u_fabric.release_hold(CH_REQ, b);
            repeat (-shift) @(posedge clk);
            u_fabric.release_hold(CH_DAT_IN, a);
          end else begin
            u_fabric.release_hold(CH_DAT_IN, a);
            repeat (shift) @(posedge clk);
            u_fabric.release_hold(CH_REQ, b);
          end
          repeat (80) @(posedge clk);
          u_mem.aw_hold = 1'b0;
          wait_quiet();
          expect_state(a, line, ST_I);
          if (kind == 0) expect_held(b, line);
          else expect_state(b, line, ST_M);
          expect_memory(line, version);
          agent_op(c, CMD_LOAD, line);
          rounds++;
        end
      end
    end
    u_mem.write_extra = 0;
    $display("%s: %0d flush and fetch pairs", test_name, rounds);
    expect_done_acks_clear("after the pairs");
    report_done_ack_hold();
  endtask

  // Flushes of distinct lines, stored first by several agents, then evicted together
  static task flush_lines(int region, int count);
    for (int k = 0; k < count; k++) agent_op(k % NUM_PORTS, CMD_STORE, line_of(region, k + 1));
    wait_quiet();
    for (int k = 0; k < count; k++) command(k % NUM_PORTS, CMD_START_EVICT, line_of(region, k + 1));
  endtask

  static task expect_flushed_lines(int region, int count);
    for (int k = 0; k < count; k++) expect_flushed(line_of(region, k + 1));
  endtask

  // More flushes than AXI write slots, with slow write responses
  static task test_axi_writes_sixteen();
    int count = sph_cfg_pkg::WB_ENTRIES + 8;
    steady_timing(2, 40);
    u_mem.write_extra = 400;
    flush_lines(58, count);
    writes_in_flight_peak = 0;
    wait_writes_in_flight(AXI_WRITE_SLOTS);
    repeat (100) @(posedge clk);
    $display("%s: %0d memory writes in flight with %0d flushes sent, %0d taken in", test_name, writes_in_flight,
             count, count - u_fabric.pending(CH_DAT_IN, -1, -1, int'(DIN_FLUSH)));
    check(writes_in_flight == AXI_WRITE_SLOTS,
          $sformatf("%0d memory writes in flight, expected %0d", writes_in_flight, AXI_WRITE_SLOTS));
    u_mem.write_extra = 0;
    wait_quiet();
    $display("%s: at most %0d memory writes in flight", test_name, writes_in_flight_peak);
    check(writes_in_flight_peak == AXI_WRITE_SLOTS,
          $sformatf("at most %0d memory writes in flight, limit %0d", writes_in_flight_peak, AXI_WRITE_SLOTS));
    expect_flushed_lines(58, count);
    check(sph_model_check_idle() == 0, "a clean line is stale in memory");
    expect_done_acks_clear("after the flushes");
  endtask

  // The write-back buffer is full of queued flushes when a back-invalidation
  // slot needs an entry for a dirty victim
  static task test_wb_full_slot_reserve();
    int set = 'h2e4;
    int requester = SET_WAYS % NUM_PORTS;
    int count = sph_cfg_pkg::WB_ENTRIES + 4;
    int owner;
    int op;
    longint victim;
    longint version;
    steady_timing(2, 40);
    fill_set_dirty(set, 0);
    wait_quiet();
    clear_snoop_log();
    u_mem.write_extra = 300;
    flush_lines(59, count);
    wait_writes_in_flight(AXI_WRITE_SLOTS);
    repeat (40) @(posedge clk);

    hold_all(CH_SNP, 1'b1);
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    wait_slot_snoop(owner, victim, op, "recall of a victim");
    check(op == int'(SNP_RECALL), $sformatf("dirty victim got %0d, not a recall", op));
    get_version(owner, victim, version);
    $display("%s: recall of victim 0x%0h sent with %0d memory writes in flight", test_name, victim,
             writes_in_flight);
    hold_all(CH_SNP, 1'b0);
    repeat (600) @(posedge clk);
    u_mem.write_extra = 0;
    wait_quiet();
    expect_state(owner, victim, ST_I);
    expect_memory(victim, version);
    expect_held(requester, set_line(set, SET_WAYS + 1));
    expect_flushed_lines(59, count);
    agent_op((owner + 2) % NUM_PORTS, CMD_LOAD, victim);
    check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
          $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + 1), SET_WAYS));
    expect_done_acks_clear("after the victim");
    drain_caches();
  endtask

  // Two flushes of one line in the buffer at once: the owner's flush crosses a
  // forward-owned and supplies the fill, and the new owner flushes again
  // before the first write is answered
  static task test_two_writebacks_one_line();
    int a = 0;
    int b = 1;
    int c = 2;
    for (int round = 0; round < 2; round++) begin
      longint line = line_of(60, round + 1);
      longint version;
      steady_timing(4, 40);
      agent_op(a, CMD_STORE, line);
      wait_quiet();
      if (round == 1) begin
        u_mem.write_extra = 300;
        flush_lines(61, AXI_WRITE_SLOTS);
      end
      u_mem.slow_line(line, 400);
      u_fabric.hold(CH_SNP, a);
      command(b, CMD_START_STORE, line);
      wait_pending(CH_SNP, a, line, int'(SNP_FWD_OWNED), "forward to the owner");
      agent_op(a, CMD_EVICT, line);
      u_fabric.release_hold(CH_SNP, a);
      command(b, CMD_WAIT_IDLE);
      wait_agent(b);
      agent_op(b, CMD_STORE, line);
      get_version(b, line, version);
      agent_op(b, CMD_EVICT, line);
      wait_quiet();
      u_mem.slow_line(line, 0);
      u_mem.write_extra = 0;

      $display("%s: round %0d: at most %0d flushes of line 0x%0h unanswered at once, %0d memory writes", test_name,
               round, flushes_open_peak[line], line, memory_writes_of(line));
      check(flushes_open_peak[line] == 2, $sformatf("round %0d: %0d flushes of the line were open at once", round,
                                                    flushes_open_peak[line]));
      expect_memory(line, version);
      agent_op(c, CMD_LOAD, line);
      if (round == 1) expect_flushed_lines(61, AXI_WRITE_SLOTS);
      expect_done_acks_clear($sformatf("round %0d", round));
    end
  endtask

  // Cycles of waiting in which the first memory read of the line since
  // reads_before is noted
  static task watch_read(int cycles, longint line, int unsigned reads_before, inout longint read_cycle);
    for (int c = 0; c < cycles; c++) begin
      if (read_cycle < 0 && u_mem.reads_accepted > reads_before && u_mem.last_ar_line == line) read_cycle = cycle;
      @(posedge clk);
    end
  endtask

  // A fetch and the owner's flush of its line are let go from the fabric a
  // chosen number of cycles apart, while memory answers 200 cycles late. In
  // some rounds the flush comes just behind the fetch, so the speculative read
  // goes out ahead of the flush's memory write and the flush is absorbed
  // before any snoop of the line. In every round the fill must carry the
  // flushed data.
  static task test_race_flush_during_spec_read();
    int a = 0;
    int b = 1;
    int c = 2;
    int rounds = 0;
    int reached = 0;
    steady_timing(1, 200);
    for (int offset = -2; offset <= 8; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        longint line = line_of(181, 2 * (offset + 2) + kind + 1);
        int unsigned reads_before;
        longint read_cycle = -1;
        longint flush_cycle;
        int fill;

        agent_op(a, CMD_STORE, line);
        wait_quiet();
        u_fabric.hold(CH_DAT_IN, a);
        u_fabric.hold(CH_REQ, b);
        command(a, CMD_START_EVICT, line);
        command(b, kind == 0 ? CMD_START_LOAD : CMD_START_STORE, line);
        wait_pending(CH_DAT_IN, a, line, int'(DIN_FLUSH), "flush in the fabric");
        wait_pending(CH_REQ, b, line, -1, "fetch in the fabric");
        clear_watch(line);
        reads_before = u_mem.reads_accepted;
        if (offset < 0) begin
          u_fabric.release_hold(CH_DAT_IN, a);
          flush_cycle = cycle;
          watch_read(-offset, line, reads_before, read_cycle);
          u_fabric.release_hold(CH_REQ, b);
        end else begin
          u_fabric.release_hold(CH_REQ, b);
          watch_read(offset, line, reads_before, read_cycle);
          u_fabric.release_hold(CH_DAT_IN, a);
          flush_cycle = cycle;
        end
        watch_read(40, line, reads_before, read_cycle);
        wait_quiet();

        fill = completion_of(b);
        check(completions_to(b) == 1 && fill >= 0 && u_monitor.watch_completions[fill].op == int'(DOUT_FILL),
              $sformatf("offset %0d kind %0d: the requester was not served by one fill", offset, kind));
        $display("%s: offset %0d kind %0d: %s, %0d snoops to the owner", test_name, offset, kind,
                 read_cycle < 0 ? "no memory read near the flush" :
                 $sformatf("memory read %0d cycles after the flush left the fabric", read_cycle - flush_cycle),
                 snoops_to(a));
        if (read_cycle >= 0 && read_cycle < flush_cycle + 100 && snoops_to(a) == 0) reached++;
        expect_state(a, line, ST_I);
        if (kind == 0) expect_held(b, line);
        else expect_state(b, line, ST_M);
        check(sph_model_check_idle() == 0, $sformatf("offset %0d kind %0d: a clean line is stale in memory", offset,
                                                     kind));
        agent_op(c, CMD_LOAD, line);
        rounds++;
      end
    end
    $display("%s: %0d rounds, %0d of them with the speculative read ahead of the flush's write and no snoop",
             test_name, rounds, reached);
    check(reached > 0, "no flush was absorbed behind a speculative read and ahead of any snoop of its line");
  endtask

endclass

`SPH_TB_TEST("stale_fill_window", DataTests::test_stale_fill_window())
`SPH_TB_TEST("io_read_absorbs_drop", DataTests::test_io_read_absorbs_drop())
`SPH_TB_TEST("forward_name_kept", DataTests::test_forward_name_kept())
`SPH_TB_TEST("victim_reserved_entry_unused", DataTests::test_victim_reserved_entry_unused())
`SPH_TB_TEST("upgrade_grant_credits_withheld", DataTests::test_upgrade_grant_credits_withheld())
`SPH_TB_TEST("same_cycle_writeback_and_read", DataTests::test_same_cycle_writeback_and_read())
`SPH_TB_TEST("axi_writes_sixteen", DataTests::test_axi_writes_sixteen())
`SPH_TB_TEST("wb_full_slot_reserve", DataTests::test_wb_full_slot_reserve())
`SPH_TB_TEST("two_writebacks_one_line", DataTests::test_two_writebacks_one_line())
`SPH_TB_TEST("race_flush_during_spec_read", DataTests::test_race_flush_during_spec_read())
