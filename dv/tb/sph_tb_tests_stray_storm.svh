// Stray answer storm under random traffic, included in sph_tb_tests.svh

typedef enum int {
  STORM_SNOOP_ACK,
  STORM_FORWARD_DONE,
  STORM_SNOOP_DATA
} storm_kind_e;

// Home ids a stray packet is aimed at
typedef enum int {
  AIM_BUSY_TRACKER,
  AIM_FREE_TRACKER,
  AIM_BUSY_SLOT,
  AIM_FREE_SLOT,
  AIM_DONE_ACK,
  AIM_UNUSED
} storm_aim_e;

typedef struct {
  int          agent;
  int          hid;
  storm_kind_e kind;
  longint      cycle;
} storm_arrival_t;

// A stretch of cycles in which a home id held one line
typedef struct {
  longint first_cycle;
  longint last_cycle;
  longint line;
} storm_hold_t;

typedef struct {
  error_record_t record;
  longint        cycle;
} storm_record_t;

// Stray agents, every packet of theirs that reached the slice, and the
// packets from them that the test did not send
agent_vec_t     storm_agents = '0;
storm_arrival_t storm_arrivals[$];
int unsigned    storm_foreign = 0;
int unsigned    storm_snooped = 0;

// A packet may wait in the slice's link buffer, which frees its places in
// order, so the credit that frees a stray packet's last flit tells when the
// slice took it. Credits and flits are counted from link-up, after which the
// first credits of each link are the initial ones.
longint         storm_rsp_flits;
longint         storm_rsp_credits;
longint         storm_dat_flits;
longint         storm_dat_credits;
int             storm_rsp_waiting[longint];
int             storm_dat_waiting[longint];
longint         storm_taken[int];

always @(posedge clk) begin
  if (!rst_n) begin
    storm_rsp_flits = 0;
    storm_rsp_credits = 0;
    storm_dat_flits = 0;
    storm_dat_credits = 0;
    storm_rsp_waiting.delete();
    storm_dat_waiting.delete();
  end else begin
    storm_kind_e kind;
    if (rsp_in_valid && !junk) begin
      if (storm_agents[rsp_in_flit.src] && rsp_in_flit.op inside {RIN_SNOOP_ACK, RIN_FWD_DONE}) begin
        kind = rsp_in_flit.op == RIN_SNOOP_ACK ? STORM_SNOOP_ACK : STORM_FORWARD_DONE;
        storm_rsp_waiting[storm_rsp_flits+longint'(RSP_LINK_DEPTH)] = storm_arrivals.size();
        storm_arrivals.push_back('{agent: int'(rsp_in_flit.src), hid: int'(rsp_in_flit.hid), kind: kind, cycle: cycle});
      end else if (storm_agents[rsp_in_flit.src]) begin
        storm_foreign++;
      end
      storm_rsp_flits++;
    end
    if (rsp_in_credit) begin
      if (storm_rsp_waiting.exists(storm_rsp_credits)) begin
        storm_taken[storm_rsp_waiting[storm_rsp_credits]] = cycle;
        storm_rsp_waiting.delete(storm_rsp_credits);
      end
      storm_rsp_credits++;
    end
    if (dat_in_valid && !junk) begin
      if (dat_in_flit.beat == 1'b0 && storm_agents[dat_in_flit.src] && dat_in_flit.op == DIN_SNOOP_DATA) begin
        storm_dat_waiting[storm_dat_flits+1+longint'(DAT_LINK_DEPTH)] = storm_arrivals.size();
        storm_arrivals.push_back('{agent: int'(dat_in_flit.src), hid: int'(dat_in_flit.hid), kind: STORM_SNOOP_DATA,
                                   cycle: cycle});
      end else if (dat_in_flit.beat == 1'b0 && storm_agents[dat_in_flit.src]) begin
        storm_foreign++;
      end
      storm_dat_flits++;
    end
    if (dat_in_credit) begin
      if (storm_dat_waiting.exists(storm_dat_credits)) begin
        storm_taken[storm_dat_waiting[storm_dat_credits]] = cycle;
        storm_dat_waiting.delete(storm_dat_credits);
      end
      storm_dat_credits++;
    end
  end
end

// Lines held by each home id over the run
storm_hold_t    storm_holds[int][$];
longint         storm_line_now[int];
longint         storm_named[int];
bit             storm_entry_busy[int];

function automatic void storm_note(int hid, longint line);
  longint held = storm_line_now.exists(hid) ? storm_line_now[hid] : -1;
  storm_hold_t last;
  if (line == held) return;
  if (held >= 0) begin
    last = storm_holds[hid].pop_back();
    last.last_cycle = cycle - 1;
    storm_holds[hid].push_back(last);
  end
  if (line >= 0) storm_holds[hid].push_back('{first_cycle: cycle, last_cycle: -1, line: line});
  storm_line_now[hid] = line;
endfunction

always @(posedge clk) begin
  if (rst_n && storm_agents != '0) begin
    if (snp_valid && storm_agents[snp_flit.dst]) storm_snooped++;

    // A done-ack entry is named before the tracker hands it the line
    if (dat_out_valid && dat_out_flit.beat == 1'b0 && hid_is_done_ack(dat_out_flit.hid)) begin
      storm_named[int'(dat_out_flit.hid)] = longint'(dat_out_flit.line);
    end
    if (rsp_out_valid && rsp_out_flit.op == ROUT_UPGRADED && hid_is_done_ack(rsp_out_flit.hid)) begin
      storm_named[int'(rsp_out_flit.hid)] = longint'(rsp_out_flit.line);
    end
    if (snp_valid && snp_flit.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED} && hid_is_done_ack(snp_flit.ack_hid)) begin
      storm_named[int'(snp_flit.ack_hid)] = longint'(snp_flit.line);
    end
  end
end

// Taken after the home check's edge, so its view of the cycle is settled.
// A slot holds its victim from the claim it raises, accepted or not.
always @(negedge clk) begin
  if (rst_n && storm_agents != '0) begin
    int     hid;
    longint line;
    bit     busy;
`ifndef SPH_NETLIST
    for (int t = 0; t < int'(sph_cfg_pkg::NUM_TRACKERS); t++) begin
      storm_note(t, u_home_check.trackers[t].busy ? u_home_check.trackers[t].line : -1);
    end
    for (int s = 0; s < int'(NUM_BI_SLOTS); s++) begin
      hid = int'(SLOT_HID_BASE) + s;
      line = -1;
      if (u_home_check.slots[s].busy) begin
        line = u_home_check.slots[s].line;
      end else if (u_dut.u_hazard.claim_valid_i === 1'b1 && int'(u_dut.u_hazard.claim_hid_i) == hid) begin
        line = longint'(u_dut.u_hazard.claim_line_i);
      end
      storm_note(hid, line);
    end
    for (int d = 0; d < DONE_ACKS; d++) begin
      hid = int'(DONE_ACK_HID_BASE) + d;
      line = -1;
      busy = u_home_check.done_acks[d].busy;
      if (storm_entry_busy.exists(hid) && storm_entry_busy[hid] && !busy && storm_named.exists(hid)) begin
        storm_named.delete(hid);
      end
      storm_entry_busy[hid] = busy;
      if (storm_named.exists(hid)) line = storm_named[hid];
      else if (busy) line = u_home_check.done_acks[d].line;
      storm_note(hid, line);
    end
`endif
  end
end

// Sender and popper hand-over
bit          storm_sending = 1'b0;
bit          storm_pause = 1'b0;
int unsigned storm_sent = 0;

class StormTests extends StrayTests;

  static storm_record_t records[$];
  static int unsigned   lost;
  static int unsigned   clears;
  static int unsigned   windows;
  static int unsigned   overflow_peak;
  static int unsigned   flagged;
  static int unsigned   aims[6];
  static int unsigned   kinds[3];
  static int            storm_delay;
  static longint        stray_lines[$];

  // Agent groups. In the large build no group has more agents than the
  // sharer pointers, so no entry enters count mode and no kill-all reaches a
  // stray agent. Without error injection, I/O writes or stashes nothing else
  // snoops an agent that holds no line, so a stray agent is never a target
  // and every packet it sends is exactly one class 3 event. We keep the
  // stray agents out of every snoop rather than check a home id's open
  // snoops before sending, because an agent owes its answer from the
  // decision, before its snoop shows at the ports.
  static function int stray_count();
    return plusarg_int("STRAYS", NUM_PORTS > 8 ? 4 : 2);
  endfunction

  static function int group_size();
    return plusarg_int("GROUP", NUM_PORTS > 8 ? 4 : 2);
  endfunction

  static function int first_stray();
    return NUM_PORTS - stray_count();
  endfunction

  // Each group's lines lie in the same few sets as every other group's, so
  // the sets overflow their ways and the slots stay busy
  static function agent_knobs_t storm_knobs(int group, int pool, int set, int step, int sets);
    agent_knobs_t agent_knobs = random_knobs(0, pool);
    agent_knobs.line_base = set_line(set, 1 + group * pool);
    agent_knobs.line_stride = 1 << TAG_SHIFT;
    agent_knobs.pool_sets = sets;
    agent_knobs.pool_set_step = longint'(step) << SET_SHIFT;
    return agent_knobs;
  endfunction

  static function int pick_hid(storm_aim_e aim);
    int picked[$];
    case (aim)
      AIM_BUSY_TRACKER, AIM_FREE_TRACKER: begin
        for (int t = 0; t < int'(sph_cfg_pkg::NUM_TRACKERS); t++) begin
          if (u_home_check.trackers[t].busy == (aim == AIM_BUSY_TRACKER)) picked.push_back(t);
        end
        if (picked.size() == 0) return urange(0, int'(sph_cfg_pkg::NUM_TRACKERS) - 1);
      end
      AIM_BUSY_SLOT, AIM_FREE_SLOT: begin
        for (int s = 0; s < int'(NUM_BI_SLOTS); s++) begin
          if (u_home_check.slots[s].busy == (aim == AIM_BUSY_SLOT)) picked.push_back(int'(SLOT_HID_BASE) + s);
        end
        if (picked.size() == 0) return int'(SLOT_HID_BASE) + urange(0, int'(NUM_BI_SLOTS) - 1);
      end
      AIM_DONE_ACK: return int'(DONE_ACK_HID_BASE) + urange(0, DONE_ACKS - 1);
      default: return urange(int'(NUM_HOME_IDS), (1 << HID_W) - 1);
    endcase
    return picked[urange(0, picked.size() - 1)];
  endfunction

  // What the home id is as the packet leaves, which is what aims counts
  static function storm_aim_e aim_of(int hid);
    if (hid_is_tracker(hid_t'(hid))) return u_home_check.trackers[hid].busy ? AIM_BUSY_TRACKER : AIM_FREE_TRACKER;
    if (hid_is_slot(hid_t'(hid))) begin
      return u_home_check.slots[hid - int'(SLOT_HID_BASE)].busy ? AIM_BUSY_SLOT : AIM_FREE_SLOT;
    end
    if (hid_is_done_ack(hid_t'(hid))) return AIM_DONE_ACK;
    return AIM_UNUSED;
  endfunction

  // +AIMS=n keeps the aims whose bits are set in n, so that one kind of home
  // id can be stormed alone
  static function storm_aim_e pick_aim();
    int mask = plusarg_int("AIMS", 'h3f);
    storm_aim_e aim;
    do begin
      int roll = urange(0, 99);
      if (roll < 35) aim = AIM_BUSY_TRACKER;
      else if (roll < 45) aim = AIM_FREE_TRACKER;
      else if (roll < 65) aim = AIM_BUSY_SLOT;
      else if (roll < 72) aim = AIM_FREE_SLOT;
      else if (roll < 90) aim = AIM_DONE_ACK;
      else aim = AIM_UNUSED;
    end while (mask[int'(aim)] == 1'b0);
    return aim;
  endfunction

  // One stray packet of a random kind, or snoop-data when asked. Snoop-data
  // carries data that no store ever wrote, naming a line of the pools or one
  // that nobody uses.
  static task send_one(int agent_id, int hid, bit data);
    int roll = urange(0, 99);
    state_e state;
    longint line;
    u_monitor.expect_stray(agent_id, hid);
    storm_sent++;
    if (data) roll = 99;
    if (roll < 40) begin
      state = state_e'(urange(int'(ST_I), int'(ST_M)));
      send_response_flit(agent_id, RIN_SNOOP_ACK, hid, state);
      kinds[STORM_SNOOP_ACK]++;
    end else if (roll < 65) begin
      roll = urange(0, 2);
      state = roll == 0 ? ST_I : (roll == 1 ? ST_S : ST_O);
      send_response_flit(agent_id, RIN_FWD_DONE, hid, state);
      kinds[STORM_FORWARD_DONE]++;
    end else begin
      roll = urange(0, 2);
      state = roll == 0 ? ST_M : (roll == 1 ? ST_O : ST_E);
      line = stray_lines[urange(0, stray_lines.size() - 1)];
      send_data_packet(agent_id, DIN_SNOOP_DATA, 0, hid, state, line, STRAY_DATA);
      kinds[STORM_SNOOP_DATA]++;
    end
  endtask

  // Strays at random gaps. A burst sends up to BURST_MAX packets in one
  // cycle, one per stray agent in turn, mostly naming one home id, and takes
  // the shortest fabric delay so that they reach the slice on consecutive
  // cycles and on both inbound links at once. Half the bursts lead with two
  // snoop-data packets, so that data and response errors of one home id meet.
  static task storm_send(int cycles);
    int burst_pct = plusarg_int("BURST_PCT", 30);
    int burst_max = plusarg_int("BURST_MAX", 4);
    int gap_max = plusarg_int("STRAY_GAP", 40);
    int strays = stray_count();
    longint end_at = cycle + longint'(cycles);
    while (cycle < end_at) begin
      int count = 1;
      int agent_id;
      int hid;
      bit same;
      bit tight;
      bit lead;
      storm_aim_e aim;
      if (storm_pause) begin
        @(posedge clk);
        continue;
      end
      tight = chance(burst_pct);
      if (tight) count = urange(2, burst_max);
      same = chance(70);
      lead = chance(50);
      agent_id = first_stray() + urange(0, strays - 1);
      aim = pick_aim();
      hid = pick_hid(aim);
      if (tight) begin
        u_fabric.set_delay(CH_RSP_IN, 1, 1);
        u_fabric.set_delay(CH_DAT_IN, 1, 1);
      end
      for (int k = 0; k < count; k++) begin
        if (k > 0 && !same) begin
          aim = pick_aim();
          hid = pick_hid(aim);
        end
        aims[aim_of(hid)]++;
        send_one(agent_id, hid, tight && lead && k < 2);
        agent_id = first_stray() + (agent_id - first_stray() + 1) % strays;
      end
      if (tight) begin
        u_fabric.set_delay(CH_RSP_IN, 1, storm_delay);
        u_fabric.set_delay(CH_DAT_IN, 1, storm_delay);
      end
      repeat (urange(1, gap_max)) @(posedge clk);
    end
    storm_sending = 1'b0;
  endtask

  // The head record must be a class 3 record of a stray agent, with the set
  // of its line and no way
  static task pop_one(string what);
    bit valid;
    error_record_t record;
    log_head(valid, record);
    check(valid, $sformatf("%s: the log's level is above zero but its head is not valid", what));
    check(record.error_class == 3 && record.agent >= first_stray() && record.agent < NUM_PORTS && record.way == 0 &&
              record.set == set_of_line(record.line),
          $sformatf("%s: record %s, expected class 3 from a stray agent", what, record_text(record)));
    records.push_back('{record: record, cycle: cycle});
    log_pop();
  endtask

  static task wait_arrived(string what, int timeout = 20000);
    int waited = 0;
    while (storm_arrivals.size() < storm_sent) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        $fatal(1, "%s: %s: %0d of %0d stray packets reached the slice after %0d cycles", test_name, what,
               storm_arrivals.size(), storm_sent, timeout);
      end
    end
  endtask

  // Records popped, records in the log and records counted in OVERFLOW,
  // before and after clears, against the stray packets at the slice
  static task expect_books(string what, int level, int overflow);
    int kept = records.size() + level + lost + overflow;
    check(kept == storm_arrivals.size(),
          $sformatf("%s: the error log accounts for %0d stray events (%0d popped, %0d in the log, %0d in OVERFLOW), %0d stray packets reached the slice",
                    what, kept, records.size(), level, lost + overflow, storm_arrivals.size()));
  endtask

  // A conditional operator would pad the shorter string
  static function string cleared_text(bit clear);
    if (clear) return ", cleared";
    return "";
  endfunction

  // Strays stop, every sent packet reaches the slice, and the records that
  // follow have time to reach the log. The books must then balance, and
  // OVERFLOW is cleared and read again. A clear under traffic would lose the
  // records that overflow between its read and the clear, so it waits here.
  static task quiet_window(bit clear);
    int level;
    int overflow;
    int after_level;
    int after_overflow;
    logic [31:0] status;
    logic [31:0] expected_status;
    string what = $sformatf("quiet window %0d at cycle %0d", windows, cycle);
    storm_pause = 1'b1;
    wait_arrived(what);
    repeat (100) @(posedge clk);
    log_status(level, overflow);
    expect_books(what, level, overflow);
    if (overflow > int'(overflow_peak)) overflow_peak = overflow;
    register_read("INT_STATUS", status);
    expected_status = storm_arrivals.size() > flagged ? class_bit(3) : 32'h0;
    if (overflow != 0) expected_status |= header_value("INT_LOG_OVERFLOW");
    check(status == expected_status, $sformatf("%s: INT_STATUS 0x%08h with OVERFLOW %0d, expected 0x%08h", what, status,
                                               overflow, expected_status));
    if (clear) begin
      register_write("ERR_LOG_CTRL", header_value("ERR_LOG_CTRL_CLEAR_OVERFLOW"));
      log_status(after_level, after_overflow);
      check(after_overflow == 0 && after_level == level,
            $sformatf("%s: after the clear the log holds %0d records and OVERFLOW reads %0d, expected %0d and 0", what,
                      after_level, after_overflow, level));
      lost += overflow;
      clears++;
      register_write("INT_STATUS", class_bit(3) | header_value("INT_LOG_OVERFLOW"));
      flagged = storm_arrivals.size();
    end
    $display("%s: %s: %0d stray packets, %0d records popped, %0d in the log, OVERFLOW %0d%s", test_name, what,
             storm_arrivals.size(), records.size(), level, overflow, cleared_text(clear));
    windows++;
    storm_pause = 1'b0;
  endtask

  // Phases of fast and slow popping, the run's own pace most of the time.
  // A slow phase may also pop only part of the log.
  static task storm_pop();
    int pace = plusarg_int("POP_GAP", 4);
    longint phase_end = 0;
    longint window_at = cycle + longint'(urange(1500, 4000));
    int gap = pace;
    while (storm_sending) begin
      int level;
      int overflow;
      int count;
      bit partial;
      if (cycle >= phase_end) begin
        phase_end = cycle + longint'(urange(500, 3000));
        gap = chance(80) ? pace : (pace > 50 ? 4 : 600);
      end
      if (cycle >= window_at) begin
        quiet_window(chance(70));
        window_at = cycle + longint'(urange(1500, 4000));
      end
      log_status(level, overflow);
      if (overflow > int'(overflow_peak)) overflow_peak = overflow;
      partial = chance(30);
      count = level;
      if (gap > 50 && partial) count = urange(0, level);
      for (int k = 0; k < count; k++) pop_one($sformatf("pop at cycle %0d", cycle));
      repeat (urange(1, gap)) @(posedge clk);
    end
  endtask

  // Lines that a packet's home id held from just before the packet reached
  // the slice until the slice has surely taken it from its link. The slice
  // names a done-ack entry when a completion leaves the engine, which can be
  // well before the completion shows on a busy outbound link, so an entry's
  // window reaches 64 cycles further.
  static function void lines_near(int index, ref longint lines[$]);
    storm_arrival_t arrival = storm_arrivals[index];
    longint low = arrival.cycle - 2;
    longint high = arrival.cycle + 16;
    if (storm_taken.exists(index) && storm_taken[index] + 8 > high) high = storm_taken[index] + 8;
    if (hid_is_done_ack(hid_t'(arrival.hid))) high += 64;
    lines.delete();
    if (!storm_holds.exists(arrival.hid)) return;
    foreach (storm_holds[arrival.hid][i]) begin
      if (storm_holds[arrival.hid][i].first_cycle <= high &&
          (storm_holds[arrival.hid][i].last_cycle < 0 || storm_holds[arrival.hid][i].last_cycle >= low)) begin
        lines.push_back(storm_holds[arrival.hid][i].line);
      end
    end
  endfunction

  // What the testbench saw around a record that fits no packet
  static function void show_near(storm_record_t entry, longint nearby[int][$], int owner[]);
    longint line = entry.record.line;
    foreach (storm_holds[hid]) begin
      foreach (storm_holds[hid][i]) begin
        if (storm_holds[hid][i].line == line && storm_holds[hid][i].first_cycle < entry.cycle &&
            storm_holds[hid][i].first_cycle + 1000 > entry.cycle) begin
          $display("%s: home id %0d held line 0x%0h from cycle %0d to %0d", test_name, hid, line,
                   storm_holds[hid][i].first_cycle, storm_holds[hid][i].last_cycle);
        end
      end
    end
    foreach (storm_arrivals[i]) begin
      if (storm_arrivals[i].agent == entry.record.agent && storm_arrivals[i].cycle < entry.cycle &&
          storm_arrivals[i].cycle + 1000 > entry.cycle) begin
        $display("%s: agent %0d %s to home id %0d at cycle %0d, near lines %p, record %0d", test_name,
                 storm_arrivals[i].agent, storm_arrivals[i].kind.name(), storm_arrivals[i].hid, storm_arrivals[i].cycle,
                 nearby[i], owner[i]);
      end
    end
  endfunction

  // Every nonzero line of a record must be one that the home id of a packet
  // of the record's agent held around the packet's arrival, with the packet
  // arriving before the pop, and each packet gives at most one record. Home
  // ids that change lines quickly fit several lines, so the records with a
  // line are matched by augmenting paths, each trying the latest packets
  // first. That leaves the early packets to the records with line zero, which
  // fit any packet, and those take the earliest free packet before their pop.
  static task match_records();
    longint nearby[int][$];
    int candidates[int][$];
    int owner[] = new[storm_arrivals.size()];
    int packet_of[] = new[records.size()];
    int parent[] = new[storm_arrivals.size()];
    bit seen[] = new[storm_arrivals.size()];
    int zero_records = 0;

    foreach (storm_arrivals[i]) begin
      longint lines[$];
      lines_near(i, lines);
      nearby[i] = lines;
      owner[i] = -1;
    end
    foreach (records[r]) begin
      packet_of[r] = -1;
      if (records[r].record.line == 0) continue;
      for (int i = storm_arrivals.size() - 1; i >= 0; i--) begin
        if (storm_arrivals[i].agent == records[r].record.agent && storm_arrivals[i].cycle < records[r].cycle) begin
          foreach (nearby[i][k]) begin
            if (nearby[i][k] == records[r].record.line) begin
              candidates[r].push_back(i);
              break;
            end
          end
        end
      end
    end

    foreach (records[r]) begin
      int queue[$];
      int free_packet = -1;
      if (records[r].record.line == 0) continue;
      foreach (seen[i]) seen[i] = 1'b0;
      queue.push_back(r);
      while (queue.size() != 0 && free_packet < 0) begin
        int u = queue.pop_front();
        if (!candidates.exists(u)) continue;
        foreach (candidates[u][k]) begin
          int i = candidates[u][k];
          if (seen[i]) continue;
          seen[i] = 1'b1;
          parent[i] = u;
          if (owner[i] < 0) begin
            free_packet = i;
            break;
          end
          queue.push_back(owner[i]);
        end
      end
      if (free_packet < 0) show_near(records[r], nearby, owner);
      check(free_packet >= 0,
            $sformatf("record %s popped at cycle %0d: no free stray packet of its agent named a home id that held the line",
                      record_text(records[r].record), records[r].cycle));
      while (free_packet >= 0) begin
        int u = parent[free_packet];
        int previous = packet_of[u];
        owner[free_packet] = u;
        packet_of[u] = free_packet;
        free_packet = previous;
      end
    end

    foreach (records[r]) begin
      if (records[r].record.line != 0) continue;
      foreach (storm_arrivals[i]) begin
        if (owner[i] < 0 && storm_arrivals[i].agent == records[r].record.agent &&
            storm_arrivals[i].cycle < records[r].cycle) begin
          owner[i] = r;
          packet_of[r] = i;
          break;
        end
      end
      if (packet_of[r] < 0) show_near(records[r], nearby, owner);
      check(packet_of[r] >= 0, $sformatf("record %s popped at cycle %0d: every earlier stray packet of its agent has a record",
                                         record_text(records[r].record), records[r].cycle));
      zero_records++;
    end
    $display("%s: %0d records with a line and %0d with line zero matched to stray packets", test_name,
             records.size() - zero_records, zero_records);
  endtask

  // Every stray packet's data stays out of memory
  static task expect_no_stray_writes();
    int found = 0;
    foreach (line_writes[line]) begin
      foreach (line_writes[line][i]) found += int'(line_writes[line][i].data == STRAY_DATA);
    end
    check(found == 0, $sformatf("%0d memory writes carry stray snoop data", found));
  endtask

  static task test_stray_storm();
    int pool = plusarg_int("POOL", 4);
    int cycles = plusarg_int("CYCLES", NUM_PORTS > 8 ? 30000 : 60000);
    int sets = plusarg_int("SETS", 2);
    int step = plusarg_int("SET_STEP", urange(1, 64));
    int first_set = plusarg_int("SET", urange(0, int'(SF_SETS) - 1 - (sets - 1) * step));
    int groups = first_stray() / group_size();
    int level;
    int overflow;
    int unsigned slot_snoops_before = slot_snoops;

`ifdef SPH_NETLIST
    $fatal(1, "%s needs the RTL's home id signals", test_name);
`endif
    check(stray_count() >= 1 && groups >= 1, $sformatf("%0d stray agents and %0d groups", stray_count(), groups));
    check((plusarg_int("AIMS", 'h3f) & 'h3f) != 0, "no home id to aim at");
    check(NUM_PORTS <= 8 || group_size() <= 4,
          $sformatf("groups of %0d agents reach count mode, whose kill-all snoops every stray agent", group_size()));
    storm_delay = plusarg_int("DELAY", 8);
    $display("%s: %0d stray agents from agent %0d, %0d groups of %0d, %0d lines each in %0d sets from 0x%0h, %0d apart",
             test_name, stray_count(), first_stray(), groups, group_size(), pool, sets, first_set, step);
    expect_log_empty("after link-up");
    u_fabric.configure(random_fabric(storm_delay));
    u_mem.configure(random_memory());
    for (int g = 0; g < groups; g++) begin
      for (int k = 0; k < pool; k++) stray_lines.push_back(set_line(first_set, 1 + g * pool + k));
    end
    for (int k = 0; k < 8; k++) stray_lines.push_back(line_of(120, k));
    for (int a = first_stray(); a < NUM_PORTS; a++) storm_agents[a] = 1'b1;
    u_home_check.stray_set = storm_agents;
    for (int a = 0; a < groups * group_size(); a++) begin
      knobs[a] = storm_knobs(a / group_size(), pool, first_set, step, sets);
      command(a, CMD_CONFIGURE);
    end

    // The storm
    storm_sending = 1'b1;
    fork
      storm_send(cycles);
      storm_pop();
    join

    // The last packets, then the whole log
    wait_arrived("at the end of the storm");
    repeat (100) @(posedge clk);
    forever begin
      log_status(level, overflow);
      if (level == 0) break;
      for (int k = 0; k < level; k++) pop_one("final pop");
    end
    log_status(level, overflow);
    expect_books("at the end of the storm", level, overflow);
    lost += overflow;
    $display("%s: %0d stray packets (%0d snoop-acks, %0d forward-dones, %0d snoop-data), %0d records popped, %0d counted in OVERFLOW over %0d clears, peak OVERFLOW %0d",
             test_name, storm_arrivals.size(), kinds[STORM_SNOOP_ACK], kinds[STORM_FORWARD_DONE],
             kinds[STORM_SNOOP_DATA], records.size(), lost, clears, overflow_peak);
    $display("%s: sent to %0d busy and %0d free trackers, %0d busy and %0d free slots, %0d done-ack entries, %0d unused ids; %0d slot snoops",
             test_name, aims[AIM_BUSY_TRACKER], aims[AIM_FREE_TRACKER], aims[AIM_BUSY_SLOT], aims[AIM_FREE_SLOT],
             aims[AIM_DONE_ACK], aims[AIM_UNUSED], slot_snoops - slot_snoops_before);
    check(storm_snooped == 0, $sformatf("%0d snoops reached stray agents", storm_snooped));
    check(storm_foreign == 0, $sformatf("%0d packets from stray agents that the test did not send", storm_foreign));
    check(u_monitor.strays_expected.num() == 0,
          $sformatf("%0d stray packets never reached the monitor", u_monitor.strays_expected.num()));
    match_records();

    // Every line read once more within its group
    traffic_off();
    wait_all_idle();
    storm_agents = '0;
    u_home_check.stray_set = '0;
    for (int g = 0; g < groups; g++) begin
      for (int s = 0; s < sets; s++) begin
        for (int k = 0; k < pool; k++) begin
          command(g * group_size() + k % group_size(), CMD_LOAD, set_line(first_set + s * step, 1 + g * pool + k));
        end
      end
    end
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
    wait_quiet();
    expect_no_stray_writes();
    expect_log_empty("after the storm");
  endtask

endclass

`SPH_TB_TEST("stray_storm", StormTests::test_stray_storm())
