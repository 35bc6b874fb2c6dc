// Stray answer and data tests, included in sph_tb_tests.svh

// When a stray packet reaches the slice against the sender's own answer
typedef enum int {
  STRAY_BEFORE,
  STRAY_WITH,
  STRAY_AFTER
} stray_timing_e;

// Transactions whose snoop targets owe only an ack
typedef enum int {
  OWE_FETCH_OWNED,
  OWE_UPGRADE,
  OWE_SHARERS,
  OWE_ATOMIC,
  OWE_IO_WRITE,
  OWE_COUNT_HOLDER,
  OWE_COUNT_IDLE
} owe_case_e;

// Cycles that the stray tests wait for
typedef enum int {
  SEEN_ANSWER,
  SEEN_STRAY,
  SEEN_OWN_DATA
} seen_e;

// No line is ever written with this, so the model knows no version that holds it
localparam logic [AXI_DATA_W*BEATS_PER_LINE-1:0] STRAY_DATA = {16{32'h57A4_D47A}};

// The watched agent's first answer and its stray and own snoop data at the
// slice's ports
int     stray_sender = -1;
longint stray_answer_at = -1;
longint stray_data_at = -1;
longint stray_data_end = -1;
longint own_data_at = -1;

always @(posedge clk) begin
  if (rst_n && stray_sender >= 0) begin
    if (rsp_in_valid && !junk && int'(rsp_in_flit.src) == stray_sender && rsp_in_flit.op != RIN_DONE_ACK &&
        stray_answer_at < 0) begin
      stray_answer_at = cycle;
    end
    if (dat_in_valid && !junk && dat_in_flit.op == DIN_SNOOP_DATA && int'(dat_in_flit.src) == stray_sender) begin
      if (dat_in_flit.data != STRAY_DATA[AXI_DATA_W-1:0]) begin
        if (dat_in_flit.beat == 1'b0 && own_data_at < 0) own_data_at = cycle;
      end else if (dat_in_flit.beat == 1'b0) begin
        if (stray_data_at < 0) stray_data_at = cycle;
      end else if (stray_data_end < 0) begin
        stray_data_end = cycle;
      end
    end
  end
end

// Tracker picks, and the first cycle in which each tracker's answer record is
// in the log, for the test of a record on its way to the log while its
// tracker is taken again. The engine reads the tracker's line in the cycle
// after the tracker registers the cause, and the record passes the engine's
// output register and the log's input register before it is written.
longint reuse_alloc_cycle[longint];
int     reuse_alloc_tracker[longint];
longint reuse_take_cycle[int];

`ifndef SPH_NETLIST
always @(posedge clk) begin
  if (rst_n) begin
    if (u_dut.u_ingress.alloc_valid_o === 1'b1) begin
      reuse_alloc_cycle[longint'(u_dut.u_ingress.alloc_req_o.line)] = cycle;
      reuse_alloc_tracker[longint'(u_dut.u_ingress.alloc_req_o.line)] = int'(u_dut.u_ingress.alloc_tracker_o);
    end
    for (int t = 0; t < int'(sph_cfg_pkg::NUM_TRACKERS); t++) begin
      if (u_dut.u_tracker_array.err_cause[t].answer === 1'b1) reuse_take_cycle[t] = cycle + 3;
    end
  end
end
`endif

class StrayTests extends SetTests;

  static function string timing_name(stray_timing_e timing);
    case (timing)
      STRAY_BEFORE: return "before its answer";
      STRAY_WITH: return "with its answer";
      default: return "after its answer";
    endcase
  endfunction

  // Strings by condition, since a conditional operator pads the shorter one
  static function string held_text(bit holder);
    if (holder) return "holding the line";
    return "without a copy";
  endfunction

  static function string recover_text(bit owner_twice);
    if (owner_twice) return "owner answering a slot's recover twice";
    return "agent without a copy sending data after its recover answer";
  endfunction

  static function string decline_text(bit decline);
    if (decline) return "declines";
    return "accepts";
  endfunction

  // +ROUND=n runs round n alone, so that a round behind a failing one can be seen
  static function bit round_on(int round);
    return plusarg_int("ROUND", -1) < 0 || plusarg_int("ROUND", -1) == round;
  endfunction

  static task watch_sender(int agent_id);
    stray_sender = agent_id;
    stray_answer_at = -1;
    stray_data_at = -1;
    stray_data_end = -1;
    own_data_at = -1;
    u_home_check.stray_agent = agent_id;
  endtask

  static task stop_watching();
    stray_sender = -1;
    u_home_check.stray_agent = -1;
  endtask

  static function longint seen_at(seen_e which);
    case (which)
      SEEN_ANSWER: return stray_answer_at;
      SEEN_STRAY: return stray_data_end;
      default: return own_data_at;
    endcase
  endfunction

  static task wait_seen(seen_e which, string what, int timeout = 2000);
    int waited = 0;
    while (seen_at(which) < 0) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: no %s after %0d cycles", test_name, what, timeout);
    end
  endtask

  // Home id of the latest snoop of the line to the agent, or -1
  static function int snoop_hid(longint line, int agent_id, int op = -1);
    int hid = -1;
    if (!snoop_log.exists(line)) return -1;
    foreach (snoop_log[line][i]) begin
      if (snoop_log[line][i].dst == agent_id && (op < 0 || int'(snoop_log[line][i].op) == op)) begin
        hid = snoop_log[line][i].hid;
      end
    end
    return hid;
  endfunction

  static task wait_held_answer(int agent_id, string what, int timeout = 4000);
    int waited = 0;
    while (u_fabric.pending(CH_RSP_IN, agent_id) == 0) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: no %s after %0d cycles", test_name, what, timeout);
    end
  endtask

  // Snoop data in M with stray contents, both beats, from an agent that the
  // watch names. The monitor leaves it out of its books.
  static task send_stray(int sender, int hid, longint line);
    stray_data_at = -1;
    stray_data_end = -1;
    u_monitor.expect_stray(sender, hid);
    send_data_packet(sender, DIN_SNOOP_DATA, 0, hid, ST_M, line, STRAY_DATA);
    wait_seen(SEEN_STRAY, "stray snoop data at the slice");
  endtask

  // The sender's own answer waits in the fabric. The stray packet reaches
  // the slice before it, in the same cycle, or after it. Before it, the
  // answer stays held for the caller to let go. With forward_done the stray
  // is a forward-done, sent before the answer only.
  static task stray_around_answer(int sender, int hid, longint line, stray_timing_e timing, int held = -1,
                                  bit forward_done = 1'b0);
    int waited = 0;
    int steady = 0;
    int open = held >= 0 ? 3 : 2;
    int answers;

    // Every target but the anchor and the held ones has answered, and
    // nothing else is on the response and data links, so the two packets
    // land where they should
    while (steady < 30) begin
      @(posedge clk);
      waited++;
      answers = u_fabric.pending(CH_RSP_IN, sender) + (held >= 0 ? u_fabric.pending(CH_RSP_IN, held) : 0);
      if (u_monitor.open_snoops(-1) == open && u_fabric.pending(CH_RSP_IN) == answers &&
          u_fabric.pending(CH_DAT_IN) == 0) begin
        steady++;
      end else begin
        steady = 0;
      end
      if (waited > 4000) $fatal(1, "%s: snoops or inbound links still busy after %0d cycles", test_name, waited);
    end
    check(u_fabric.pending(CH_RSP_IN, sender) == 1,
          $sformatf("agent %0d has %0d answers in the fabric, expected one", sender,
                    u_fabric.pending(CH_RSP_IN, sender)));
    watch_sender(sender);

    // Snoop-acks are held by kind while the sender's forward-done passes its own
    if (forward_done) begin
      if (timing != STRAY_BEFORE) $fatal(1, "%s: a stray forward-done goes only before the answer", test_name);
      u_fabric.hold_op(CH_RSP_IN, int'(RIN_SNOOP_ACK));
      u_fabric.release_hold(CH_RSP_IN, sender);
      u_monitor.expect_stray(sender, hid);
      send_response_flit(sender, RIN_FWD_DONE, hid, ST_I);
      wait_seen(SEEN_ANSWER, "forward-done of the stray sender");
      u_fabric.hold(CH_RSP_IN, sender);
      u_fabric.release_op(CH_RSP_IN, int'(RIN_SNOOP_ACK));
      check(u_fabric.pending(CH_RSP_IN, sender, -1, int'(RIN_SNOOP_ACK)) == 1,
            "the sender's snoop-ack left the fabric before the stray forward-done");
      return;
    end

    u_fabric.hold(CH_DAT_IN, sender);
    send_data_packet(sender, DIN_SNOOP_DATA, 0, hid, ST_M, line, STRAY_DATA);
    repeat (2) @(posedge clk);

    // The monitor takes the answer at the edge that shows it, so the stray is
    // announced one edge later
    if (timing == STRAY_AFTER) begin
      u_fabric.release_hold(CH_RSP_IN, sender);
      wait_seen(SEEN_ANSWER, "answer of the stray sender");
      @(posedge clk);
    end
    u_monitor.expect_stray(sender, hid);
    u_fabric.release_hold(CH_DAT_IN, sender);
    if (timing == STRAY_WITH) u_fabric.release_hold(CH_RSP_IN, sender);
    wait_seen(SEEN_STRAY, "stray snoop data at the slice");
    case (timing)
      STRAY_BEFORE: check(stray_answer_at < 0, "the sender's answer left the fabric before the stray data");
      STRAY_WITH:
      check(stray_answer_at == stray_data_at,
            $sformatf("answer at cycle %0d and stray beat 0 at cycle %0d, expected one cycle", stray_answer_at,
                      stray_data_at));
      default:
      check(stray_data_at > stray_answer_at,
            $sformatf("stray beat 0 at cycle %0d, answer at cycle %0d", stray_data_at, stray_answer_at));
    endcase
  endtask

  static task stray_setup();
    agent_knobs_t agent_knobs = default_knobs();
    agent_knobs.capacity = 256;
    io_setup();
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = agent_knobs;
      command(a, CMD_CONFIGURE);
    end
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
    expect_log_empty("after link-up");
  endtask

  // Tracker targets that owe an ack

  static function string owe_name(owe_case_e kind);
    case (kind)
      OWE_FETCH_OWNED: return "kill target of a fetch-owned";
      OWE_UPGRADE: return "kill target of an upgrade";
      OWE_SHARERS: return "kill target of a fetch-owned without owner";
      OWE_ATOMIC: return "kill target of an atomic";
      OWE_IO_WRITE: return "kill target of a partial I/O write";
      OWE_COUNT_HOLDER: return "kill-all target holding the line";
      default: return "kill-all target without a copy";
    endcase
  endfunction

  // Agent 0 owns the line in O, agent 1 shares it and sends the stray data,
  // agent 3 asks. Without an owner, agents 1 and 2 share. In count mode
  // agents 1, 2, 4, 5 and 6 share, and agent 7 holds nothing. The snoop of
  // the anchor stays in the fabric, so the transaction is still open when the
  // stray data arrives. A non-holder's answer does not hold the completion
  // back in count mode, so there the answer of holder 2 is held as well, and
  // the completion must wait for it whatever the stray data says. With
  // forward_done the stray is a forward-done instead of snoop data.
  static task owe_round(owe_case_e kind, stray_timing_e timing, longint line, bit forward_done = 1'b0);
    int owner = 0;
    int sender = kind == OWE_COUNT_IDLE ? 7 : 1;
    int held = kind == OWE_COUNT_IDLE ? 2 : -1;
    int requester = 3;
    int anchor = kind == OWE_SHARERS ? 2 : owner;
    int sharers[$];
    int handle = -1;
    int hid;
    int writes_before;
    longint memory_version;
    string what = $sformatf("%s, stray %s %s", owe_name(kind), forward_done ? "forward-done" : "data",
                            timing_name(timing));
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_before;

    // Holders
    if (kind != OWE_SHARERS) agent_op(owner, CMD_STORE, line);
    sharers.push_back(1);
    if (kind inside {OWE_COUNT_HOLDER, OWE_COUNT_IDLE, OWE_SHARERS}) sharers.push_back(2);
    if (kind inside {OWE_COUNT_HOLDER, OWE_COUNT_IDLE}) begin
      sharers.push_back(4);
      sharers.push_back(5);
      sharers.push_back(6);
    end
    if (kind == OWE_UPGRADE) sharers.push_back(requester);
    foreach (sharers[i]) agent_op(sharers[i], CMD_LOAD, line);
    wait_quiet();
    memory_before = u_mem.read_line(line);
    memory_version = sph_model_mem_version(line);
    writes_before = memory_writes_of(line);
    clear_watch(line);

    // The request, with the anchor's snoop and the sender's answer held
    u_fabric.hold(CH_SNP, anchor);
    u_fabric.hold(CH_RSP_IN, sender);
    if (held >= 0) u_fabric.hold(CH_RSP_IN, held);
    case (kind)
      OWE_ATOMIC: begin
        command_t entry;
        entry.op = CMD_START_ATOMIC;
        entry.line = line;
        entry.args = make_args(ATOMIC_ADD, 1'b1, 2, 64'h11);
        commands[requester].push_back(entry);
      end
      OWE_IO_WRITE: handle = u_io.post_write(1, (line << LINE_OFFSET_W) + 16, 0, 4, IO_INCR, random_line(), '1);
      default: command(requester, CMD_START_STORE, line);
    endcase
    wait_pending(CH_SNP, anchor, line, -1, "snoop of the anchor");
    wait_held_answer(sender, "answer of the stray sender");
    if (held >= 0) wait_held_answer(held, "answer of the held holder");
    hid = snoop_hid(line, sender);
    check(hid >= 0 && hid_is_tracker(hid_t'(hid)),
          $sformatf("%s: agent %0d snooped by home id %0d", what, sender, hid));

    stray_around_answer(sender, hid, line, timing, held, forward_done);
    expect_one_protocol_record(what, sender, line);

    // The held holder's answer, and the sender's own answer when the stray
    // data came first, are still owed after the anchor has answered
    if (held >= 0) begin
      u_fabric.release_hold(CH_SNP, anchor);
      repeat (150) @(posedge clk);
      check(u_monitor.watch_completions.size() == 0, $sformatf("%s: completion before every holder answered", what));
      u_fabric.release_hold(CH_RSP_IN, held);
      if (timing == STRAY_BEFORE) begin
        repeat (150) @(posedge clk);
        u_fabric.release_hold(CH_RSP_IN, sender);
      end
    end else if (timing == STRAY_BEFORE) begin
      u_fabric.release_hold(CH_SNP, anchor);
      repeat (150) @(posedge clk);
      if (kind == OWE_IO_WRITE) check(!u_io.is_done(handle), $sformatf("%s: the I/O write ended early", what));
      else check(u_monitor.watch_completions.size() == 0, $sformatf("%s: completion before the sender's answer", what));
      u_fabric.release_hold(CH_RSP_IN, sender);
    end else begin
      u_fabric.release_hold(CH_SNP, anchor);
    end
    if (handle >= 0) expect_okay(handle, what);
    wait_quiet();
    stop_watching();

    // Nothing of the stray data anywhere
    if (kind != OWE_IO_WRITE) check(completions_to(requester) == 1, $sformatf("%s: %0d completions", what,
                                                                            completions_to(requester)));
    expect_state(sender, line, ST_I);
    if (kind inside {OWE_ATOMIC, OWE_IO_WRITE}) begin
      check(memory_writes_of(line) == writes_before + 1,
            $sformatf("%s: %0d memory writes, expected one", what, memory_writes_of(line) - writes_before));
      expect_memory_current(line);
    end else begin
      expect_state(requester, line, ST_M);
      check(memory_writes_of(line) == writes_before,
            $sformatf("%s: %0d memory writes, expected none", what, memory_writes_of(line) - writes_before));
      check(u_mem.read_line(line) == memory_before && sph_model_mem_version(line) == memory_version,
            $sformatf("%s: memory of line 0x%0h changed", what, line));
    end
    expect_log_empty(what);
    $display("%s: %s: one record, data kept", test_name, what);
  endtask

  // The owner answers its recall and then sends snoop data again, while the
  // tracker still waits for the sharer's answer to its kill
  static task tracker_recall_twice(longint line);
    int owner = 0;
    int sharer = 1;
    int requester = 3;
    int hid;
    string what = "owner answering its recall twice";
    agent_op(owner, CMD_STORE, line);
    agent_op(sharer, CMD_LOAD, line);
    wait_quiet();
    clear_watch(line);
    watch_sender(owner);
    u_fabric.hold(CH_SNP, sharer);
    command(requester, CMD_START_STORE, line);
    wait_seen(SEEN_OWN_DATA, "snoop data of the recalled owner");
    hid = snoop_hid(line, owner, int'(SNP_RECALL));
    send_stray(owner, hid, line);
    expect_one_protocol_record(what, owner, line);
    check(u_monitor.watch_completions.size() == 0, $sformatf("%s: completion before the kill was answered", what));
    u_fabric.release_hold(CH_SNP, sharer);
    wait_quiet();
    stop_watching();
    check(completions_to(requester) == 1, $sformatf("%s: %0d completions", what, completions_to(requester)));
    expect_state(requester, line, ST_M);
    check(memory_writes_of(line) == 0, $sformatf("%s: %0d memory writes", what, memory_writes_of(line)));
    expect_log_empty(what);
  endtask

  // Rounds are numbered from 0 over the kinds and the three timings
  static task owe_rounds(owe_case_e first, owe_case_e last);
    int round = 0;
    for (int k = int'(first); k <= int'(last); k++) begin
      for (int t = 0; t < 3; t++) begin
        if (round_on(round)) owe_round(owe_case_e'(k), stray_timing_e'(t), line_of(190, 1 + 3 * k + t));
        round++;
      end
    end
  endtask

  static task test_stray_data_tracker_targets();
    stray_setup();
    owe_rounds(OWE_FETCH_OWNED, OWE_IO_WRITE);
    if (round_on(15)) tracker_recall_twice(line_of(190, 30));
    drain_caches();
  endtask

  // A forward-done from a kill or kill-all target, ahead of its snoop-ack
  static task test_stray_forward_done_targets();
    int round = 0;
    owe_case_e last = NUM_PORTS > 8 ? OWE_COUNT_IDLE : OWE_IO_WRITE;
    stray_setup();
    for (int k = int'(OWE_FETCH_OWNED); k <= int'(last); k++) begin
      if (round_on(round)) owe_round(owe_case_e'(k), STRAY_BEFORE, line_of(196, 1 + k), 1'b1);
      round++;
    end
    drain_caches();
  endtask

  static task test_stray_data_count_targets();
    if (NUM_PORTS <= 8) $fatal(1, "%s needs the large build", test_name);
    stray_setup();
    owe_rounds(OWE_COUNT_HOLDER, OWE_COUNT_IDLE);
    drain_caches();
  endtask

  // An atomic recalls the owner of its line and kills the sharer. The owner
  // evicts while the recall waits in the fabric, so the tracker takes the
  // flushed line into its data slot, and the owner answers the recall with
  // snoop-ack I. ACK_GAP cycles before that snoop-ack (first beats at the
  // slice) the owner also sends snoop-data M naming the tracker, with an
  // older version of the line. The sharer's snoop-ack waits until both have
  // arrived. One of the owner's two answers is logged, and the atomic must
  // work on the flushed line.
  static task test_stray_recall_data_tracker();
    int gap = plusarg_int("ACK_GAP", 2);
    int owner = 0;
    int sharer = 1;
    int requester = 3;
    int hid;
    int key;
    longint line = line_of(195, 1);
    longint version;
    longint unsigned expected_old;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] older;
    command_t entry;
    string what;

    stray_setup();
    agent_op(owner, CMD_STORE, line);
    agent_op(owner, CMD_STORE, line);
    agent_op(sharer, CMD_LOAD, line);
    expect_state(owner, line, ST_O);
    get_version(owner, line, version);
    older = version_data(line, version - 1);
    entry.op = CMD_ATOMIC;
    entry.line = line;
    entry.args = make_args(ATOMIC_ADD, 1'b1, 2, 64'h11);
    expected_old = operand_value(version_data(line, version), entry.args.word, entry.args.wide);
    wait_quiet();
    clear_watch(line);

    // The recall and the sharer's answer stay in the fabric
    u_fabric.hold(CH_SNP, owner);
    u_fabric.hold(CH_RSP_IN, sharer);
    commands[requester].push_back(entry);
    wait_pending(CH_SNP, owner, line, int'(SNP_RECALL), "recall of the owner");
    hid = held_snoop_hid(owner, line);
    check(hid_is_tracker(hid_t'(hid)), $sformatf("recall of line 0x%0h from home id %0d", line, hid));
    wait_held_answer(sharer, "snoop-ack of the sharer");
    what = $sformatf("snoop-data from recall target %0d to tracker %0d, %0d cycles before its snoop-ack", owner,
                     hid, gap);

    // The owner evicts, and then answers the recall with snoop-ack I, which
    // stays in the fabric
    agent_op(owner, CMD_EVICT, line);
    repeat (60) @(posedge clk);
    u_fabric.hold(CH_RSP_IN, owner);
    u_fabric.release_hold(CH_SNP, owner);
    wait_pending(CH_RSP_IN, owner, -1, int'(RIN_SNOOP_ACK), "snoop-ack of the recalled owner");
    repeat (60) @(posedge clk);

    // The packet and the snoop-ack, each handed over between edges
    watch_sender(owner);
    u_monitor.expect_stray(owner, hid);
    @(posedge clk);
    #1;
    if (gap >= 0) begin
      send_data_packet(owner, DIN_SNOOP_DATA, 0, hid, ST_M, line, older);
      repeat (gap) @(posedge clk);
      #1;
      u_fabric.release_hold(CH_RSP_IN, owner);
    end else begin
      u_fabric.release_hold(CH_RSP_IN, owner);
      repeat (-gap) @(posedge clk);
      #1;
      send_data_packet(owner, DIN_SNOOP_DATA, 0, hid, ST_M, line, older);
    end
    wait_snoop_ack(owner, hid, "snoop-ack of the recalled owner");
    wait_snoop_data(owner, hid, "snoop-data of the recalled owner");
    key = owner * 1024 + hid;
    check(snoop_ack_cycle[key] - snoop_data_cycle[key] == longint'(gap),
          $sformatf("%s: the packet and the snoop-ack reached the slice at cycles %0d and %0d", what,
                    snoop_data_cycle[key], snoop_ack_cycle[key]));
    expect_one_protocol_record(what, owner, line);

    u_fabric.release_hold(CH_RSP_IN, sharer);
    wait_agent(requester);
    wait_quiet();
    stop_watching();
    check(agent_atomic_old[requester] == expected_old,
          $sformatf("%s: atomic-old 0x%0h, expected 0x%0h from the flushed version %0d", what,
                    agent_atomic_old[requester], expected_old, version));
    expect_memory_current(line);
    expect_state(owner, line, ST_I);
    expect_state(sharer, line, ST_I);
    expect_log_empty(what);
    $display("%s: %s: one record, atomic on the flushed line", test_name, what);
  endtask

  // Back-invalidation slots

  // Every way of the set holds a line in O with one sharer
  static task fill_set_shared_dirty(int set);
    for (int k = 0; k < SET_WAYS; k++) begin
      agent_op((2 * k) % NUM_PORTS, CMD_STORE, set_line(set, k + 1));
      agent_op((2 * k + 1) % NUM_PORTS, CMD_LOAD, set_line(set, k + 1));
    end
  endtask

  // A miss in the set takes a slot, whose snoops all stay in the fabric
  static task start_held_slot(int set, int tag, int requester, output longint victim, output int slot_hid,
                              output int recalled, output int killed);
    int dst;
    int op;
    hold_all(CH_SNP, 1'b1);
    command(requester, CMD_START_LOAD, set_line(set, tag));
    wait_slot_snoop(dst, victim, op, "snoop of a victim");
    repeat (20) @(posedge clk);
    recalled = -1;
    killed = -1;
    slot_hid = -1;
    foreach (u_fabric.pool[CH_SNP][i]) begin
      if (u_fabric.pool[CH_SNP][i].line == victim && hid_is_slot(u_fabric.pool[CH_SNP][i].snp.hid)) begin
        slot_hid = int'(u_fabric.pool[CH_SNP][i].snp.hid);
        if (u_fabric.pool[CH_SNP][i].op == int'(SNP_RECALL)) recalled = u_fabric.pool[CH_SNP][i].dst;
        if (u_fabric.pool[CH_SNP][i].op == int'(SNP_KILL)) killed = u_fabric.pool[CH_SNP][i].dst;
      end
    end
  endtask

  // The owner answers its recall, then sends snoop data again while the slot
  // waits for the sharer's answer to its kill
  static task slot_recall_twice(int set);
    int requester = NUM_PORTS - 1;
    int owner;
    int sharer;
    int waiter;
    int slot_hid;
    longint victim;
    longint version;
    string what = "owner answering a slot's recall twice";

    fill_set_shared_dirty(set);
    wait_quiet();
    start_held_slot(set, SET_WAYS + 1, requester, victim, slot_hid, owner, sharer);
    check(owner >= 0 && sharer >= 0, $sformatf("%s: victim 0x%0h got no recall and kill", what, victim));
    get_version(owner, victim, version);
    waiter = (sharer + 1) % NUM_PORTS == owner ? (sharer + 2) % NUM_PORTS : (sharer + 1) % NUM_PORTS;
    clear_watch(victim);

    watch_sender(owner);
    hold_all(CH_SNP, 1'b0);
    u_fabric.hold(CH_SNP, sharer);
    wait_seen(SEEN_OWN_DATA, "snoop data of the recalled owner");
    send_stray(owner, slot_hid, victim);
    expect_one_protocol_record(what, owner, victim);

    // The slot ends on the sharer's answer, and a read of the victim waits for it
    command(waiter, CMD_START_LOAD, victim);
    repeat (150) @(posedge clk);
    check(completions_to(waiter) == 0, $sformatf("%s: the victim was read before the kill was answered", what));
    u_fabric.release_hold(CH_SNP, sharer);
    wait_quiet();
    stop_watching();
    check(memory_writes_of(victim) == 1, $sformatf("%s: %0d memory writes of the victim, expected one", what,
                                                   memory_writes_of(victim)));
    expect_memory(victim, version);
    check(sph_model_mem_version(victim) == version, $sformatf("%s: the model's memory holds version %0d, expected %0d",
                                                              what, sph_model_mem_version(victim), version));
    expect_held(waiter, victim);
    expect_log_empty(what);
    $display("%s: %s: victim 0x%0h written once with version %0d", test_name, what, victim, version);
  endtask

  // A count-mode victim without an owner gets kill-all from its slot. One
  // target sends stray data around its answer while another's kill-all stays
  // in the fabric. The slot's write-back entry must go unused.
  static task slot_count_round(int set, bit holder, stray_timing_e timing);
    longint line = set_line(set, 1);
    int sender = holder ? 1 : 25;
    int anchor = 30;
    int requester = 21;
    int waiter = 22;
    int slot_hid;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_before;
    string what = $sformatf("kill-all target of a slot %s, stray data %s", held_text(holder),
                            timing_name(timing));

    for (int s = 0; s < 6; s++) agent_op(s, CMD_LOAD, line);
    for (int k = 2; k <= SET_WAYS; k++) agent_op(6 + (k - 2), CMD_STORE, set_line(set, k));
    wait_quiet();
    memory_before = u_mem.read_line(line);
    clear_watch(line);

    u_fabric.hold(CH_SNP, anchor);
    u_fabric.hold(CH_RSP_IN, sender);
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    wait_pending(CH_SNP, anchor, line, int'(SNP_KILL_ALL), "kill-all of the count-mode victim");
    wait_held_answer(sender, "answer of the stray sender");
    slot_hid = snoop_hid(line, sender, int'(SNP_KILL_ALL));
    check(hid_is_slot(hid_t'(slot_hid)), $sformatf("%s: kill-all from home id %0d", what, slot_hid));
    stray_around_answer(sender, slot_hid, line, timing);
    expect_one_protocol_record(what, sender, line);
    command(waiter, CMD_START_LOAD, line);
    if (timing == STRAY_BEFORE) begin
      u_fabric.release_hold(CH_SNP, anchor);
      repeat (150) @(posedge clk);
      check(completions_to(waiter) == 0, $sformatf("%s: the victim was read before the sender answered", what));
      u_fabric.release_hold(CH_RSP_IN, sender);
    end else begin
      u_fabric.release_hold(CH_SNP, anchor);
    end
    wait_quiet();
    stop_watching();
    check(slot_snoops_of(line, int'(SNP_KILL_ALL)) == NUM_PORTS,
          $sformatf("%s: %0d kill-all snoops, expected %0d", what, slot_snoops_of(line, int'(SNP_KILL_ALL)),
                    NUM_PORTS));
    check(memory_writes_of(line) == 0, $sformatf("%s: %0d memory writes of the victim", what, memory_writes_of(line)));
    check(u_mem.read_line(line) == memory_before, $sformatf("%s: memory of the victim changed", what));
    expect_state(waiter, line, ST_E);
    expect_log_empty(what);
    $display("%s: %s: one record, no memory write", test_name, what);
  endtask

  // A shared-by-all victim with an O owner and a sharer is recovered by its
  // slot while one recover stays in the fabric. Either an agent without a
  // copy of the victim (the reader of the line beside it) sends stray data
  // after its answer, or the owner sends snoop data a second time. Memory
  // must get the owner's data, once.
  static task slot_recover_round(int set, bit owner_twice);
    longint victim = set_line(set, 1);
    longint beside = set_line(set, 2);
    int owner = 0;
    int sharer = 1;
    int reader = 2;
    int waiter = 4;
    int anchor = NUM_PORTS - 2;
    int requester = NUM_PORTS - 1;
    int sender = owner_twice ? owner : reader;
    int slot_hid;
    int writes_before;
    longint version;
    string what = recover_text(owner_twice);

    agent_op(5 % NUM_PORTS, CMD_LOAD, beside);
    agent_op(owner, CMD_STORE, victim);
    settle();
    lose_directory(victim, set, sharer, CMD_LOAD, reader, beside);
    expect_state(owner, victim, ST_O);
    get_version(owner, victim, version);
    wait_quiet();
    writes_before = memory_writes_of(victim);
    clear_watch(victim);

    // Every other way is held for a done-ack, so the slot takes the damaged line
    u_fabric.hold_op(CH_RSP_IN, int'(RIN_DONE_ACK));
    for (int k = 2; k <= SET_WAYS; k++) command((k + 1) % NUM_PORTS, CMD_START_LOAD, set_line(set, k));
    wait_fabric_count(CH_RSP_IN, int'(RIN_DONE_ACK), SET_WAYS - 1, "held done-acks");
    u_fabric.hold(CH_SNP, anchor);
    if (!owner_twice) u_fabric.hold(CH_RSP_IN, sender);
    watch_sender(sender);
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    wait_pending(CH_SNP, anchor, victim, int'(SNP_RECOVER), "recover of the damaged victim");
    slot_hid = held_snoop_hid(anchor, victim);
    check(hid_is_slot(hid_t'(slot_hid)), $sformatf("%s: recover from home id %0d", what, slot_hid));
    u_fabric.release_op(CH_RSP_IN, int'(RIN_DONE_ACK));

    if (owner_twice) begin
      wait_seen(SEEN_OWN_DATA, "snoop data of the owner");
      send_stray(owner, slot_hid, victim);
    end else begin
      wait_held_answer(sender, "answer of the agent without a copy");
      stray_around_answer(sender, slot_hid, victim, STRAY_AFTER);
    end
    expect_one_protocol_record(what, sender, victim);
    command(waiter, CMD_START_LOAD, victim);
    repeat (150) @(posedge clk);
    check(completions_to(waiter) == 0, $sformatf("%s: the victim was read before the recover ended", what));
    u_fabric.release_hold(CH_SNP, anchor);
    wait_quiet();
    stop_watching();
    check(slot_snoops_of(victim, int'(SNP_RECOVER)) == NUM_PORTS,
          $sformatf("%s: %0d recover snoops, expected %0d", what, slot_snoops_of(victim, int'(SNP_RECOVER)),
                    NUM_PORTS));
    check(memory_writes_of(victim) == writes_before + 1,
          $sformatf("%s: %0d memory writes of the victim, expected one", what,
                    memory_writes_of(victim) - writes_before));
    expect_memory(victim, version);
    expect_held(waiter, victim);
    expect_log_empty(what);
    $display("%s: %s: victim 0x%0h written once with version %0d", test_name, what, victim, version);
  endtask

  static task test_stray_data_slot_targets();
    stray_setup();
    if (round_on(0)) slot_recall_twice('h6e1);
    drain_caches();
    if (round_on(1)) slot_recover_round(error_set(10), 1'b0);
    drain_caches();
    if (round_on(2)) slot_recover_round(error_set(11), 1'b1);
    drain_caches();
  endtask

  // Rounds 0 to 2 send from an agent without a copy, 3 to 5 from a holder
  static task test_stray_data_slot_kill_all();
    if (NUM_PORTS <= 8) $fatal(1, "%s needs the large build", test_name);
    stray_setup();
    for (int round = 0; round < 6; round++) begin
      if (round_on(round)) slot_count_round('h6e8 + round, round >= 3, stray_timing_e'(round % 3));
      drain_caches();
    end
  endtask

  // Stash targets

  // Agent 2 holds the line, and its kill stays in the fabric while the
  // target answers the stash snoop of a whole-line write
  static task stash_round(longint line, bit decline, stray_timing_e timing);
    int holder = 2;
    int target = 5;
    int handle;
    int hid;
    int writes_before = memory_writes_of(line);
    string what = $sformatf("stash target that %s, stray data %s", decline_text(decline), timing_name(timing));

    set_decline(target, decline ? 100 : 0);
    agent_op(holder, CMD_LOAD, line);
    wait_quiet();
    clear_watch(line);
    u_fabric.hold(CH_SNP, holder);
    u_fabric.hold(CH_RSP_IN, target);
    stash_write(2, line, target, 1'b1, handle);
    wait_held_answer(target, "answer of the stash target");
    hid = snoop_hid(line, target, int'(SNP_STASH));
    check(hid_is_tracker(hid_t'(hid)), $sformatf("%s: stash snoop from home id %0d", what, hid));
    stray_around_answer(target, hid, line, timing);
    expect_one_protocol_record(what, target, line);
    if (timing == STRAY_BEFORE) begin
      u_fabric.release_hold(CH_SNP, holder);
      repeat (150) @(posedge clk);
      check(stash_log[stash_of(line, target)].fill_sent < 0, $sformatf("%s: stash fill before the answer", what));
      u_fabric.release_hold(CH_RSP_IN, target);
    end else begin
      u_fabric.release_hold(CH_SNP, holder);
    end
    expect_okay(handle, what);
    wait_quiet();
    stop_watching();
    if (decline) begin
      expect_declined(line, target, what);
      expect_uncached(line);
    end else begin
      expect_accepted(line, target, what);
    end
    expect_state(holder, line, ST_I);
    check(memory_writes_of(line) == writes_before + 1,
          $sformatf("%s: %0d memory writes, expected one", what, memory_writes_of(line) - writes_before));
    expect_memory_current(line);
    expect_log_empty(what);
    $display("%s: %s: one record, written line kept", test_name, what);
  endtask

  static task test_stray_data_stash_target();
    int index = 1;
    stray_setup();
    stash_setup();
    for (int d = 0; d < 2; d++) begin
      for (int t = 0; t < 3; t++) begin
        if (round_on(index - 1)) stash_round(line_of(191, index), d == 1, stray_timing_e'(t));
        index++;
      end
    end
    set_decline(5, 0);
    drain_caches();
  endtask

  // Done-ack entries and trackers that wait for a done-ack

  // Every kind of answer from an agent that owes the home id nothing, while
  // a writer of the line waits behind the held done-ack. Each is logged once
  // with the line that the home id holds, and snoop data carries another line
  // so that the record shows which one it took. The writer must keep waiting.
  static task answers_to_waiting_id(int sender, int hid, longint line, longint other_line, int writer, string holder);
    rin_op_e ops[4] = '{RIN_SNOOP_ACK, RIN_FWD_DONE, RIN_STASH_ACCEPT, RIN_DONE_ACK};
    state_e states[4] = '{ST_I, ST_S, ST_I, ST_I};
    clear_watch(line);
    command(writer, CMD_START_STORE, line);
    repeat (100) @(posedge clk);
    check(completions_to(writer) == 0, $sformatf("%s %0d: a writer completed while the done-ack was held", holder,
                                                 hid));
    watch_sender(sender);
    foreach (ops[o]) begin
      string what = $sformatf("%s to %s %0d", ops[o].name(), holder, hid);
      if (!round_on(o)) continue;
      u_monitor.expect_stray(sender, hid);
      send_response_flit(sender, ops[o], hid, states[o]);
      repeat (100) @(posedge clk);
      check(completions_to(writer) == 0, $sformatf("%s: a writer completed while the done-ack was held", what));
      expect_one_protocol_record(what, sender, line);
    end
    if (!round_on(4)) return;
    send_stray(sender, hid, other_line);
    repeat (100) @(posedge clk);
    check(completions_to(writer) == 0, $sformatf("snoop data to %s %0d: a writer completed while the done-ack was held",
                                                 holder, hid));
    expect_one_protocol_record($sformatf("snoop data to %s %0d", holder, hid), sender, line);
  endtask

  // Rounds 0 to 3 send snoop-ack, forward-done, stash-accept and done-ack,
  // round 4 snoop data
  static task test_stray_answers_done_ack_entry();
    int requester = 1;
    int sender = NUM_PORTS - 1;
    int writer = NUM_PORTS - 2;
    int hid;
    longint line = line_of(192, 1);
    longint other_line = line_of(193, 1);
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] other_before = u_mem.read_line(other_line);

    // A done-ack entry holds the line while the requester's done-ack waits
    stray_setup();
    clear_watch(line);
    u_fabric.hold(CH_RSP_IN, requester);
    agent_op(requester, CMD_LOAD, line);
    wait_held_answer(requester, "done-ack of the fill");
    hid = u_monitor.watch_completions[0].hid;
    check(hid_is_done_ack(hid_t'(hid)), $sformatf("fill at an idle slice named home id %0d", hid));
    repeat (50) @(posedge clk);
    answers_to_waiting_id(sender, hid, line, other_line, writer, "done-ack entry");
    u_fabric.release_hold(CH_RSP_IN, requester);
    wait_quiet();
    stop_watching();
    expect_state(writer, line, ST_M);
    expect_state(requester, line, ST_I);
    check(memory_writes_of(line) == 0 && memory_writes_of(other_line) == 0, "memory was written");
    check(u_mem.read_line(other_line) == other_before, "memory of the stray data's line changed");
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // The same against a tracker that waits for its done-ack, because held
  // done-acks fill the table and the last fill names its tracker
  static task test_stray_answers_waiting_tracker();
    int sender = NUM_PORTS - 1;
    int writer = NUM_PORTS - 2;
    int loaders = DONE_ACKS + 1;
    int hid;
    longint line = line_of(192, 2 + DONE_ACKS);
    longint other_line = line_of(193, 1);
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] other_before = u_mem.read_line(other_line);

    stray_setup();
    for (int k = 0; k < loaders; k++) u_fabric.hold(CH_RSP_IN, k);
    for (int k = 0; k < loaders; k++) begin
      longint each = line_of(192, 2 + k);
      clear_watch(each);
      agent_op(k, CMD_LOAD, each);
      wait_held_answer(k, "done-ack of the fill");
    end
    hid = u_monitor.watch_completions[0].hid;
    check(hid_is_tracker(hid_t'(hid)), $sformatf("fill with the done-ack table full named home id %0d", hid));
    repeat (50) @(posedge clk);
    answers_to_waiting_id(sender, hid, line, other_line, writer, "tracker");
    for (int k = 0; k < loaders; k++) u_fabric.release_hold(CH_RSP_IN, k);
    wait_quiet();
    stop_watching();
    expect_state(writer, line, ST_M);
    expect_state(loaders - 1, line, ST_I);
    check(memory_writes_of(line) == 0 && memory_writes_of(other_line) == 0, "memory was written");
    check(u_mem.read_line(other_line) == other_before, "memory of the stray data's line changed");
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // Stale snoop data naming a home id that a later transaction on another
  // line now holds. The sender is not a target of that transaction.

  static task test_stray_data_reused_hid();
    int set = 'h6f3;
    longint first = line_of(194, 1);
    longint second = line_of(194, 2);
    int first_hid;
    int second_hid;
    int old_owner;
    int old_sharer;
    int owner;
    int sharer;
    int sender;
    int waiter;
    int requester = 3;
    longint victim;
    longint old_victim;
    longint version;
    longint old_version;
    int old_writes;

    stray_setup();

    // Trackers: the owner of the first line answers its recall and sends the
    // same data again once another tracker recalls the second line
    agent_op(0, CMD_STORE, first);
    agent_op(1, CMD_LOAD, first);
    agent_op(4, CMD_STORE, second);
    agent_op(5, CMD_LOAD, second);
    wait_quiet();
    agent_op(2, CMD_STORE, first);
    wait_quiet();
    first_hid = snoop_hid(first, 0, int'(SNP_RECALL));
    clear_watch(second);
    u_fabric.hold(CH_SNP, 4);
    command(6, CMD_START_STORE, second);
    wait_pending(CH_SNP, 4, second, int'(SNP_RECALL), "recall of the second line");
    second_hid = held_snoop_hid(4, second);
    $display("%s: first line recalled by home id %0d, second by %0d", test_name, first_hid, second_hid);
    watch_sender(0);
    send_stray(0, second_hid, first);
    expect_one_protocol_record("stale snoop data to a tracker", 0, second);
    u_fabric.release_hold(CH_SNP, 4);
    wait_quiet();
    stop_watching();
    check(completions_to(6) == 1, $sformatf("second writer got %0d completions", completions_to(6)));
    expect_state(6, second, ST_M);
    check(memory_writes_of(first) == 0 && memory_writes_of(second) == 0, "memory was written");
    expect_log_empty("after the stale data to a tracker");

    // Slots: the owner of the first victim sends its data again once a
    // second slot recalls another victim
    fill_set_shared_dirty(set);
    wait_quiet();
    start_held_slot(set, SET_WAYS + 1, requester, old_victim, first_hid, old_owner, old_sharer);
    get_version(old_owner, old_victim, old_version);
    hold_all(CH_SNP, 1'b0);
    wait_quiet();

    // The new line is made dirty too, so any second victim has data for memory
    agent_op(requester, CMD_STORE, set_line(set, SET_WAYS + 1));
    old_writes = memory_writes_of(old_victim);
    start_held_slot(set, SET_WAYS + 2, requester, victim, second_hid, owner, sharer);
    check(owner >= 0, $sformatf("victim 0x%0h got no recall", victim));
    get_version(owner, victim, version);
    $display("%s: first victim 0x%0h recalled by home id %0d, second 0x%0h by %0d", test_name, old_victim, first_hid,
             victim, second_hid);
    sender = old_owner;
    while (sender == owner || sender == sharer) sender = (sender + 1) % NUM_PORTS;
    watch_sender(sender);
    send_stray(sender, second_hid, old_victim);
    expect_one_protocol_record("stale snoop data to a slot", sender, victim);
    waiter = (owner + 1) % NUM_PORTS;
    while (waiter == owner || waiter == sharer) waiter = (waiter + 1) % NUM_PORTS;
    command(waiter, CMD_START_LOAD, victim);
    hold_all(CH_SNP, 1'b0);
    wait_quiet();
    stop_watching();
    check(memory_writes_of(victim) == 1, $sformatf("second victim written %0d times", memory_writes_of(victim)));
    check(memory_writes_of(old_victim) == old_writes, "first victim written again");
    expect_memory(victim, version);
    expect_memory(old_victim, old_version);
    expect_held(waiter, victim);
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // A stray snoop-ack names the tracker of a fetch around the time its fill
  // leaves, and snoop-acks naming unused home ids follow it in every cycle.
  // Meanwhile the tracker hands its line to a done-ack entry, frees, and takes
  // a fetch of another line. The tracker's record must give the line that the
  // tracker held when the stray snoop-ack arrived. Rounds 1 to 4 move the
  // stray snoop-ack one cycle earlier each, from one cycle before the fill,
  // and the second fetch follows the fill. Rounds 5 to 10 send the stray
  // snoop-ack so that it reaches the tracker in its last busy cycle, and let
  // the second fetch go 0 to 5 cycles after the fill, so that in some round
  // it takes the tracker as soon as the tracker is free. At least one round
  // must see the tracker taken again before its record is in the log.
  static task test_stray_answer_tracker_reused();
    int requester = 1;
    int next_requester = 2;
    int sender = NUM_PORTS - 1;
    int blockers = 7;
    int rounds = 10;
    int lead;
    longint fetch_at;
    bit fetch_released;
    int unused_hid = int'(NUM_HOME_IDS);
    int met = 0;
    int tracker;
    int key;
    int zero_records;
    int line_records;
    int level;
    int overflow;
    longint released;
    longint fill_delay = -1;
    longint stray_at;
    longint fill_at;
    longint line;
    longint next_line;
    mem_knobs_t memory = mem_default_knobs();
    bit valid;
    error_record_t record;
    string what;

`ifdef SPH_NETLIST
    $fatal(1, "%s needs the RTL's tracker signals", test_name);
`endif
    stray_setup();
    u_fabric.configure(fabric_default_knobs());
    memory.fixed = 1'b1;
    memory.fixed_latency = 20;
    u_mem.configure(memory);

    // Round 0 sends no stray answer and measures the fill's delay from the
    // fetch's release into the fabric. The done-acks wait in the fabric, so
    // the response link carries only the stray answers.
    for (int round = 0; round <= rounds; round++) begin
      line = line_of(200 + round, 1);
      next_line = line_of(220 + round, 1);
      clear_watch(line);
      clear_watch(next_line);
      u_fabric.hold(CH_RSP_IN, requester);
      u_fabric.hold(CH_RSP_IN, next_requester);
      u_fabric.hold(CH_REQ, requester);
      u_fabric.hold(CH_REQ, next_requester);
      command(requester, CMD_START_LOAD, line);
      command(next_requester, CMD_START_LOAD, next_line);
      wait_pending(CH_REQ, requester, line, -1, "fetch of the first line");
      wait_pending(CH_REQ, next_requester, next_line, -1, "fetch of the second line");
      repeat (20) @(posedge clk);
      #1;
      released = cycle;
      u_fabric.release_hold(CH_REQ, requester);

      if (round == 0) begin
        while (!completion_cycle.exists(line * 64 + requester)) @(posedge clk);
        fill_delay = completion_cycle[line*64+requester] - released;
        $display("%s: fill of line 0x%0h leaves %0d cycles after its fetch", test_name, line, fill_delay);
        @(posedge clk);
        #1;
        u_fabric.release_hold(CH_REQ, next_requester);
      end else begin
        while (!reuse_alloc_tracker.exists(line)) @(posedge clk);
        tracker = reuse_alloc_tracker[line];
        watch_sender(sender);

        // The stray snoop-ack lead + 1 cycles ahead of the fill, then the
        // unused ids, each handed over between edges. The tracker frees three
        // cycles after its fill leaves, so a lead of -1 reaches it in its last
        // busy cycle.
        lead = (round <= 4) ? round : -1;
        fetch_at = (round <= 4) ? -1 : released + fill_delay + round - 5;
        fetch_released = 1'b0;
        while (cycle < released + fill_delay - lead - 2) @(posedge clk);
        #1;
        u_monitor.expect_stray(sender, tracker);
        send_response_flit(sender, RIN_SNOOP_ACK, tracker, ST_I);
        for (int b = 0; b < blockers; b++) begin
          @(posedge clk);
          #1;
          if (!fetch_released && fetch_at >= 0 && cycle >= fetch_at) begin
            u_fabric.release_hold(CH_REQ, next_requester);
            fetch_released = 1'b1;
          end
          u_monitor.expect_stray(sender, unused_hid + b);
          send_response_flit(sender, RIN_SNOOP_ACK, unused_hid + b, ST_I);
        end

        // The second fetch follows the fill
        while (!completion_cycle.exists(line * 64 + requester)) @(posedge clk);
        #1;
        if (!fetch_released) u_fabric.release_hold(CH_REQ, next_requester);
        repeat (60) @(posedge clk);

        key = sender * 1024 + tracker;
        stray_at = snoop_ack_cycle.exists(key) ? snoop_ack_cycle[key] : -1;
        fill_at = completion_cycle[line*64+requester];
        what = $sformatf("round %0d: stray snoop-ack to tracker %0d of line 0x%0h at cycle %0d, fill at %0d", round,
                         tracker, line, stray_at, fill_at);
        if (lead > 0) begin
          check(stray_at >= 0 && stray_at < fill_at, $sformatf("%s, expected the snoop-ack first", what));
        end else begin
          check(stray_at == fill_at - lead,
                $sformatf("%s, expected the snoop-ack %0d cycles after the fill", what, -lead));
        end
        if (reuse_alloc_tracker.exists(next_line) && reuse_alloc_tracker[next_line] == tracker &&
            reuse_take_cycle.exists(tracker) && reuse_take_cycle[tracker] > reuse_alloc_cycle[next_line]) begin
          met++;
        end
        $display("%s: %s, tracker of line 0x%0h %0d taken at %0d, record in the log at %0d", test_name, what, next_line,
                 reuse_alloc_tracker.exists(next_line) ? reuse_alloc_tracker[next_line] : -1,
                 reuse_alloc_cycle.exists(next_line) ? reuse_alloc_cycle[next_line] : -1,
                 reuse_take_cycle.exists(tracker) ? reuse_take_cycle[tracker] : -1);

        // One record per stray answer, the tracker's with the first line
        log_status(level, overflow);
        check(level == blockers + 1 && overflow == 0,
              $sformatf("%s: the log holds %0d records and lost %0d, expected %0d", what, level, overflow,
                        blockers + 1));
        zero_records = 0;
        line_records = 0;
        for (int r = 0; r <= blockers; r++) begin
          log_head(valid, record);
          check(valid && record.error_class == 3 && record.agent == sender && record.way == 0,
                $sformatf("%s: record %s", what, record_text(record)));
          if (record.line == 0 && record.set == 0) begin
            zero_records++;
          end else begin
            check(record.line == line && record.set == set_of_line(line),
                  $sformatf("%s: record %s, expected line 0x%0h", what, record_text(record), line));
            line_records++;
          end
          log_pop();
        end
        check(zero_records == blockers && line_records == 1,
              $sformatf("%s: %0d records with line zero and %0d with the line, expected %0d and one", what,
                        zero_records, line_records, blockers));
        register_write("INT_STATUS", class_bit(3));
        stop_watching();
      end

      u_fabric.release_hold(CH_RSP_IN, requester);
      u_fabric.release_hold(CH_RSP_IN, next_requester);
      wait_quiet();
      expect_state(requester, line, ST_E);
      expect_state(next_requester, next_line, ST_E);
    end
    check(met > 0, $sformatf("in no round was the tracker taken again before its record was in the log (%0d rounds)",
                             rounds));
    expect_log_empty("at the end");
    drain_caches();
  endtask

endclass

`SPH_TB_TEST("stray_answer_tracker_reused", StrayTests::test_stray_answer_tracker_reused())
`SPH_TB_TEST("stray_data_tracker_targets", StrayTests::test_stray_data_tracker_targets())
`SPH_TB_TEST("stray_data_count_targets", StrayTests::test_stray_data_count_targets())
`SPH_TB_TEST("stray_forward_done_targets", StrayTests::test_stray_forward_done_targets())
`SPH_TB_TEST("stray_data_slot_targets", StrayTests::test_stray_data_slot_targets())
`SPH_TB_TEST("stray_data_slot_kill_all", StrayTests::test_stray_data_slot_kill_all())
`SPH_TB_TEST("stray_data_stash_target", StrayTests::test_stray_data_stash_target())
`SPH_TB_TEST("stray_answers_done_ack_entry", StrayTests::test_stray_answers_done_ack_entry())
`SPH_TB_TEST("stray_answers_waiting_tracker", StrayTests::test_stray_answers_waiting_tracker())
`SPH_TB_TEST("stray_data_reused_hid", StrayTests::test_stray_data_reused_hid())
`SPH_TB_TEST("stray_recall_data_tracker", StrayTests::test_stray_recall_data_tracker())
