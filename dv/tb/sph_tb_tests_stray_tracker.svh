// Unexpected answers that reach one tracker close together, included in sph_tb_tests.svh

// Causes of one round: a stray answer on the response link, stray snoop data
// on the data link, or an eviction from an agent that holds no copy
typedef enum int {
  CAUSE_SNOOP_ACK,
  CAUSE_FORWARD_DONE,
  CAUSE_SNOOP_DATA,
  CAUSE_DROP,
  CAUSE_FLUSH
} stray_cause_e;

typedef struct {
  stray_cause_e kind;
  int           agent;
  // Cycle at the slice's port, counted from the held snoop's cycle there
  int           offset;
} stray_event_t;

// Port cycles of inbound flits by agent: answers by home id, beat 0 of snoop
// data by home id, and drops and flushes of the line under test
longint tracker_stray_answer_at[int];
longint tracker_stray_data_at[int];
longint tracker_stray_evict_at[int];
longint tracker_stray_line = -1;

// The owner holds the line in M and the requester asks for it shared
localparam int STRAY_OWNER = 1;
localparam int STRAY_SHARER = 2;
localparam int STRAY_REQUESTER = 3;

// A flit pushed into the fabric just after an edge reaches the slice's port
// this many edges later, with every delay at one cycle
localparam int STRAY_PORT_LAG = 2;

always @(posedge clk) begin
  if (!rst_n) begin
    tracker_stray_answer_at.delete();
    tracker_stray_data_at.delete();
    tracker_stray_evict_at.delete();
  end else begin
    if (rsp_in_valid && !junk && rsp_in_flit.op != RIN_DONE_ACK) begin
      tracker_stray_answer_at[int'(rsp_in_flit.src)*1024+int'(rsp_in_flit.hid)] = cycle;
    end
    if (dat_in_valid && !junk && dat_in_flit.beat == 1'b0 && dat_in_flit.op == DIN_SNOOP_DATA) begin
      tracker_stray_data_at[int'(dat_in_flit.src)*1024+int'(dat_in_flit.hid)] = cycle;
    end
    if (dat_in_valid && !junk && dat_in_flit.beat == 1'b0 && dat_in_flit.op == DIN_FLUSH &&
        longint'(dat_in_flit.line) == tracker_stray_line) begin
      tracker_stray_evict_at[int'(dat_in_flit.src)] = cycle;
    end
    if (req_valid && !junk && req_flit.op == REQ_DROP && longint'(req_flit.line) == tracker_stray_line) begin
      tracker_stray_evict_at[int'(req_flit.src)] = cycle;
    end
  end
end

class StrayTrackerTests extends StrayTests;

  static error_record_t popped[$];
  static bit            popper_stop;

  static function string cause_name(stray_cause_e kind);
    case (kind)
      CAUSE_SNOOP_ACK: return "snoop-ack I";
      CAUSE_FORWARD_DONE: return "forward-done I";
      CAUSE_SNOOP_DATA: return "snoop-data M";
      CAUSE_DROP: return "drop";
      default: return "flush";
    endcase
  endfunction

  // Lists built by appending, since a conditional operator pads the shorter string
  static function string events_text(stray_event_t events[$]);
    string text = "";
    foreach (events[i]) begin
      if (i != 0) text = {text, ", "};
      text = {text, $sformatf("%s from agent %0d at +%0d", cause_name(events[i].kind), events[i].agent,
                              events[i].offset)};
    end
    return text;
  endfunction

  static function string agents_text(error_record_t records[$]);
    string text = "";
    if (records.size() == 0) return "none";
    foreach (records[i]) begin
      if (i != 0) text = {text, " "};
      text = {text, $sformatf("%0d", records[i].agent)};
    end
    return text;
  endfunction

  static function string held_name(bit kill);
    if (kill) return "kill";
    return "forward";
  endfunction

  static function string popped_text(bit pop);
    if (pop) return "popped meanwhile";
    return "not popped";
  endfunction

  static function string joined(string first, string second);
    if (first == "") return second;
    return {first, "; ", second};
  endfunction

  // Every delay one cycle, every partner ready, memory after 20 cycles
  static task quiet_partners();
    mem_knobs_t memory = mem_default_knobs();
    u_fabric.configure(fabric_default_knobs());
    memory.fixed = 1'b1;
    memory.fixed_latency = 20;
    u_mem.configure(memory);
  endtask

  // The owner takes the line in M and the requester sends fetch-shared. The
  // forward stays in the fabric, so the tracker waits for the owner's answer.
  // With kill set, the owner and the sharer share the line instead, the
  // requester sends fetch-owned, and both kills stay in the fabric.
  static task hold_snoop(longint line, bit kill, output int hid, output longint held_at);
    int op = kill ? int'(SNP_KILL) : int'(SNP_FWD_SHARED);
    if (kill) begin
      agent_op(STRAY_OWNER, CMD_LOAD, line);
      agent_op(STRAY_SHARER, CMD_LOAD, line);
    end else begin
      agent_op(STRAY_OWNER, CMD_STORE, line);
    end
    wait_quiet();
    clear_watch(line);
    tracker_stray_line = line;
    u_fabric.hold(CH_SNP, STRAY_OWNER);
    if (kill) u_fabric.hold(CH_SNP, STRAY_SHARER);
    command(STRAY_REQUESTER, kill ? CMD_START_STORE : CMD_START_LOAD, line);
    wait_pending(CH_SNP, STRAY_OWNER, line, op, {held_name(kill), " to the owner"});
    if (kill) wait_pending(CH_SNP, STRAY_SHARER, line, op, "kill of the sharer");
    hid = held_snoop_hid(STRAY_OWNER, line);
    check(hid >= 0 && hid_is_tracker(hid_t'(hid)), $sformatf("snoop of line 0x%0h from home id %0d", line, hid));
    held_at = -1;
    foreach (snoop_log[line][i]) begin
      if (snoop_log[line][i].dst == STRAY_OWNER && snoop_log[line][i].hid == hid) held_at = snoop_log[line][i].cycle;
    end
    check(held_at >= 0, $sformatf("no snoop of line 0x%0h to agent %0d at the port", line, STRAY_OWNER));
  endtask

  // The held snoops go on, and the transaction must end as if no stray had come
  static task release_snoop(longint line, bit kill, longint owner_version, string what);
    longint version;
    u_fabric.release_hold(CH_SNP, STRAY_OWNER);
    u_fabric.release_hold(CH_SNP, STRAY_SHARER);
    wait_quiet();
    check(completions_to(STRAY_REQUESTER) == 1,
          $sformatf("%s: the requester got %0d completions", what, completions_to(STRAY_REQUESTER)));
    if (kill) begin
      expect_state(STRAY_REQUESTER, line, ST_M);
      expect_state(STRAY_OWNER, line, ST_I);
      expect_state(STRAY_SHARER, line, ST_I);
    end else begin
      check(u_monitor.watch_completions[completion_of(STRAY_REQUESTER)].op == int'(DOUT_FORWARD),
            $sformatf("%s: the requester's completion is op %0d, expected the owner's forward", what,
                      u_monitor.watch_completions[completion_of(STRAY_REQUESTER)].op));
      expect_state(STRAY_REQUESTER, line, ST_S);
      expect_state(STRAY_OWNER, line, ST_O);
      get_version(STRAY_REQUESTER, line, version);
      check(version == owner_version,
            $sformatf("%s: the requester holds version %0d, the owner wrote %0d", what, version, owner_version));
    end
    check(u_monitor.strays_expected.num() == 0,
          $sformatf("%s: %0d stray packets never reached the slice", what, u_monitor.strays_expected.num()));
    tracker_stray_line = -1;
  endtask

  // Each event is pushed into the fabric so that it reaches the slice's port
  // at its offset from the held snoop. The agents are named to the checks
  // first. A drop-ack for an eviction stays in the fabric for the caller.
  static task send_events(stray_event_t events[$], int hid, longint line, longint held_at);
    stray_event_t order[$];

    // By port cycle
    foreach (events[i]) begin
      int at = order.size();
      while (at > 0 && order[at-1].offset > events[i].offset) at--;
      order.insert(at, events[i]);
    end
    foreach (order[i]) begin
      u_home_check.stray_set[order[i].agent] = 1'b1;
      if (order[i].kind inside {CAUSE_DROP, CAUSE_FLUSH}) begin
        sph_home_expect_stray(order[i].agent, line);
        u_fabric.hold(CH_RSP_OUT, order[i].agent);
      end else begin
        u_monitor.expect_stray(order[i].agent, hid);
      end
    end
    // Pushes go in just after the edge that the cycle count names. The count
    // moves on at each edge, so past the edge it is one ahead.
    #1;
    foreach (order[i]) begin
      longint push_at = held_at + longint'(order[i].offset) - STRAY_PORT_LAG;
      if (cycle - 1 > push_at) begin
        $fatal(1, "%s: %s is due at the port at cycle %0d, too late at cycle %0d", test_name,
               cause_name(order[i].kind), held_at + order[i].offset, cycle);
      end
      while (cycle - 1 < push_at) begin
        @(posedge clk);
        #1;
      end
      case (order[i].kind)
        CAUSE_SNOOP_ACK: send_response_flit(order[i].agent, RIN_SNOOP_ACK, hid, ST_I);
        CAUSE_FORWARD_DONE: send_response_flit(order[i].agent, RIN_FWD_DONE, hid, ST_I);
        CAUSE_SNOOP_DATA: send_data_packet(order[i].agent, DIN_SNOOP_DATA, 0, hid, ST_M, line, STRAY_DATA);
        CAUSE_DROP: send_request_flit(order[i].agent, int'(REQ_DROP), 240 + i, 1'b0, line);
        default: send_data_packet(order[i].agent, DIN_FLUSH, 240 + i, 0, ST_M, line, u_mem.read_line(line));
      endcase
    end

    // The stimulus must reach the port as planned, or the round tests something else
    repeat (STRAY_PORT_LAG + 4) @(posedge clk);
    foreach (order[i]) begin
      int key = order[i].agent * 1024 + hid;
      longint seen = -1;
      case (order[i].kind)
        CAUSE_SNOOP_ACK, CAUSE_FORWARD_DONE: if (tracker_stray_answer_at.exists(key)) seen = tracker_stray_answer_at[key];
        CAUSE_SNOOP_DATA: if (tracker_stray_data_at.exists(key)) seen = tracker_stray_data_at[key];
        default: if (tracker_stray_evict_at.exists(order[i].agent)) seen = tracker_stray_evict_at[order[i].agent];
      endcase
      if (seen != held_at + longint'(order[i].offset)) begin
        $fatal(1, "%s: stimulus: %s from agent %0d reached the port at +%0d, planned +%0d", test_name,
               cause_name(order[i].kind), order[i].agent, seen < 0 ? -1 : seen - held_at, order[i].offset);
      end
    end
  endtask

  // Drop-acks of the round's evictions, taken out of the fabric
  static task take_drop_acks(stray_event_t events[$], longint line);
    foreach (events[i]) begin
      if (events[i].kind inside {CAUSE_DROP, CAUSE_FLUSH}) begin
        packet_t packet;
        swallow(CH_RSP_OUT, events[i].agent, line, int'(ROUT_DROP_ACK), packet,
                $sformatf("drop-ack of the %s", cause_name(events[i].kind)));
        u_fabric.release_hold(CH_RSP_OUT, events[i].agent);
      end
    end
  endtask

  // Every record in the log, popped
  static task pop_all(ref error_record_t records[$]);
    int level;
    int overflow;
    log_status(level, overflow);
    repeat (level) begin
      bit valid;
      error_record_t record;
      log_head(valid, record);
      check(valid, "the log level is above zero with no valid head");
      records.push_back(record);
      log_pop();
    end
  endtask

  // Software pops every record as it comes until told to stop
  static task pop_meanwhile();
    while (!popper_stop) begin
      int level;
      int overflow;
      log_status(level, overflow);
      if (level != 0) begin
        bit valid;
        error_record_t record;
        log_head(valid, record);
        check(valid, "the log level is above zero with no valid head");
        popped.push_back(record);
        log_pop();
      end
    end
  endtask

  // Waits until the log has seen the expected events, or 400 cycles, and then
  // 40 cycles more for any event beyond them
  static task wait_events(int expected, int taken);
    int level;
    int overflow;
    int waited = 0;
    forever begin
      log_status(level, overflow);
      if (taken + level + overflow >= expected || waited > 400) break;
      repeat (8) @(posedge clk);
      waited += 8;
    end
    repeat (40) @(posedge clk);
  endtask

  // The kept records and the count against the round's causes: one event
  // each, class 3, with the sender and the line. With ordered set the kept
  // records must come in the order of the causes. Returns what is wrong, or
  // nothing. The log is left empty with its count and causes cleared.
  static task judge_records(error_record_t records[$], stray_event_t causes[$], longint line, bit ordered,
                            output string problem);
    int level;
    int overflow;
    int last = -1;
    bit seen[int];
    logic [31:0] causes_set;
    pop_all(records);
    log_status(level, overflow);
    register_read("INT_STATUS", causes_set);
    problem = "";
    if (records.size() + overflow != causes.size()) begin
      problem = $sformatf("the log kept %0d records (agents %s) and lost %0d, expected %0d events", records.size(),
                          agents_text(records), overflow, causes.size());
    end
    foreach (records[r]) begin
      int index = -1;
      foreach (causes[c]) if (causes[c].agent == records[r].agent) index = c;
      if (records[r].error_class != 3 || records[r].way != 0 || records[r].line != line ||
          records[r].set != set_of_line(line) || index < 0 || seen.exists(index)) begin
        problem = joined(problem, $sformatf("record %s, expected class 3 with line 0x%0h", record_text(records[r]),
                                            line));
      end else if (ordered && index < last) begin
        problem = joined(problem, $sformatf("records out of arrival order (agents %s)", agents_text(records)));
      end
      if (index >= 0) seen[index] = 1'b1;
      if (index > last) last = index;
    end
    if ((causes_set & class_bit(3)) == 0) problem = joined(problem, "class 3 cause clear");
    if (((causes_set & header_value("INT_LOG_OVERFLOW")) != 0) != (overflow != 0)) begin
      problem = joined(problem, $sformatf("log overflow cause %0d with %0d lost",
                                          (causes_set & header_value("INT_LOG_OVERFLOW")) != 0, overflow));
    end
    register_write("ERR_LOG_CTRL", header_value("ERR_LOG_CTRL_CLEAR_OVERFLOW"));
    register_write("INT_STATUS", class_bit(3) | header_value("INT_LOG_OVERFLOW"));
    expect_log_empty("after the round's records");
    expect_register("INT_STATUS", 32'h0);
  endtask

  // One round: the snoop is held, the events reach the slice, and the log
  // must show each of them once. With pop set, software pops the log while
  // the events arrive.
  static task stray_round(string what, longint line, bit kill, stray_event_t events[$], bit ordered, bit pop,
                          output string problem);
    int hid;
    longint held_at;
    longint owner_version = -1;
    error_record_t records[$];

    expect_log_empty($sformatf("%s: before the round", what));
    hold_snoop(line, kill, hid, held_at);
    if (pop) begin
      popped.delete();
      popper_stop = 1'b0;
      fork
        pop_meanwhile();
        begin
          send_events(events, hid, line, held_at);
          repeat (400) @(posedge clk);
          popper_stop = 1'b1;
        end
      join
      records = popped;
    end else begin
      send_events(events, hid, line, held_at);
    end
    if (!kill) get_version(STRAY_OWNER, line, owner_version);
    wait_events(events.size(), records.size());
    judge_records(records, events, line, ordered, problem);
    take_drop_acks(events, line);
    release_snoop(line, kill, owner_version, what);
    u_home_check.stray_set = '0;
    expect_log_empty(what);
    if (problem == "") $display("%s: %s: one event each (%s)", test_name, what, events_text(events));
    else $display("%s: %s: LOST: %s (%s)", test_name, what, problem, events_text(events));
  endtask

  // Agents 5 and 6 hold no copy and answer the tracker of a held forward,
  // the second GAP cycles after the first, which reaches the slice FIRST_AT
  // cycles (three unless told) after the forward left it. FIRST_FWD and
  // SECOND_FWD make an answer a forward-done in place of a snoop-ack.
  static task test_stray_tracker_second_answer();
    int gap = plusarg_int("GAP", 1);
    int first_at = plusarg_int("FIRST_AT", 3);
    stray_event_t events[$];
    string problem;
    string what;

    events.push_back('{kind: plusarg_int("FIRST_FWD", 0) != 0 ? CAUSE_FORWARD_DONE : CAUSE_SNOOP_ACK, agent: 5,
                       offset: first_at});
    events.push_back('{kind: plusarg_int("SECOND_FWD", 0) != 0 ? CAUSE_FORWARD_DONE : CAUSE_SNOOP_ACK, agent: 6,
                       offset: first_at + gap});
    what = $sformatf("%s, then %s %0d cycles later", cause_name(events[0].kind), cause_name(events[1].kind), gap);
    stray_setup();
    quiet_partners();
    stray_round(what, line_of(230, 1), 1'b0, events, 1'b1, 1'b0, problem);
    check(problem == "", $sformatf("%s: %s", what, problem));
    drain_caches();
  endtask

  // ANSWERS agents without a copy answer the tracker of a held forward (or,
  // with KILL, a held kill) in consecutive cycles, snoop-acks and
  // forward-dones by turns, in an order drawn from the seed. Round 0 leaves
  // the log alone while they arrive, and in round 1 software pops it.
  static task test_stray_tracker_answer_burst();
    bit kill = plusarg_int("KILL", 0) != 0;
    int count = plusarg_int("ANSWERS", 3);
    int spare[$];
    int failures = 0;
    string problems = "";

    for (int a = 0; a < NUM_PORTS; a++) begin
      if (!(a inside {STRAY_OWNER, STRAY_REQUESTER}) && !(kill && a == STRAY_SHARER)) spare.push_back(a);
    end
    if (count < 1 || count > spare.size()) begin
      $fatal(1, "%s: %0d answers, but %0d agents to spare", test_name, count, spare.size());
    end
    stray_setup();
    quiet_partners();
    for (int round = 0; round < 2; round++) begin
      stray_event_t events[$];
      int senders[$] = spare;
      string problem;
      string what;
      if (!round_on(round)) continue;

      // A seeded order of the spare agents
      for (int i = senders.size() - 1; i > 0; i--) begin
        int j = $urandom % (i + 1);
        int swap = senders[i];
        senders[i] = senders[j];
        senders[j] = swap;
      end
      for (int k = 0; k < count; k++) begin
        events.push_back('{kind: k % 2 == 0 ? CAUSE_SNOOP_ACK : CAUSE_FORWARD_DONE, agent: senders[k],
                           offset: 6 + k});
      end
      what = $sformatf("round %0d: %0d answers to the tracker of a held %s, %s", round, count,
                       held_name(kill), popped_text(round == 1));
      stray_round(what, line_of(231, 1 + round), kill, events, 1'b1, round == 1, problem);
      if (problem != "") begin
        failures++;
        problems = {problems, $sformatf(" [round %0d: %s]", round, problem)};
      end
    end
    check(failures == 0, $sformatf("%0d rounds lost events:%s", failures, problems));
    drain_caches();
  endtask

  // A stray snoop-ack from agent 5 meets, at the tracker of a held forward,
  // stray snoop data from agent 6 (DATA=1) and an eviction of the line from
  // agent 7 (EVICT=1 a drop, 2 a flush with the data that memory holds).
  // Neither sender holds a copy. The port cycles of the data's first beat
  // and of the eviction are swept around the snoop-ack's, so that one round
  // has them taken together whatever the slice's internal delays. Without
  // EVICT the data leads by 0 to 6 cycles. With EVICT the eviction leads by
  // -2 to 8 cycles, and the data (if any) by DATA_LEAD cycles.
  static task test_stray_tracker_same_cycle();
    bit data = plusarg_int("DATA", 1) != 0;
    int evict = plusarg_int("EVICT", 0);
    int data_lead = plusarg_int("DATA_LEAD", 4);
    int ack_at = 12;
    int first = evict != 0 ? -2 : 0;
    int last = evict != 0 ? 8 : 6;
    int failures = 0;
    string problems = "";

    if (!data && evict == 0) $fatal(1, "%s: DATA=0 needs EVICT", test_name);
    stray_setup();
    quiet_partners();
    for (int lead = first; lead <= last; lead++) begin
      int round = lead - first;
      stray_event_t events[$];
      string problem;
      string what;
      if (!round_on(round)) continue;
      events.push_back('{kind: CAUSE_SNOOP_ACK, agent: 5, offset: ack_at});
      if (evict != 0) begin
        if (data) events.push_back('{kind: CAUSE_SNOOP_DATA, agent: 6, offset: ack_at - data_lead});
        events.push_back('{kind: evict == 1 ? CAUSE_DROP : CAUSE_FLUSH, agent: 7, offset: ack_at - lead});
        what = $sformatf("round %0d: %s %0d cycles ahead of the snoop-ack", round, cause_name(events[$].kind), lead);
      end else begin
        events.push_back('{kind: CAUSE_SNOOP_DATA, agent: 6, offset: ack_at - lead});
        what = $sformatf("round %0d: snoop data %0d cycles ahead of the snoop-ack", round, lead);
      end
      stray_round(what, line_of(232, 1 + round), 1'b0, events, 1'b0, 1'b0, problem);
      if (problem != "") begin
        failures++;
        problems = {problems, $sformatf(" [round %0d: %s]", round, problem)};
      end
    end
    check(failures == 0, $sformatf("%0d rounds lost events:%s", failures, problems));
    drain_caches();
  endtask

endclass

`SPH_TB_TEST("stray_tracker_second_answer", StrayTrackerTests::test_stray_tracker_second_answer())
`SPH_TB_TEST("stray_tracker_answer_burst", StrayTrackerTests::test_stray_tracker_answer_burst())
`SPH_TB_TEST("stray_tracker_same_cycle", StrayTrackerTests::test_stray_tracker_same_cycle())
