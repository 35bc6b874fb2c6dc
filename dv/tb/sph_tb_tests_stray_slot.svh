// Stray answers and data naming back-invalidation slots, included in sph_tb_tests.svh

// Packets of a stray schedule: unasked snoop-acks and snoop-data, and the
// sender's own snoop-ack held in the fabric, which gives no record
typedef enum int {
  SLOT_STRAY_ACK,
  SLOT_STRAY_DATA,
  SLOT_OWN_ACK
} slot_packet_e;

// One packet naming a slot: its step in the schedule, the line its record
// must give, and its arrival at the slice
typedef struct {
  slot_packet_e kind;
  int           sender;
  int           hid;
  state_e       state;
  longint       flit_line;
  longint       record_line;
  int           step;
  longint       arrival;
} slot_stray_t;

// Snoop-acks and snoop-data (beat 0) that name a slot, by cycle, while a test watches
typedef struct {
  bit     data;
  int     sender;
  int     hid;
  longint cycle;
} slot_arrival_t;

bit            slot_arrival_watch = 1'b0;
slot_arrival_t slot_arrivals[$];

always @(posedge clk) begin
  if (rst_n && slot_arrival_watch) begin
    if (rsp_in_valid && !junk && rsp_in_flit.op == RIN_SNOOP_ACK && hid_is_slot(rsp_in_flit.hid)) begin
      slot_arrivals.push_back('{data: 1'b0, sender: int'(rsp_in_flit.src), hid: int'(rsp_in_flit.hid), cycle: cycle});
    end
    if (dat_in_valid && !junk && dat_in_flit.op == DIN_SNOOP_DATA && dat_in_flit.beat == 1'b0 &&
        hid_is_slot(dat_in_flit.hid)) begin
      slot_arrivals.push_back('{data: 1'b1, sender: int'(dat_in_flit.src), hid: int'(dat_in_flit.hid), cycle: cycle});
    end
  end
end

class StraySlotTests extends StrayTests;

  // Every fabric delay one cycle, every partner ready, memory 20 cycles, and
  // room in every cache for the set's lines
  static task slot_stray_setup();
    mem_knobs_t memory = mem_default_knobs();
    u_fabric.configure(fabric_default_knobs());
    memory.fixed = 1'b1;
    memory.fixed_latency = 20;
    u_mem.configure(memory);
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a].capacity = 64;
      command(a, CMD_CONFIGURE);
    end
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
    expect_log_empty("after link-up");
    expect_register("INT_STATUS", 32'h0);
  endtask

  // Agents from the last one down, past those named in busy, and then the
  // ones in spare; a list shorter than count is used round again
  static function void pick_senders(int count, int busy[$], int spare[$], output int senders[$]);
    bit skip[int];
    int pool[$];
    foreach (busy[i]) skip[busy[i]] = 1'b1;
    foreach (spare[i]) skip[spare[i]] = 1'b1;
    for (int a = NUM_PORTS - 1; a >= 0; a--) if (!skip.exists(a)) pool.push_back(a);
    foreach (spare[i]) pool.push_back(spare[i]);
    senders.delete();
    for (int i = 0; i < count; i++) senders.push_back(pool[i%pool.size()]);
  endfunction

  static function bit distinct(int agents[$]);
    bit seen[int];
    foreach (agents[i]) begin
      if (seen.exists(agents[i])) return 1'b0;
      seen[agents[i]] = 1'b1;
    end
    return 1'b1;
  endfunction

  static function slot_stray_t stray_of(slot_packet_e kind, int sender, int hid, state_e state, longint flit_line,
                                        longint record_line, int step);
    return '{kind: kind, sender: sender, hid: hid, state: state, flit_line: flit_line, record_line: record_line,
             step: step, arrival: -1};
  endfunction

  static function string stray_text(slot_stray_t stray);
    string kind = "own snoop-ack";
    if (stray.kind == SLOT_STRAY_ACK) kind = "snoop-ack";
    if (stray.kind == SLOT_STRAY_DATA) kind = $sformatf("snoop-data %s", stray.state.name());
    return $sformatf("%s from agent %0d to home id %0d", kind, stray.sender, stray.hid);
  endfunction

  // "with the first beat", "2 cycles after it" and the like, for a step
  // counted from the first packet's first beat
  static function string offset_text(int step);
    if (step == 0) return "with the first beat";
    if (step == 1) return "1 cycle after it";
    if (step == -1) return "1 cycle before it";
    if (step > 0) return $sformatf("%0d cycles after it", step);
    return $sformatf("%0d cycles before it", -step);
  endfunction

  // Strings by condition, since a conditional operator pads the shorter one
  static function string pops_text(bit pops);
    if (pops) return "popped during the burst";
    return "no pops";
  endfunction

  static function string held_answer_text(bit kill_held);
    if (kill_held) return "kill answer held";
    return "recall held";
  endfunction

  static function string arrivals_text(slot_stray_t strays[$]);
    string text = "";
    foreach (strays[i]) text = {text, $sformatf(" [%s at %0d]", stray_text(strays[i]), strays[i].arrival)};
    return text;
  endfunction

  // The packets, each handed to the fabric between edges at its step (a
  // held answer let go), so that with a one-cycle fabric each reaches the
  // slice at its step too. The monitor is told of a stray one step later,
  // after it has taken the sender's own answer of an earlier cycle and
  // before the stray arrives. With pops, a second process takes records off
  // the log from the first step on (ERR_REC0 and then the pop, as fast as
  // the bus allows) until 40 cycles after the last packet. Arrivals are
  // filled in.
  static task send_strays(ref slot_stray_t strays[$], input bit pops, output error_record_t popped[$],
                          output longint pop_cycles[$]);
    int last = 0;
    bit sent = 1'b0;
    foreach (strays[i]) if (strays[i].step > last) last = strays[i].step;
    popped.delete();
    pop_cycles.delete();
    slot_arrivals.delete();
    slot_arrival_watch = 1'b1;
    @(posedge clk);
    fork
      begin
        for (int step = 0; step <= last + 1; step++) begin
          if (step != 0) @(posedge clk);
          #1;
          foreach (strays[i]) begin
            if (strays[i].kind != SLOT_OWN_ACK && strays[i].step == step - 1) begin
              u_monitor.expect_stray(strays[i].sender, strays[i].hid);
            end
            if (strays[i].step != step) continue;
            case (strays[i].kind)
              SLOT_OWN_ACK: u_fabric.release_hold(CH_RSP_IN, strays[i].sender);
              SLOT_STRAY_DATA: begin
                send_data_packet(strays[i].sender, DIN_SNOOP_DATA, 0, strays[i].hid, strays[i].state,
                                 strays[i].flit_line, STRAY_DATA);
              end
              default: send_response_flit(strays[i].sender, RIN_SNOOP_ACK, strays[i].hid, ST_I);
            endcase
          end
        end
        repeat (40) @(posedge clk);
        sent = 1'b1;
      end
      begin
        while (pops && !sent) begin
          logic [31:0] first;
          error_record_t record;
          register_read("ERR_REC0", first);
          if ((first & header_value("ERR_REC0_VALID")) == 0) continue;
          record.error_class = field_of(first, "ERR_REC0_CLASS_MASK", "ERR_REC0_CLASS_SHIFT");
          record.set = field_of(first, "ERR_REC0_SET_MASK", "ERR_REC0_SET_SHIFT");
          record.way = field_of(first, "ERR_REC0_WAY_MASK", "ERR_REC0_WAY_SHIFT");
          record.agent = field_of(first, "ERR_REC0_AGENT_MASK", "ERR_REC0_AGENT_SHIFT");
          record.line = -1;
          log_pop();
          popped.push_back(record);
          pop_cycles.push_back(cycle);
        end
      end
    join

    // Arrivals, each packet matched to the first unmatched one of its kind,
    // sender and home id
    begin
      bit used[int];
      foreach (strays[i]) begin
        strays[i].arrival = -1;
        foreach (slot_arrivals[j]) begin
          if (!used.exists(j) && slot_arrivals[j].data == (strays[i].kind == SLOT_STRAY_DATA) &&
              slot_arrivals[j].sender == strays[i].sender && slot_arrivals[j].hid == strays[i].hid) begin
            used[j] = 1'b1;
            strays[i].arrival = slot_arrivals[j].cycle;
            break;
          end
        end
        check(strays[i].arrival >= 0, $sformatf("%s did not reach the slice", stray_text(strays[i])));
      end
    end
    slot_arrival_watch = 1'b0;
  endtask

  // Waits until the log's level and count have not moved for 50 cycles, then
  // takes every record off it
  static task settle_log(output int level, output int overflow, output error_record_t records[$]);
    int last_level = -1;
    int last_overflow = -1;
    int steady = 0;
    int waited = 0;
    while (steady < 50) begin
      log_status(level, overflow);
      if (level == last_level && overflow == last_overflow) steady += 4;
      else steady = 0;
      last_level = level;
      last_overflow = overflow;
      waited += 4;
      check(waited < 4000, "the log kept moving for 4000 cycles");
    end
    records.delete();
    for (int i = 0; i < level; i++) begin
      bit valid;
      error_record_t record;
      log_head(valid, record);
      check(valid, $sformatf("the log gave %0d records, its level %0d", i, level));
      records.push_back(record);
      log_pop();
    end
  endtask

  // Every record, popped during the burst (line unread) or after it, must be
  // class 3 with its own packet's sender and line, and records kept plus
  // OVERFLOW must count every stray packet. Without pops the log must be
  // full before any record is lost.
  static task check_records(string what, slot_stray_t strays[$], bit pops, error_record_t popped[$],
                            longint pop_cycles[$], int level, int overflow, error_record_t records[$]);
    bit matched[int];
    string unmatched = "";
    string missing = "";
    string seen = "";
    string text;
    int kept = popped.size() + records.size();
    int depth = int'(header_value("ERR_LOG_DEPTH"));
    int expected = 0;
    longint last_arrival = 0;
    logic [31:0] status;

    foreach (strays[i]) begin
      if (strays[i].kind == SLOT_OWN_ACK) matched[i] = 1'b1;
      else expected++;
      if (strays[i].arrival > last_arrival) last_arrival = strays[i].arrival;
    end
    foreach (popped[r]) begin
      int found = -1;
      foreach (strays[i]) begin
        if (found < 0 && !matched.exists(i) && popped[r].error_class == 3 && popped[r].way == 0 &&
            popped[r].agent == strays[i].sender && popped[r].set == set_of_line(strays[i].record_line)) begin
          found = i;
        end
      end
      text = $sformatf("class %0d set 0x%03h way %0d agent %0d", popped[r].error_class, popped[r].set, popped[r].way,
                       popped[r].agent);
      seen = {seen, " [", text, $sformatf(" popped at cycle %0d]", pop_cycles[r])};
      if (found >= 0) matched[found] = 1'b1;
      else unmatched = {unmatched, " ", text};
    end
    foreach (records[r]) begin
      int found = -1;
      foreach (strays[i]) begin
        if (found < 0 && !matched.exists(i) && records[r].error_class == 3 && records[r].way == 0 &&
            records[r].agent == strays[i].sender && records[r].set == set_of_line(strays[i].record_line) &&
            records[r].line == strays[i].record_line) begin
          found = i;
        end
      end
      seen = {seen, " [", record_text(records[r]), "]"};
      if (found >= 0) matched[found] = 1'b1;
      else unmatched = {unmatched, " ", record_text(records[r])};
    end
    foreach (strays[i]) begin
      if (!matched.exists(i)) begin
        missing = {missing, $sformatf(" %s at cycle %0d (line 0x%0h)", stray_text(strays[i]), strays[i].arrival,
                                      strays[i].record_line)};
      end
    end
    if (missing == "") missing = " none";
    $display("%s: %s: %0d stray packets, %0d records kept (%0d popped during the burst), OVERFLOW %0d, records:%s",
             test_name, what, expected, kept, popped.size(), overflow, seen);
    $display("%s: arrivals:%s", test_name, arrivals_text(strays));

    check(unmatched == "", $sformatf("%s: records that match no packet:%s", what, unmatched));
    check(kept + overflow == expected,
          $sformatf("%s: %0d records kept and OVERFLOW %0d for %0d stray packets, packets without a record:%s", what,
                    kept, overflow, expected, missing));
    if (pops) begin
      check(pop_cycles.size() != 0 && pop_cycles[0] <= last_arrival + 8,
            $sformatf("%s: no pop within 8 cycles of the last packet at cycle %0d", what, last_arrival));
    end else begin
      int full = expected < depth ? expected : depth;
      check(level == full && overflow == expected - full,
            $sformatf("%s: the log held %0d records and lost %0d of %0d stray packets, expected %0d and %0d", what,
                      level, overflow, expected, full, expected - full));
    end

    // Causes, then the count cleared
    register_read("INT_STATUS", status);
    check(status == (class_bit(3) | (overflow > 0 ? header_value("INT_LOG_OVERFLOW") : 32'h0)),
          $sformatf("%s: INT_STATUS reads 0x%08h with OVERFLOW %0d", what, status, overflow));
    register_write("INT_STATUS", status);
    register_write("ERR_LOG_CTRL", header_value("ERR_LOG_CTRL_CLEAR_OVERFLOW"));
    expect_register("ERR_LOG_STATUS", 32'h0);
    expect_irq(1'b0, $sformatf("%s, causes cleared", what));
  endtask

  static task run_strays(string what, ref slot_stray_t strays[$], input bit pops);
    error_record_t popped[$];
    error_record_t records[$];
    longint pop_cycles[$];
    int level;
    int overflow;
    send_strays(strays, pops, popped, pop_cycles);
    settle_log(level, overflow, records);
    check_records(what, strays, pops, popped, pop_cycles, level, overflow, records);
  endtask

  // Every way of the set: owned in O by agent 0 or 1 (way parity) with a
  // sharer in agent 2 or 3, or owned in M by agent 0 or 1
  static task fill_set_two_owners(int set, bit shared);
    for (int k = 0; k < SET_WAYS; k++) begin
      agent_op(k % 2, CMD_STORE, set_line(set, k + 1));
      if (shared) agent_op(2 + k % 2, CMD_LOAD, set_line(set, k + 1));
      expect_state(k % 2, set_line(set, k + 1), shared ? ST_O : ST_M);
    end
  endtask

  // Recalls held in the fabric, by their slot
  static task held_recalls(int count, output int owners[$], output longint victims[$], output int hids[$]);
    wait_fabric_count(CH_SNP, int'(SNP_RECALL), count, "recalls from slots");
    owners.delete();
    victims.delete();
    hids.delete();
    foreach (u_fabric.pool[CH_SNP][i]) begin
      if (u_fabric.pool[CH_SNP][i].op == int'(SNP_RECALL)) begin
        check(hid_is_slot(u_fabric.pool[CH_SNP][i].snp.hid),
              $sformatf("recall of line 0x%0h from home id %0d, expected a slot", u_fabric.pool[CH_SNP][i].line,
                        u_fabric.pool[CH_SNP][i].snp.hid));
        owners.push_back(u_fabric.pool[CH_SNP][i].dst);
        victims.push_back(u_fabric.pool[CH_SNP][i].line);
        hids.push_back(int'(u_fabric.pool[CH_SNP][i].snp.hid));
      end
    end
    check(owners.size() == count, $sformatf("%0d recalls held, expected %0d", owners.size(), count));
  endtask

  static function int way_of_victim(int set, longint victim);
    for (int k = 0; k < SET_WAYS; k++) if (set_line(set, k + 1) == victim) return k;
    return -1;
  endfunction

  // Roles of the recover slot
  static function int recover_anchor();
    return NUM_PORTS - 2;
  endfunction

  static function int recover_requester();
    return NUM_PORTS - 1;
  endfunction

  // Agent 0 holds line 1 of the set in O and agent 1 in S when its directory
  // field is lost, and every other way is held for a done-ack, so a miss
  // takes the damaged line as its victim. The slot sends recover to every
  // agent, and the one to the anchor stays in the fabric. The snoop-acks of
  // the agents in held stay in the fabric too, and the call returns once
  // every other answer is in.
  static task start_recover_slot(int set, int held[$], output longint victim, output int hid,
                                 output longint version, output int writes_before);
    longint beside = set_line(set, 2);
    int anchor = recover_anchor();
    victim = set_line(set, 1);

    agent_op(5 % NUM_PORTS, CMD_LOAD, beside);
    agent_op(0, CMD_STORE, victim);
    settle();
    lose_directory(victim, set, 1, CMD_LOAD, 2, beside);
    expect_state(0, victim, ST_O);
    expect_state(1, victim, ST_S);
    get_version(0, victim, version);
    wait_quiet();
    clear_snoop_log();
    writes_before = memory_writes_of(victim);

    // Snoop-acks wait by kind until the done-acks that keep the ways busy are in
    u_fabric.hold_op(CH_RSP_IN, int'(RIN_DONE_ACK));
    for (int k = 2; k <= SET_WAYS; k++) command((k + 1) % NUM_PORTS, CMD_START_LOAD, set_line(set, k));
    wait_fabric_count(CH_RSP_IN, int'(RIN_DONE_ACK), SET_WAYS - 1, "held done-acks");
    u_fabric.hold(CH_SNP, anchor);
    u_fabric.hold_op(CH_RSP_IN, int'(RIN_SNOOP_ACK));
    command(recover_requester(), CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    wait_pending(CH_SNP, anchor, victim, int'(SNP_RECOVER), "recover of the damaged victim");
    hid = held_snoop_hid(anchor, victim);
    check(hid_is_slot(hid_t'(hid)), $sformatf("recover of line 0x%0h from home id %0d", victim, hid));
    u_fabric.release_op(CH_RSP_IN, int'(RIN_DONE_ACK));
    for (int waited = 0; u_fabric.pending(CH_RSP_IN, -1, -1, int'(RIN_DONE_ACK)) != 0; waited++) begin
      check(waited < 400, "done-acks still in the fabric after 400 cycles");
      @(posedge clk);
    end
    foreach (held[i]) u_fabric.hold(CH_RSP_IN, held[i]);
    u_fabric.release_op(CH_RSP_IN, int'(RIN_SNOOP_ACK));
    foreach (held[i]) wait_pending(CH_RSP_IN, held[i], -1, int'(RIN_SNOOP_ACK), "snoop-ack to the recover");
    repeat (100) @(posedge clk);
    check(u_fabric.pending(CH_RSP_IN) == held.size() && u_fabric.pending(CH_DAT_IN) == 0,
          $sformatf("%0d answers and %0d data packets in the fabric, expected %0d held answers",
                    u_fabric.pending(CH_RSP_IN), u_fabric.pending(CH_DAT_IN), held.size()));
    $display("%s: slot %0d recovers victim 0x%0h, owner 0 in O at version %0d, anchor %0d", test_name, hid, victim,
             version, anchor);
  endtask

  // The recover ends on the anchor's answer, with the owner's data in memory
  // written once, and the fetch that waited behind the slot gets it
  static task end_recover_slot(string what, longint victim, int hid, longint version, int waiter, int writes_before);
    longint waiter_version;
    u_fabric.release_hold(CH_SNP, recover_anchor());
    wait_quiet();
    check(slot_snoops_of(victim, int'(SNP_RECOVER)) == NUM_PORTS,
          $sformatf("%s: %0d recover snoops, expected %0d", what, slot_snoops_of(victim, int'(SNP_RECOVER)),
                    NUM_PORTS));
    check(memory_writes_of(victim) == writes_before + 1,
          $sformatf("%s: %0d memory writes of the victim, expected one", what,
                    memory_writes_of(victim) - writes_before));
    expect_memory(victim, version);
    check(sph_model_mem_version(victim) == version,
          $sformatf("%s: the model's memory holds version %0d of victim 0x%0h, expected %0d", what,
                    sph_model_mem_version(victim), victim, version));
    if (waiter >= 0) begin
      get_version(waiter, victim, waiter_version);
      check(waiter_version == version, $sformatf("%s: the fetch of victim 0x%0h got version %0d, expected %0d", what,
                                                 victim, waiter_version, version));
    end
    expect_state(0, victim, ST_I);
    expect_state(1, victim, ST_I);
  endtask

  // A miss in a full set takes a slot, which recalls the victim's owner (O)
  // and kills its sharer. The owner's recall stays in the fabric, or with
  // kill_held the sharer's snoop-ack does once the owner's data is in. An
  // agent with no copy of the victim (with kill_target, the sharer before
  // its held snoop-ack) sends snoop-data M naming the slot, and the acks
  // come from agents without a copy. The slot ends on the held answer.
  static task recall_round(int offset, int acks, bit kill_held, bit kill_target);
    int set = 'h3d4;
    int requester = 4;
    int waiter = 5;
    int first = offset < 0 ? offset : 0;
    int owners[$];
    longint victims[$];
    int hids[$];
    int senders[$];
    int busy[$];
    int spare[$];
    slot_stray_t strays[$];
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] owner_data;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_line;
    longint victim;
    longint version;
    longint waiter_version;
    longint last_answer;
    int owner;
    int sharer;
    int hid;
    int way;
    string what;

    if (kill_target && !kill_held) $fatal(1, "%s: a kill target's packet goes before its held answer", test_name);
    fill_set_two_owners(set, 1'b1);
    wait_quiet();
    clear_snoop_log();

    // Both sharers' answers wait while the victim is found
    u_fabric.hold_op(CH_SNP, int'(SNP_RECALL));
    u_fabric.hold(CH_RSP_IN, 2);
    u_fabric.hold(CH_RSP_IN, 3);
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    held_recalls(1, owners, victims, hids);
    owner = owners[0];
    victim = victims[0];
    hid = hids[0];
    way = way_of_victim(set, victim);
    check(way >= 0 && owner == way % 2,
          $sformatf("slot %0d recalled line 0x%0h from agent %0d, expected a line of the set from its owner", hid,
                    victim, owner));
    sharer = 2 + way % 2;
    get_version(owner, victim, version);
    owner_data = version_data(victim, version);
    u_fabric.release_hold(CH_RSP_IN, 5 - sharer);
    wait_pending(CH_RSP_IN, sharer, -1, int'(RIN_SNOOP_ACK), "snoop-ack of the kill target");
    if (kill_held) begin
      u_fabric.release_op(CH_SNP, int'(SNP_RECALL));
      wait_snoop_data(owner, hid, "snoop-data of the victim's owner");
    end else begin
      u_fabric.release_hold(CH_RSP_IN, sharer);
      wait_snoop_ack(sharer, hid, "snoop-ack of the kill target");
    end

    // A fetch of the victim waits behind the slot
    clear_watch(victim);
    command(waiter, CMD_START_LOAD, victim);
    repeat (100) @(posedge clk);
    check(completions_to(waiter) == 0, "the fetch of the victim was served while the slot waited for an answer");
    check(u_fabric.pending(CH_RSP_IN) == int'(kill_held) && u_fabric.pending(CH_DAT_IN) == 0,
          $sformatf("%0d answers and %0d data packets in the fabric before the strays", u_fabric.pending(CH_RSP_IN),
                    u_fabric.pending(CH_DAT_IN)));

    // The packet at step 0 of the offsets, the acks from the offset on
    busy = '{owner, sharer, requester, waiter};
    spare = '{requester};
    pick_senders(acks + 1, busy, spare, senders);
    if (kill_target) senders[0] = sharer;
    if (!distinct(senders)) begin
      $fatal(1, "%s: %0d snoop-acks need more agents without a copy than the build has", test_name, acks);
    end
    strays.push_back(stray_of(SLOT_STRAY_DATA, senders[0], hid, ST_M, victim, victim, -first));
    for (int i = 0; i < acks; i++) begin
      strays.push_back(stray_of(SLOT_STRAY_ACK, senders[i+1], hid, ST_I, -1, victim, offset + i - first));
    end
    what = $sformatf("snoop-data from agent %0d to slot %0d (%s) and %0d snoop-acks from %s",
                     senders[0], hid, held_answer_text(kill_held), acks, offset_text(offset));
    $display("%s: slot %0d took victim 0x%0h, owner %0d in O at version %0d, sharer %0d", test_name, hid, victim,
             owner, version, sharer);
    run_strays(what, strays, 1'b0);
    check_steps(what, strays);
    check(completions_to(waiter) == 0, $sformatf("%s: the fetch of the victim was served before the held answer",
                                                 what));

    // The slot ends on the held answer
    if (kill_held) u_fabric.release_hold(CH_RSP_IN, sharer);
    else u_fabric.release_op(CH_SNP, int'(SNP_RECALL));
    wait_quiet();
    wait_snoop_ack(sharer, hid, "snoop-ack of the kill target");
    wait_snoop_data(owner, hid, "snoop-data of the victim's owner");
    last_answer = snoop_ack_cycle[sharer*1024+hid] > snoop_data_cycle[owner*1024+hid] ?
        snoop_ack_cycle[sharer*1024+hid] : snoop_data_cycle[owner*1024+hid];
    check(line_writes.exists(victim) && line_writes[victim].size() == 1 && line_writes[victim][0].data == owner_data,
          $sformatf("%s: memory writes of victim 0x%0h: %s, expected one with the owner's version %0d", what, victim,
                    writes_text(victim), version));
    memory_line = u_mem.read_line(victim);
    check(memory_line == owner_data, $sformatf("%s: memory holds word 0 0x%0h of victim 0x%0h, expected version %0d",
                                               what, memory_line[63:0], victim, version));
    check(sph_model_mem_version(victim) == version,
          $sformatf("%s: the model's memory holds version %0d of victim 0x%0h, expected %0d", what,
                    sph_model_mem_version(victim), victim, version));
    check(completion_cycle.exists(victim * 64 + waiter) && completion_cycle[victim*64+waiter] > last_answer,
          $sformatf("%s: the fetch that waited for the slot completed at cycle %0d, the slot's last answer at %0d",
                    what, completion_cycle.exists(victim * 64 + waiter) ? completion_cycle[victim*64+waiter] : -1,
                    last_answer));
    get_version(waiter, victim, waiter_version);
    check(waiter_version == version, $sformatf("%s: the fetch of victim 0x%0h got version %0d, expected %0d", what,
                                               victim, waiter_version, version));
    expect_state(waiter, victim, ST_E);
    expect_state(owner, victim, ST_I);
    expect_state(sharer, victim, ST_I);
    foreach (senders[i]) expect_state(senders[i], victim, ST_I);
  endtask

  // A slot recovers a shared-by-all victim while the anchor's recover stays
  // in the fabric. Agents without a copy send snoop-data S naming the slot,
  // packet j with its first beat at step 2j and the sender's own snoop-ack
  // lag steps later (before it when negative), and the acks come from
  // agents that have answered. The slot ends on the anchor's answer.
  static task recover_round(int offset, int acks, int packets, int lag);
    int set = 'h3d7;
    int waiter = 4;
    int first = offset < 0 ? offset : 0;
    int busy[$];
    int spare[$];
    int held[$];
    int others[$];
    slot_stray_t strays[$];
    longint victim;
    longint version;
    int writes_before;
    int hid;
    string what;

    busy = '{0, 1, recover_anchor(), recover_requester(), waiter};
    pick_senders(packets, busy, spare, held);
    if (!distinct(held)) $fatal(1, "%s: %0d packets need more agents than the build has", test_name, packets);
    busy = '{0, 1, recover_anchor()};
    foreach (held[j]) busy.push_back(held[j]);
    pick_senders(acks, busy, spare, others);
    for (int j = 0; j < packets; j++) begin
      if (2 * j + lag < first) first = 2 * j + lag;
      if (2 * j + lag >= offset && 2 * j + lag < offset + acks) begin
        $fatal(1, "%s: a stray snoop-ack meets the own snoop-ack of packet %0d", test_name, j);
      end
    end
    start_recover_slot(set, held, victim, hid, version, writes_before);
    clear_watch(victim);
    command(waiter, CMD_START_LOAD, victim);
    repeat (60) @(posedge clk);
    check(completions_to(waiter) == 0, "the fetch of the victim was served while the recover was outstanding");

    for (int j = 0; j < packets; j++) begin
      strays.push_back(stray_of(SLOT_STRAY_DATA, held[j], hid, ST_S, victim, victim, 2 * j - first));
      strays.push_back(stray_of(SLOT_OWN_ACK, held[j], hid, ST_I, -1, -1, 2 * j + lag - first));
    end
    for (int i = 0; i < acks; i++) begin
      strays.push_back(stray_of(SLOT_STRAY_ACK, others[i], hid, ST_I, -1, victim, offset + i - first));
    end
    what = $sformatf("%0d snoop-data S to recover slot %0d, own snoop-acks %s, %0d snoop-acks from %s", packets, hid,
                     offset_text(lag), acks, offset_text(offset));
    run_strays(what, strays, 1'b0);
    check_steps(what, strays);
    check(completions_to(waiter) == 0, $sformatf("%s: the fetch of the victim was served before the recover ended",
                                                 what));
    end_recover_slot(what, victim, hid, version, waiter, writes_before);
    foreach (held[j]) expect_state(held[j], victim, ST_I);
  endtask

  // Every packet reached the slice as many cycles after the first as the
  // schedule has steps between them
  static task check_steps(string what, slot_stray_t strays[$]);
    foreach (strays[i]) begin
      check(strays[i].arrival - strays[0].arrival == longint'(strays[i].step - strays[0].step),
            $sformatf("%s: %s at cycle %0d, the first packet's first beat at %0d, expected %0d cycles apart", what,
                      stray_text(strays[i]), strays[i].arrival, strays[0].arrival, strays[i].step - strays[0].step));
    end
  endtask

  // Stray snoop-data naming a busy slot, with ACKS stray snoop-acks naming
  // it in consecutive cycles, the first ACK_OFFSET cycles after the first
  // packet's first beat (all at the slice). The slot is a recall's
  // (recall_round, with +HOLD_KILL and +KILL_TARGET) or, with +RECOVER=1, a
  // recover's (recover_round, with +DATA_PACKETS and +OWN_LAG). Each stray
  // packet must give one class 3 record with its sender and the victim's
  // line, the owner's data must reach memory in one write, and the fetch
  // that waited behind the slot must get it.
  static task test_stray_slot_answers_over_data();
    int offset = plusarg_int("ACK_OFFSET", 1);
    int acks = plusarg_int("ACKS", 2);
    int packets = plusarg_int("DATA_PACKETS", 1);
    if (acks < 1 || packets < 1) $fatal(1, "%s: ACKS %0d or DATA_PACKETS %0d out of range", test_name, acks, packets);
    slot_stray_setup();
    if (plusarg_int("RECOVER", 0) != 0) begin
      recover_round(offset, acks, packets, plusarg_int("OWN_LAG", 1));
    end else begin
      recall_round(offset, acks, plusarg_int("HOLD_KILL", 0) != 0, plusarg_int("KILL_TARGET", 0) != 0);
    end
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // The burst: K snoop-data packets back to back on the data link and K
  // snoop-acks, one with each packet's first beat (ACK_PHASE 0) or second
  // (ACK_PHASE 1). A data sender whose own snoop-ack is held has it let go
  // in the other cycle of its packet, so the response link carries a flit
  // in every cycle.
  static function void burst_strays(int count, int ack_senders[$], int data_senders[$], int ack_hids[$],
                                    int data_hids[$], state_e state, longint flit_lines[$], longint ack_lines[$],
                                    longint data_lines[$], int phase, bit own_acks, output slot_stray_t strays[$]);
    int own_step = phase == 0 ? 1 : 0;
    strays.delete();
    for (int i = 0; i < count; i++) begin
      strays.push_back(stray_of(SLOT_STRAY_DATA, data_senders[i], data_hids[i], state, flit_lines[i], data_lines[i],
                                2 * i));
      if (own_acks) begin
        strays.push_back(stray_of(SLOT_OWN_ACK, data_senders[i], data_hids[i], ST_I, -1, -1, 2 * i + own_step));
      end
      strays.push_back(stray_of(SLOT_STRAY_ACK, ack_senders[i], ack_hids[i], ST_I, -1, ack_lines[i], 2 * i + phase));
    end
  endfunction

  // Two misses in a full set of M lines take two slots, whose recalls stay
  // in the fabric. Agents without a copy of either victim send K snoop-acks
  // naming one slot and K snoop-data packets M naming the other (with
  // +SAME_SLOT=1 the first), as burst_strays gives. With +RECOVER=1 a single
  // slot recovers a shared-by-all victim instead, each packet is snoop-data
  // S from an agent without a copy whose own snoop-ack I comes in the other
  // cycle of the packet, and every ack is from an agent that has answered.
  // With +POPS=1 software pops the log during the burst. Records kept plus
  // OVERFLOW must be 2K, each record with its packet's sender and its slot's
  // line, and without pops the log must hold the lesser of 2K and 8. The
  // slots then end, and memory and the model hold the owners' versions.
  static task test_stray_slot_burst();
    int count = plusarg_int("K", 3);
    bit pops = plusarg_int("POPS", 0) != 0;
    bit same_slot = plusarg_int("SAME_SLOT", 0) != 0;
    bit recover = plusarg_int("RECOVER", 0) != 0;
    int phase = plusarg_int("ACK_PHASE", 1);
    int set = 'h3d5;
    int requesters[2] = '{2, 3};
    int owners[$];
    longint victims[$];
    int hids[$];
    int senders[$];
    int ack_senders[$];
    int data_senders[$];
    int ack_hids[$];
    int data_hids[$];
    longint ack_lines[$];
    longint data_lines[$];
    longint versions[2];
    int busy[$];
    int none[$];
    slot_stray_t strays[$];
    int data_slot;
    string what;

    if (count < 1 || phase < 0 || phase > 1) begin
      $fatal(1, "%s: K %0d or ACK_PHASE %0d out of range", test_name, count, phase);
    end
    slot_stray_setup();

    // The data senders' own answers are held, and the acks come from agents
    // that have answered
    if (recover) begin
      longint victim;
      longint version;
      int hid;
      int writes_before;

      busy = '{0, 1, recover_anchor(), recover_requester()};
      pick_senders(count, busy, none, data_senders);
      if (!distinct(data_senders)) $fatal(1, "%s: K %0d needs more agents than the build has", test_name, count);
      busy = '{0, 1, recover_anchor()};
      foreach (data_senders[i]) busy.push_back(data_senders[i]);
      pick_senders(count, busy, none, ack_senders);
      start_recover_slot('h3d8, data_senders, victim, hid, version, writes_before);
      for (int i = 0; i < count; i++) begin
        ack_hids.push_back(hid);
        data_hids.push_back(hid);
        ack_lines.push_back(victim);
        data_lines.push_back(victim);
      end
      burst_strays(count, ack_senders, data_senders, ack_hids, data_hids, ST_S, data_lines, ack_lines, data_lines,
                   phase, 1'b1, strays);
      what = $sformatf("%0d snoop-data S after own snoop-acks and %0d snoop-acks to recover slot %0d, %s", count,
                       count, hid, pops_text(pops));
      run_strays(what, strays, pops);
      end_recover_slot(what, victim, hid, version, -1, writes_before);
      expect_log_empty("at the end");
      drain_caches();
      return;
    end

    fill_set_two_owners(set, 1'b0);
    wait_quiet();
    clear_snoop_log();
    u_fabric.hold_op(CH_SNP, int'(SNP_RECALL));
    foreach (requesters[r]) command(requesters[r], CMD_START_LOAD, set_line(set, SET_WAYS + 1 + r));
    held_recalls(2, owners, victims, hids);
    check(hids[0] != hids[1], $sformatf("both recalls name slot %0d", hids[0]));
    foreach (victims[v]) get_version(owners[v], victims[v], versions[v]);
    repeat (100) @(posedge clk);
    check(u_fabric.pending(CH_RSP_IN) == 0 && u_fabric.pending(CH_DAT_IN) == 0,
          "answers or data in the fabric before the burst");

    data_slot = same_slot ? 0 : 1;
    pick_senders(2 * count, owners, none, senders);
    for (int i = 0; i < count; i++) begin
      ack_senders.push_back(senders[2*i]);
      data_senders.push_back(senders[2*i+1]);
      ack_hids.push_back(hids[0]);
      data_hids.push_back(hids[data_slot]);
      ack_lines.push_back(victims[0]);
      data_lines.push_back(victims[data_slot]);
    end
    burst_strays(count, ack_senders, data_senders, ack_hids, data_hids, ST_M, data_lines, ack_lines, data_lines,
                 phase, 1'b0, strays);
    what = $sformatf("%0d snoop-acks to slot %0d and %0d snoop-data to slot %0d, %s", count, hids[0], count,
                     hids[data_slot], pops_text(pops));
    $display("%s: slots %0d and %0d took victims 0x%0h and 0x%0h of owners %0d and %0d", test_name, hids[0], hids[1],
             victims[0], victims[1], owners[0], owners[1]);
    run_strays(what, strays, pops);

    // The slots end on their owners' data
    u_fabric.release_op(CH_SNP, int'(SNP_RECALL));
    wait_quiet();
    foreach (victims[v]) begin
      check(line_writes.exists(victims[v]) && line_writes[victims[v]].size() == 1 &&
                line_writes[victims[v]][0].data == version_data(victims[v], versions[v]),
            $sformatf("%s: memory writes of victim 0x%0h: %s, expected one with version %0d", what, victims[v],
                      writes_text(victims[v]), versions[v]));
      expect_memory(victims[v], versions[v]);
      check(sph_model_mem_version(victims[v]) == versions[v],
            $sformatf("%s: the model's memory holds version %0d of victim 0x%0h, expected %0d", what,
                      sph_model_mem_version(victims[v]), victims[v], versions[v]));
      expect_state(owners[v], victims[v], ST_I);
    end
    foreach (requesters[r]) expect_held(requesters[r], set_line(set, SET_WAYS + 1 + r));
    expect_log_empty("at the end");
    drain_caches();
  endtask

  // One slot recalls a dirty victim and ends, so every slot is free and one
  // has held a line. The same burst then names the four free slots in turn,
  // with snoop-data carrying lines that no cache holds. Every record must
  // give line zero and set zero, and memory must see no write.
  static task test_stray_slot_free_burst();
    int count = plusarg_int("K", 3);
    bit pops = plusarg_int("POPS", 0) != 0;
    int phase = plusarg_int("ACK_PHASE", 1);
    int set = 'h3d6;
    int senders[$];
    int ack_senders[$];
    int data_senders[$];
    int ack_hids[$];
    int data_hids[$];
    longint flit_lines[$];
    longint zero_lines[$];
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_before[$];
    int unsigned writes_before;
    int none[$];
    slot_stray_t strays[$];
    string what;

    if (count < 1 || phase < 0 || phase > 1) begin
      $fatal(1, "%s: K %0d or ACK_PHASE %0d out of range", test_name, count, phase);
    end
    slot_stray_setup();
    fill_set_two_owners(set, 1'b0);
    wait_quiet();
    clear_snoop_log();
    agent_op(2, CMD_LOAD, set_line(set, SET_WAYS + 1));
    wait_quiet();
    check(slot_snoops_in_set(set, SET_WAYS) == 1,
          $sformatf("%0d slot snoops for one victim", slot_snoops_in_set(set, SET_WAYS)));

    pick_senders(2 * count, none, none, senders);
    for (int i = 0; i < count; i++) begin
      ack_senders.push_back(senders[2*i]);
      data_senders.push_back(senders[2*i+1]);
      ack_hids.push_back(int'(SLOT_HID_BASE) + i % int'(NUM_BI_SLOTS));
      data_hids.push_back(int'(SLOT_HID_BASE) + (i + 1) % int'(NUM_BI_SLOTS));
      flit_lines.push_back(line_of(74, i + 1));
      zero_lines.push_back(0);
      memory_before.push_back(u_mem.read_line(line_of(74, i + 1)));
    end
    burst_strays(count, ack_senders, data_senders, ack_hids, data_hids, ST_M, flit_lines, zero_lines, zero_lines,
                 phase, 1'b0, strays);
    what = $sformatf("%0d snoop-acks and %0d snoop-data naming free slots, %s", count, count,
                     pops_text(pops));
    writes_before = u_mem.writes_accepted;
    u_mem.writes_refused = 1'b1;
    run_strays(what, strays, pops);

    // A write of a packet would be on AXI well within this
    repeat (400) @(posedge clk);
    check(u_mem.writes_accepted == writes_before,
          $sformatf("%s: %0d memory writes after the burst", what, u_mem.writes_accepted - writes_before));
    u_mem.writes_refused = 1'b0;
    foreach (flit_lines[i]) begin
      check(u_mem.read_line(flit_lines[i]) == memory_before[i],
            $sformatf("%s: memory of line 0x%0h changed", what, flit_lines[i]));
    end

    // The slice keeps working
    agent_op(ack_senders[0], CMD_LOAD, flit_lines[0]);
    expect_state(ack_senders[0], flit_lines[0], ST_E);
    expect_log_empty("at the end");
    drain_caches();
  endtask

endclass

// Test selection
`SPH_TB_TEST("stray_slot_answers_over_data", StraySlotTests::test_stray_slot_answers_over_data())
`SPH_TB_TEST("stray_slot_burst", StraySlotTests::test_stray_slot_burst())
`SPH_TB_TEST("stray_slot_free_burst", StraySlotTests::test_stray_slot_free_burst())
