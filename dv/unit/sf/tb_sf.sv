// Snoop-filter pipeline testbench: trackers, slots and evictions against the reference model
module tb_sf;

  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::sf_inject_t;
  import sf_model_pkg::*;

  localparam int unsigned COLUMN_W = 39;
  localparam int unsigned TAG_CODE_W = SF_TAG_W + 7;
  localparam int unsigned POOL_SETS = 6;
  localparam int unsigned POOL_TAGS = SF_WAYS + 10;
  localparam int unsigned POOL_LINES = POOL_SETS * POOL_TAGS;
  localparam int unsigned RESULT_TIMEOUT = 3000;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int EVICT_HOLDER = -2;

  // Clock, reset, watchdog
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // DUT
  logic lane_ready;
  logic lane_lk_valid;
  sf_lookup_t lane_lk;
  logic lane_rmw_valid;
  sf_rmw_t lane_rmw;
  logic relk_valid;
  logic relk_ready;
  sf_lookup_t relk;
  logic wr_valid;
  logic wr_ready;
  sf_write_t wr;
  logic lk_rsp_valid;
  sf_lookup_rsp_t lk_rsp;
  logic lk_rsp_hit_reserved;
  logic [SF_BANKS-1:0] wake;
  logic slot_end;
  logic init_done;
  logic err_valid;
  err_event_t err;
  logic retire;
  logic inj_valid;
  logic inj_ready;
  sf_inject_t inj;
  slice_t slice_id;
  logic vic_valid;
  logic vic_ready;
  sf_victim_t vic;
  logic vic_rsp_valid;
  sf_victim_rsp_t vic_rsp;

  sph_sf_pipe u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .slice_id_i           (slice_id),
      .vic_valid_i          (vic_valid),
      .vic_ready_o          (vic_ready),
      .vic_i                (vic),
      .vic_rsp_valid_o      (vic_rsp_valid),
      .vic_rsp_o            (vic_rsp),
      .lane_ready_o         (lane_ready),
      .lane_lk_valid_i      (lane_lk_valid),
      .lane_lk_i            (lane_lk),
      .lane_rmw_valid_i     (lane_rmw_valid),
      .lane_rmw_i           (lane_rmw),
      .relk_valid_i         (relk_valid),
      .relk_ready_o         (relk_ready),
      .relk_i               (relk),
      .wr_valid_i           (wr_valid),
      .wr_ready_o           (wr_ready),
      .wr_i                 (wr),
      .lk_rsp_valid_o       (lk_rsp_valid),
      .lk_rsp_o             (lk_rsp),
      .lk_rsp_hit_reserved_o(lk_rsp_hit_reserved),
      .wake_o               (wake),
      .slot_end_i           (slot_end),
      .init_done_o          (init_done),
      .err_valid_o          (err_valid),
      .err_o                (err),
      .retire_o             (retire),
      .inj_valid_i          (inj_valid),
      .inj_ready_o          (inj_ready),
      .inj_i                (inj)
  );

  // Busy records of the pipe, read to check what each result reserved
  logic [NUM_HOME_IDS-1:0] dut_record_valid;
  way_t dut_record_way[NUM_HOME_IDS];

  for (genvar h = 0; h < NUM_HOME_IDS; h++) begin : g_record_peek
    assign dut_record_valid[h] = u_dut.u_busy.record_q[h].valid;
    assign dut_record_way[h]   = u_dut.u_busy.record_q[h].way;
  end

  // Test pool
  SetModel sets[POOL_SETS];
  sf_index_t pool_index[POOL_SETS];
  line_addr_t pool_line[POOL_LINES];
  int line_holder[POOL_LINES];
  bit evict_pending[POOL_LINES];
  int failures;

  function automatic line_addr_t make_line(sf_index_t index, sf_tag_t tag);
    line_addr_t line;
    line = '0;
    line = {tag, index, slice_id};
    return line;
  endfunction

  function automatic int set_of_line(line_addr_t line);
    for (int s = 0; s < POOL_SETS; s++) begin
      if (pool_index[s] == line_index(line)) return s;
    end
    return -1;
  endfunction

  function automatic int set_bank(int set);
    return int'(pool_index[set]) % SF_BANKS;
  endfunction

  function automatic int pool_of_line(line_addr_t line);
    for (int l = 0; l < POOL_LINES; l++) begin
      if (pool_line[l] == line) return l;
    end
    return -1;
  endfunction

  function automatic void fail(string message);
    failures++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (failures > 20) $fatal(1, "too many errors");
  endfunction

  // Knobs
  int seed;
  int knob_lookup_pct;
  int knob_evict_pct;
  int knob_bad_evict_pct;
  int knob_release_pct;
  int knob_stall_pct;
  int knob_hold_max;
  int knob_alloc_pct;
  // Share of the lookups without alloc that stash
  int knob_stash_pct;
  int knob_handoff_pct;
  int knob_victim_evict_pct;
  // Share of the lookups that go through the lane while it has room
  int knob_lane_pct;
  bit traffic_on;
  bit trace;
  bit inject_on;
  bit force_inject;
  bit hold_forever;
  // A slot end in every cycle, so that parked lookups relook without a break
  // as after the writes of a busy bank
  bit wake_storm;
  // Victim reads stay in the testbench queue
  bit vic_hold;

  // Tracker and slot state
  typedef enum int {
    H_IDLE,
    H_WAIT,
    H_HOLD,
    H_PARKED,
    H_WAIT_SLOT,
    H_WRITING,
    H_REGIVE,
    H_VICTIM,
    H_RECALL,
    H_DONE_ACK
  } home_state_e;

  home_state_e state[NUM_HOME_IDS];
  int home_line[NUM_HOME_IDS];
  int home_way[NUM_HOME_IDS];
  bit home_record[NUM_HOME_IDS];
  int home_record_set[NUM_HOME_IDS];
  sf_dir_t home_dir[NUM_HOME_IDS];
  bit home_hit[NUM_HOME_IDS];
  int home_timer[NUM_HOME_IDS];
  int home_partner[NUM_HOME_IDS];
  bit home_alloc[NUM_HOME_IDS];
  bit home_stash[NUM_HOME_IDS];
  longint home_park_time[NUM_HOME_IDS];

  // Port queues
  sf_lookup_t lane_queue[$];
  sf_rmw_t evict_queue[$];
  sf_lookup_t relk_queue[$];
  typedef struct {
    sf_write_t  entry;
    bit         injected;
    sf_inject_t injection;
    int         tag_fault;
    int         dir_fault;
  } write_item_t;

  write_item_t wr_queue[$];
  write_item_t wr_item;
  longint last_evict[POOL_SETS];
  longint last_inject[POOL_SETS];
  int hot_set;
  bit set_retired[POOL_SETS];
  longint inj_raised;
  longint inj_deadline;
  // Injection into the invalidating write of the victim read being offered
  bit vic_inject;
  sf_inject_t vic_injection;
  int vic_tag_fault;
  int vic_dir_fault;
  longint last_latency;

  Lookup outstanding[NUM_HOME_IDS];
  err_event_t seen_errors[$];
  bit seen_retire[$];

  // Victim reads, the open one of each slot, and the last victim way of each bank
  sf_victim_t vic_queue[$];
  Event victim_event[NUM_HOME_IDS];
  int last_victim[SF_BANKS];

  // Wakes: those that must come next cycle, and the last eviction per bank,
  // whose write may wake its bank at a time the testbench does not know
  bit wake_due[SF_BANKS];
  longint wake_cycle[SF_BANKS];
  longint last_bank_evict[SF_BANKS];
  bit slot_end_pending;
  longint slot_end_at;

  // Counters for the report
  int count_lookups;
  int count_hits;
  int count_victims;
  int count_parks;
  int count_evicts;
  int count_writes;
  int count_releases;
  int count_reserved_hits;
  int count_wake_seen;
  int count_injections;
  int count_replays;
  int count_victim_reads;
  int count_victim_hits;
  int count_handoffs;
  int count_done_ack_releases;
  int count_rotations;
  int count_write_meets_read;
  int count_stash_lookups;
  int count_stash_hits;
  int count_stash_ways;
  int count_stash_dropped;
  int count_stash_recovers;

  // Completion writes of the last few cycles by set, for lookups that read
  // their set in the cycle a write was taken
  typedef struct {
    longint time_;
    int     hid;
    int     way;
    longint line;
  } completion_t;
  completion_t recent_writes[POOL_SETS][$];

  // Helpers
  function automatic int free_slot();
    for (int h = SLOT_HID_BASE; h < DONE_ACK_HID_BASE; h++) begin
      if (state[h] == H_IDLE) return h;
    end
    return -1;
  endfunction

  function automatic int free_done_ack();
    for (int h = DONE_ACK_HID_BASE; h < NUM_HOME_IDS; h++) begin
      if (state[h] == H_IDLE) return h;
    end
    return -1;
  endfunction

  function automatic int free_tracker();
    int start;
    start = $urandom_range(NUM_TRACKERS - 1);
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      int h;
      h = (start + i) % NUM_TRACKERS;
      if (state[h] == H_IDLE) return h;
    end
    return -1;
  endfunction

  function automatic sf_dir_t random_dir(sf_dir_t previous, bit keep);
    dir_live_t live;
    int shape;
    live = keep ? dir_decode(previous) : '0;
    if (live.kind != DIR_EXACT && live.kind != DIR_COUNT) live = '0;
    live.kind = (live.kind == DIR_COUNT) ? DIR_COUNT : DIR_EXACT;
    shape = $urandom_range(5);
    case (shape)
      0: begin
        live = '0;
        live.kind = DIR_EXACT;
        live.owner_valid = 1'b1;
        live.owner = agent_t'($urandom_range(NUM_AGENTS - 1));
      end
      1, 2: begin
        if (live.kind == DIR_COUNT) live.count = live.count + 1'b1;
        else live.sharers[$urandom_range(NUM_AGENTS-1)] = 1'b1;
      end
      3: begin
        live = '0;
        live.kind = DIR_EXACT;
        for (int i = 0; i < 7; i++) live.sharers[$urandom_range(NUM_AGENTS-1)] = 1'b1;
      end
      4: begin
        live.owner_valid = 1'b1;
        live.owner = agent_t'($urandom_range(NUM_AGENTS - 1));
        live.sharers[live.owner] = 1'b0;
      end
      default: begin
        live = '0;
        live.kind = DIR_EXACT;
        live.sharers[$urandom_range(NUM_AGENTS-1)] = 1'b1;
      end
    endcase
    return dir_encode(live);
  endfunction

  function automatic void start_lookup(int hid, int line, bit alloc, bit stash = 1'b0);
    sf_lookup_t lookup;
    lookup.hid = hid_t'(hid);
    lookup.line = pool_line[line];
    lookup.alloc = alloc;
    lookup.stash = stash;
    home_line[hid] = line;
    home_alloc[hid] = alloc;
    home_stash[hid] = stash;
    state[hid] = H_WAIT;
    if (hid < NUM_TRACKERS && lane_queue.size() < 2 && $urandom_range(99) < knob_lane_pct) begin
      lane_queue.push_back(lookup);
    end else begin
      relk_queue.push_back(lookup);
    end
  endfunction

  function automatic void queue_write(int hid, bit write, int line, int way, sf_dir_t dir,
                                      bit inject, int handoff_to = -1);
    write_item_t item;
    int set;
    item.entry = '0;
    item.entry.hid = hid_t'(hid);
    item.entry.write = write;
    item.entry.handoff = handoff_to >= 0;
    item.entry.next_hid = hid_t'(handoff_to >= 0 ? handoff_to : 0);
    item.entry.line = pool_line[line];
    item.entry.way = way_t'(way);
    item.entry.dir = dir;
    item.injected = 1'b0;
    item.injection = '0;
    item.tag_fault = 0;
    item.dir_fault = 0;
    set = set_of_line(pool_line[line]);
    // No injection while an eviction of the set may still be on its way, because
    // its read could fall either side of the faulty write
    if (inject && write && (force_inject || inject_on && cycle - last_evict[set] > 200
        && $urandom_range(99) < 40)) begin
      item.injected = 1'b1;
      item.injection =
          random_injection(pool_index[set], way, set_retired[set], item.tag_fault, item.dir_fault);
      if (item.tag_fault == 2) set_retired[set] = 1'b1;
    end
    wr_queue.push_back(item);
    state[hid] = H_WRITING;
  endfunction

  // Flip mask: single or double error in the tag or the directory code word
  function automatic sf_inject_t random_injection(sf_index_t set, int way, bit no_tag_double,
                                                  output int tag_fault, output int dir_fault,
                                                  input bit no_dir_double = 1'b0);
    sf_inject_t injection;
    int kind;
    int first;
    int second;
    injection.set = set;
    injection.way = way_t'(way);
    injection.flip = '0;
    tag_fault = 0;
    dir_fault = 0;
    kind = $urandom_range(3);
    if (kind < 2) begin
      first = $urandom_range(TAG_CODE_W - 1);
      injection.flip[first] = 1'b1;
      tag_fault = 1;
      if (kind == 1 && !no_tag_double) begin
        do second = $urandom_range(TAG_CODE_W - 1); while (second == first);
        injection.flip[second] = 1'b1;
        tag_fault = 2;
      end
    end else begin
      first = $urandom_range(COLUMN_W - 1);
      injection.flip[COLUMN_W+first] = 1'b1;
      dir_fault = 1;
      if (kind == 3 && !no_dir_double) begin
        do second = $urandom_range(COLUMN_W - 1); while (second == first);
        injection.flip[COLUMN_W+second] = 1'b1;
        dir_fault = 2;
      end
    end
    return injection;
  endfunction

  // Lookup result
  task automatic take_result();
    Lookup lookup;
    int set;
    SetModel model;
    longint points[$];
    string verdict;
    string first_verdict;
    bit legal;
    bit faults_seen;
    bit any_faults;
    bit clean_legal;
    longint chosen;
    int hid;
    int bank;
    bit reserves;
    string reserves_text;

    hid = int'(lk_rsp.hid);
    if (trace) begin
      $display("%0d: result hid %0d hit %b way %0d victim %b park %b wake %b recover %b stash %b",
               cycle, hid, lk_rsp.hit, lk_rsp.way, lk_rsp.need_victim, lk_rsp.park,
               lk_rsp.wake_seen, lk_rsp.recover, lk_rsp.stash_way);
    end
    lookup = outstanding[hid];
    if (lookup == null) begin
      fail($sformatf("result for home id %0d without a lookup", hid));
      return;
    end
    outstanding[hid] = null;
    set = set_of_line(lookup.line);
    model = sets[set];
    if (model.pending.size() == 0 || model.pending[0] != lookup) begin
      fail($sformatf("result for home id %0d out of order in set %0d", hid, set));
    end
    foreach (model.pending[i]) begin
      if (model.pending[i] == lookup) begin
        model.pending.delete(i);
        break;
      end
    end

    // Read cycles where the set can differ
    begin
      longint first;
      first = (lookup.accept > model.last_result) ? lookup.accept : model.last_result;
      points.push_back(first);
      foreach (model.log[i]) begin
        if (!model.queued(model.log[i]) && model.log[i].time_ + 1 > first
            && model.log[i].time_ + 1 <= cycle - 2) begin
          points.push_back(model.log[i].time_ + 1);
        end
      end
    end

    // A read before a wake of the bank must report it
    // When legal reads differ in faults, the events of that read are optional
    legal = 1'b0;
    any_faults = 1'b0;
    clean_legal = 1'b0;
    first_verdict = "";
    chosen = points[points.size()-1];
    bank = int'(line_bank(lookup.line));
    foreach (points[p]) begin
      if (!lk_rsp.wake_seen && p != points.size() - 1) continue;
      verdict = model.judge(lookup, model.state_at(lookup, points[p]), lk_rsp, lk_rsp_hit_reserved,
                            last_victim[bank], faults_seen);
      if (verdict == "") begin
        if (!faults_seen) clean_legal = 1'b1;
        if (!legal || (faults_seen && !any_faults)) begin
          chosen = points[p];
          any_faults = faults_seen;
        end
        legal = 1'b1;
      end
      if (verdict != "" && first_verdict == "") first_verdict = verdict;
    end
    if (!legal) begin
      fail($sformatf(
           "home id %0d line %h set %0d: %s (hit %b way %0d victim %b park %b)",
           hid,
           lookup.line,
           set,
           first_verdict,
           lk_rsp.hit,
           lk_rsp.way,
           lk_rsp.need_victim,
           lk_rsp.park
           ));
      foreach (points[p]) begin
        $display("  read at %0d:%s", points[p], describe(model.state_at(lookup, points[p])));
      end
      foreach (model.log[i]) begin
        $display("  log %0d: kind %s time %0d hid %0d way %0d tag %h dir %h faults %0d/%0d", i,
                 model.log[i].kind.name(), model.log[i].time_, model.log[i].hid, model.log[i].way,
                 model.log[i].tag, model.log[i].dir, model.log[i].tag_fault,
                 model.log[i].dir_fault);
      end
    end

    // A wake of the bank from the read to the result must be reported. The
    // read is two cycles before the result, or three when every legal read
    // saw a fault and the lookup was replayed.
    if (!lk_rsp.wake_seen && wake_cycle[bank] >= cycle - ((legal && !clean_legal) ? 3 : 2)) begin
      fail($sformatf("home id %0d: wake at %0d not reported", hid, wake_cycle[bank]));
    end
    // A completion write taken in the cycle of this lookup's read. The way
    // stays busy until the write is in the RAM, so the lookup must not take it
    // as a free way.
    if ((lookup.alloc || lookup.stash) && clean_legal) begin
      foreach (recent_writes[set][i]) begin
        if (recent_writes[set][i].time_ == cycle - 2 && recent_writes[set][i].hid != hid
            && recent_writes[set][i].line != longint'(lookup.line)) begin
          count_write_meets_read++;
          if (!lk_rsp.hit && !lk_rsp.need_victim && !lk_rsp.park
              && (lookup.alloc || lk_rsp.stash_way)
              && int'(lk_rsp.way) == recent_writes[set][i].way) begin
            fail($sformatf("home id %0d took way %0d, whose completion write was taken at its read",
                           hid, lk_rsp.way));
          end
        end
      end
    end
    if (lk_rsp.need_victim) begin
      if (last_victim[bank] >= 0 && int'(lk_rsp.way) <= last_victim[bank]) count_rotations++;
      last_victim[bank] = int'(lk_rsp.way);
    end

    // Effects on the model
    // The read's repairs go where the read was
    if (any_faults) begin
      Event e;
      int   position;
      e = new();
      e.kind = EV_READ;
      e.time_ = chosen - 1;
      e.line = lookup.line;
      e.optional = clean_legal;
      position = 0;
      foreach (model.log[i]) begin
        if (model.queued(model.log[i]) ? (model.log[i].seq < lookup.seq)
            : (model.log[i].time_ < chosen)) begin
          position = i + 1;
        end
      end
      // Queued operations behind the lookup read after it, so any of them
      // logged ahead of that point move behind the read
      begin
        Event later[$];
        for (int i = position - 1; i >= 0; i--) begin
          if (model.queued(model.log[i]) && model.log[i].seq > lookup.seq) begin
            later.push_front(model.log[i]);
            model.log.delete(i);
            position--;
          end
        end
        model.log.insert(position, e);
        foreach (later[i]) model.log.insert(position + 1 + i, later[i]);
      end
      count_replays++;
    end
    // Every hit holds its way, as does a miss that takes one. The pipe's busy
    // record of the home id must then name exactly that way.
    reserves = lk_rsp.hit || lk_rsp.need_victim || (lookup.alloc && !lk_rsp.park)
        || lk_rsp.stash_way;
    reserves_text = "holds";
    if (!reserves) reserves_text = "holds no";
    if (dut_record_valid[hid] != reserves || (reserves && dut_record_way[hid] != lk_rsp.way)) begin
      fail($sformatf(
           "home id %0d: busy record valid %b way %0d after a result that %s way %0d",
           hid,
           dut_record_valid[hid],
           dut_record_way[hid],
           reserves_text,
           lk_rsp.way
           ));
    end
    if (reserves) begin
      Event e;
      e = new();
      e.kind = EV_RECORD;
      e.time_ = cycle - 1;
      e.hid = hid;
      e.way = int'(lk_rsp.way);
      model.log.push_back(e);
      home_record[hid] = 1'b1;
      home_record_set[hid] = set;
    end
    model.last_result = cycle;
    model.fold();
    last_latency = cycle - lookup.accept;

    count_lookups++;
    if (lk_rsp.hit) count_hits++;
    if (lk_rsp.need_victim) count_victims++;
    if (lk_rsp.park) count_parks++;
    if (lk_rsp_hit_reserved) count_reserved_hits++;
    if (lk_rsp.wake_seen) count_wake_seen++;
    if (lookup.stash) begin
      count_stash_lookups++;
      if (lk_rsp.hit) count_stash_hits++;
      else if (lk_rsp.stash_way) count_stash_ways++;
      else count_stash_dropped++;
      if (lk_rsp.recover) count_stash_recovers++;
    end

    react(hid, set);
  endtask

  // What a tracker does with its result
  task automatic react(int hid, int set);
    home_way[hid] = int'(lk_rsp.way);
    home_hit[hid] = lk_rsp.hit;
    home_dir[hid] = lk_rsp.dir;
    if (hid >= NUM_TRACKERS) begin
      fail($sformatf("lookup result for home id %0d, which is not a tracker", hid));
      return;
    end

    if (lk_rsp.park) begin
      state[hid] = H_PARKED;
      home_park_time[hid] = cycle;
      if (lk_rsp.wake_seen) begin
        start_lookup(hid, home_line[hid], home_alloc[hid]);
      end
      return;
    end

    if (lk_rsp.need_victim) begin
      int victim_line;
      int slot;
      victim_line = pool_of_line(make_line(pool_index[set], lk_rsp.victim.tag));
      slot = free_slot();
      if (victim_line < 0) begin
        fail("victim line is not in the pool");
        return;
      end
      if (line_holder[victim_line] != -1 || slot < 0) begin
        // Victim busy or no slot: give the way back and look up again later
        queue_write(hid, 1'b0, home_line[hid], home_way[hid], '0, 1'b0);
        home_timer[hid] = -1;
        return;
      end
      // The slot claims the victim line and reads the way the requester holds
      line_holder[victim_line] = slot;
      home_partner[slot] = hid;
      home_line[slot] = victim_line;
      home_way[slot] = home_way[hid];
      state[hid] = H_WAIT_SLOT;
      state[slot] = H_VICTIM;
      // Sometimes a holder's eviction of the victim passed the hazard unit
      // just before the claim, so the read finds the entry edited or emptied
      if (!inject_on && !force_inject && $urandom_range(99) < knob_victim_evict_pct) begin
        dir_live_t live;
        sf_rmw_t rmw;
        live = dir_decode(lk_rsp.victim.dir);
        rmw.line = pool_line[victim_line];
        rmw.flush = 1'b0;
        rmw.agent = live.owner;
        if (!live.owner_valid) begin
          for (int a = NUM_AGENTS - 1; a >= 0; a--) begin
            if (live.sharers[a]) rmw.agent = agent_t'(a);
          end
        end
        evict_pending[victim_line] = 1'b1;
        evict_queue.push_back(rmw);
      end
      vic_queue.push_back('{hid: hid_t'(slot), line: pool_line[victim_line], way: lk_rsp.way});
      return;
    end

    state[hid] = H_HOLD;
    home_timer[hid] = $urandom_range(knob_hold_max);
  endtask

  // A tracker done holding: completion write, release, or nothing without a record
  function automatic void finish_hold(int hid);
    bit write;
    sf_dir_t dir;
    if (!home_record[hid]) begin
      if ($urandom_range(1) == 0) begin
        queue_write(hid, 1'b0, home_line[hid], 0, '0, 1'b0);
      end else begin
        line_holder[home_line[hid]] = -1;
        state[hid] = H_IDLE;
      end
      return;
    end
    if (home_stash[hid]) begin
      finish_stash(hid);
      return;
    end
    write = $urandom_range(99) >= knob_release_pct;
    dir   = random_dir(home_dir[hid], home_hit[hid] && home_dir[hid].kind != DIR_SHARED_ALL);
    if (write && $urandom_range(99) < knob_handoff_pct) begin
      int entry;
      entry = free_done_ack();
      if (entry >= 0) begin
        // The done-ack entry takes the line and the record with the write
        state[entry] = H_WRITING;
        home_line[entry] = home_line[hid];
        home_way[entry] = home_way[hid];
        queue_write(hid, 1'b1, home_line[hid], home_way[hid], dir, 1'b1, entry);
        return;
      end
    end
    queue_write(hid, write, home_line[hid], home_way[hid], dir, 1'b1);
  endfunction

  // End of a stash that holds a way. An accept writes the target as the only
  // owner in E and may hand off to a done-ack entry. A decline writes a hit
  // way invalid and gives a reserved miss way back or writes it invalid.
  function automatic void finish_stash(int hid);
    dir_live_t live;
    int outcome;
    outcome = $urandom_range(2);
    if (outcome == 0) begin
      live = '0;
      live.kind = DIR_EXACT;
      live.owner_valid = 1'b1;
      live.owner = agent_t'($urandom_range(NUM_AGENTS - 1));
      if ($urandom_range(99) < knob_handoff_pct) begin
        int entry;
        entry = free_done_ack();
        if (entry >= 0) begin
          state[entry] = H_WRITING;
          home_line[entry] = home_line[hid];
          home_way[entry] = home_way[hid];
          queue_write(hid, 1'b1, home_line[hid], home_way[hid], dir_encode(live), 1'b1, entry);
          return;
        end
      end
      queue_write(hid, 1'b1, home_line[hid], home_way[hid], dir_encode(live), 1'b1);
    end else begin
      queue_write(hid, outcome == 1 || home_hit[hid], home_line[hid], home_way[hid], '0, 1'b0);
    end
  endfunction

  // Accepted write or release
  function automatic void write_accepted(write_item_t item);
    sf_write_t entry;
    int hid;
    int set;
    Event e;
    entry = item.entry;
    hid = int'(entry.hid);
    set = home_record[hid] ? home_record_set[hid] : set_of_line(entry.line);
    e = new();
    e.kind = entry.write ? EV_WRITE : EV_RELEASE;
    e.time_ = cycle;
    e.hid = hid;
    e.way = int'(entry.way);
    e.tag = line_tag(entry.line);
    e.dir = entry.dir;
    e.write = entry.write;
    e.handoff = entry.handoff;
    e.next_hid = int'(entry.next_hid);
    e.tag_fault = item.tag_fault;
    e.dir_fault = item.dir_fault;
    if (trace) begin
      $display("%0d: accept write hid %0d write %b line %h way %0d dir %h faults %0d/%0d", cycle,
               hid, entry.write, entry.line, entry.way, entry.dir, e.tag_fault, e.dir_fault);
    end
    if (item.injected) begin
      count_injections++;
      last_inject[set] = cycle;
    end
    sets[set].log.push_back(e);
    sets[set].fold();
    if (entry.write) begin
      while (recent_writes[set].size() > 0 && recent_writes[set][0].time_ < cycle - 8) begin
        void'(recent_writes[set].pop_front());
      end
      recent_writes[set].push_back('{time_: cycle, hid: hid, way: int'(entry.way),
                                     line: longint'(entry.line)});
    end

    // A record given back wakes its bank, and a hand-off does not
    if (home_record[hid] && !(entry.write && entry.handoff)) begin
      wake_due[set_bank(home_record_set[hid])] = 1'b1;
    end
    if (entry.write && entry.handoff) begin
      int next;
      next = int'(entry.next_hid);
      home_record[next] = home_record[hid];
      home_record_set[next] = home_record_set[hid];
      state[next] = H_DONE_ACK;
      home_timer[next] = $urandom_range(knob_hold_max);
      line_holder[home_line[hid]] = next;
      home_record[hid] = 1'b0;
      state[hid] = H_IDLE;
      count_handoffs++;
      count_writes++;
      return;
    end
    home_record[hid] = 1'b0;
    if (entry.write) count_writes++;
    else count_releases++;

    if (hid >= DONE_ACK_HID_BASE) begin
      line_holder[home_line[hid]] = evict_pending[home_line[hid]] ? EVICT_HOLDER : -1;
      state[hid] = H_IDLE;
      count_done_ack_releases++;
      return;
    end
    if (home_timer[hid] == -1 && !entry.write) begin
      // Way given back after a victim it could not take
      state[hid] = H_REGIVE;
      home_timer[hid] = $urandom_range(20);
      return;
    end
    line_holder[home_line[hid]] = -1;
    state[hid] = H_IDLE;
  endfunction

  // Pool line, from one set only while a set is made hot
  function automatic int pick_line();
    if (hot_set >= 0) return hot_set * POOL_TAGS + $urandom_range(POOL_TAGS - 1);
    return $urandom_range(POOL_LINES - 1);
  endfunction

  // Eviction of an idle line, usually by an agent the model lists
  function automatic void pick_eviction();
    int line;
    int set;
    SetState latest;
    sf_rmw_t rmw;
    line = pick_line();
    // A line whose record is with a done-ack entry is idle for evictions
    if (evict_pending[line]) return;
    if (line_holder[line] != -1 && !(line_holder[line] >= DONE_ACK_HID_BASE)) return;
    set = set_of_line(pool_line[line]);
    latest = sets[set].latest();
    // An eviction near a faulty entry could be read either side of the repair
    if (cycle - last_inject[set] < 300 || sets[set].has_faults(latest)) return;
    foreach (wr_queue[i]) begin
      if (wr_queue[i].injected && set_of_line(wr_queue[i].entry.line) == set) return;
    end
    if (wr_valid && wr_item.injected && set_of_line(wr.line) == set) return;
    rmw.line  = pool_line[line];
    rmw.flush = 1'($urandom_range(1));
    rmw.agent = agent_t'($urandom_range(NUM_AGENTS - 1));
    for (int w = 0; w < SF_WAYS; w++) begin
      if (latest.valid(w) && latest.tag[w] == line_tag(pool_line[line])) begin
        dir_live_t live;
        live = dir_decode(latest.dir[w]);
        if ($urandom_range(99) >= knob_bad_evict_pct) begin
          if (live.owner_valid && $urandom_range(1) == 0) begin
            rmw.agent = live.owner;
          end else if (live.kind == DIR_EXACT && live.sharers != '0) begin
            for (int a = 0; a < NUM_AGENTS; a++) begin
              if (live.sharers[(a+int'(rmw.agent))%NUM_AGENTS]) begin
                rmw.agent = agent_t'((a + int'(rmw.agent)) % NUM_AGENTS);
                break;
              end
            end
          end else if (live.owner_valid) begin
            rmw.agent = live.owner;
          end
        end
        queue_evict(line, rmw);
        return;
      end
    end
    if ($urandom_range(99) < knob_bad_evict_pct) queue_evict(line, rmw);
  endfunction

  // The eviction owns its line from here until the lane takes it, as it would
  // in the hazard unit
  function automatic void queue_evict(int line, sf_rmw_t rmw);
    if (line_holder[line] == -1) line_holder[line] = EVICT_HOLDER;
    evict_pending[line] = 1'b1;
    evict_queue.push_back(rmw);
  endfunction

  // Port drivers and the cycle loop
  bit lane_ready_prev;
  bit relk_fire;
  bit vic_fire;

  // A lookup again or victim read taken by the pipe waits a cycle or more in
  // its input register and is ordered in its bank when it leaves it, which
  // is a cycle in which the pipe's ready is high again
  bit relk_held_valid;
  sf_lookup_t relk_held;
  bit vic_held_valid;
  sf_victim_t vic_held;
  bit vic_pushed;
  bit wr_fire;
  bit inj_fire;

  int hold_set;

  function automatic bit injecting_into(line_addr_t line);
    return hold_set >= 0 && set_of_line(line) == hold_set;
  endfunction

  task automatic drive_cycle();
    // Outputs of this cycle
    for (int b = 0; b < SF_BANKS; b++) begin
      if (wake[b]) wake_cycle[b] = cycle;
    end
    check_wakes();
    if (lk_rsp_valid) take_result();
    if (vic_rsp_valid) take_victim_answer();
    if (retire && !err_valid) fail("retire pulse without its error event");
    if (err_valid) begin
      seen_errors.push_back(err);
      seen_retire.push_back(retire);
      if (trace) begin
        $display("%0d: error event class %0d set %0d way %0d line %h agent %0d", cycle, err.class_,
                 err.set, err.way, err.line, err.agent);
      end
    end

    // Parked trackers wake on their bank
    for (int h = 0; h < NUM_TRACKERS; h++) begin
      if (state[h] == H_PARKED) begin
        int bank;
        bank = int'(line_bank(pool_line[home_line[h]]));
        if (wake_cycle[bank] > home_park_time[h]) begin
          start_lookup(h, home_line[h], home_alloc[h]);
        end
      end
    end

    // Timers
    for (int h = 0; h < NUM_HOME_IDS; h++) begin
      if (state[h] == H_HOLD && !hold_forever) begin
        if (home_timer[h] > 0) home_timer[h]--;
        else finish_hold(h);
      end else if (state[h] == H_REGIVE) begin
        if (home_timer[h] > 0) home_timer[h]--;
        else start_lookup(h, home_line[h], 1'b1);
      end else if (state[h] == H_DONE_ACK && !hold_forever) begin
        // The done-ack entry gives its record back once the ack is in
        if (home_timer[h] > 0) home_timer[h]--;
        else queue_write(h, 1'b0, home_line[h], home_way[h], '0, 1'b0);
      end else if (state[h] == H_RECALL) begin
        // The slot ends once its recall is done
        if (home_timer[h] > 0) begin
          home_timer[h]--;
        end else if (!slot_end_pending) begin
          slot_end_pending = 1'b1;
          line_holder[home_line[h]] = -1;
          state[h] = H_IDLE;
        end
      end
    end

    // New work
    if (traffic_on) begin
      if ($urandom_range(99) < knob_lookup_pct) begin
        int hid;
        int line;
        hid  = free_tracker();
        line = pick_line();
        if (hid >= 0 && line_holder[line] == -1) begin
          bit alloc;
          bit stash;
          line_holder[line] = hid;
          alloc = $urandom_range(99) < knob_alloc_pct;
          stash = 1'b0;
          if (!alloc && knob_stash_pct > 0) stash = $urandom_range(99) < knob_stash_pct;
          start_lookup(hid, line, alloc, stash);
        end
      end
      if ($urandom_range(99) < knob_evict_pct && evict_queue.size() < 2) pick_eviction();
    end

    // A write that adds or may clear a fault waits until no lookup of its set
    // is in flight, because such a lookup could read either side of it
    hold_set = -1;
    if (!wr_valid && wr_queue.size() > 0
        && !((inj_valid || (vic_valid || vic_held_valid) && vic_inject) && wr_queue[0].injected)) begin
      int set;
      bit set_busy;
      bit offer;
      set = set_of_line(wr_queue[0].entry.line);
      if (wr_queue[0].injected || sets[set].has_faults(sets[set].latest())) hold_set = set;
      set_busy = sets[set].pending.size() != 0;
      if (relk_valid && set_of_line(relk.line) == set) set_busy = 1'b1;
      if (vic_valid && set_of_line(vic.line) == set) set_busy = 1'b1;
      if (relk_held_valid && set_of_line(relk_held.line) == set) set_busy = 1'b1;
      if (vic_held_valid && set_of_line(vic_held.line) == set) set_busy = 1'b1;
      for (int h = SLOT_HID_BASE; h < DONE_ACK_HID_BASE; h++) begin
        if (victim_event[h] != null && set_of_line(victim_event[h].line) == set) set_busy = 1'b1;
      end
      offer = $urandom_range(99) >= knob_stall_pct;
      if (offer && (hold_set < 0 || !set_busy)) begin
        wr_valid = 1'b1;
        wr_item = wr_queue.pop_front();
        wr = wr_item.entry;
        // An eviction taken since the write was queued could read either side of it
        if (wr_item.injected && cycle - last_evict[set] <= 200) begin
          wr_item.injected  = 1'b0;
          wr_item.tag_fault = 0;
          wr_item.dir_fault = 0;
        end
      end
    end
    if (wr_valid) begin
      int set;
      set = set_of_line(wr.line);
      if (wr_item.injected || sets[set].has_faults(sets[set].latest())) hold_set = set;
    end

    // Lane: only in a cycle after lane_ready
    lane_lk_valid = 1'b0;
    lane_rmw_valid = 1'b0;
    lane_lk = '0;
    lane_rmw = '0;
    if (lane_ready_prev && $urandom_range(99) >= knob_stall_pct) begin
      if (evict_queue.size() > 0) begin
        lane_rmw_valid = 1'b1;
        lane_rmw = evict_queue.pop_front();
        accept_evict(lane_rmw, 0);
      end
      if (lane_queue.size() > 0 && !injecting_into(lane_queue[0].line)) begin
        lane_lk_valid = 1'b1;
        lane_lk = lane_queue.pop_front();
        accept_lookup(lane_lk, 1);
      end
    end

    // Relookup and write ports hold their payload until taken
    if (!relk_valid && relk_queue.size() > 0 && $urandom_range(
            99
        ) >= knob_stall_pct && !injecting_into(
            relk_queue[0].line
        )) begin
      relk_valid = 1'b1;
      relk = relk_queue.pop_front();
    end
    // Victim reads hold their payload until taken
    if (!vic_valid && !vic_held_valid && vic_queue.size() > 0 && !vic_hold
        && $urandom_range(99) >= knob_stall_pct
        && !injecting_into(vic_queue[0].line) && !evict_pending[pool_of_line(vic_queue[0].line)]) begin
      vic_valid = 1'b1;
      vic = vic_queue.pop_front();
      vic_inject = 1'b0;
    end

    // Slot ends, and a few more as extra wakes
    slot_end = slot_end_pending || cycle == slot_end_at || (traffic_on && $urandom_range(99) < 1)
        || wake_storm;
    slot_end_pending = 1'b0;
    if (slot_end) begin
      for (int b = 0; b < SF_BANKS; b++) wake_due[b] = 1'b1;
    end

    #1;
    lane_ready_prev = lane_ready;
    relk_fire = relk_valid && relk_ready;
    vic_fire = vic_valid && vic_ready;
    wr_fire = wr_valid && wr_ready;
    inj_fire = inj_valid && inj_ready;
    if (relk_held_valid && relk_ready) begin
      accept_lookup(relk_held, 2);
      relk_held_valid = 1'b0;
    end
    if (vic_held_valid && vic_ready) begin
      choose_victim_injection();
      accept_victim(vic_held);
      vic_held_valid = 1'b0;
      vic_pushed = 1'b1;
    end
    if (relk_fire) begin
      relk_held = relk;
      relk_held_valid = 1'b1;
    end
    if (vic_fire) begin
      vic_held = vic;
      vic_held_valid = 1'b1;
    end
    if (wr_fire) write_accepted(wr_item);
    if (inj_valid && !inj_fire && cycle > inj_deadline) fail("injection not applied");
  endtask

  // Sometimes the way invalidation carries an error, which then sits in a
  // way that its requester holds until the requester writes it. It is chosen
  // as the victim read leaves the pipe's input register, when no write can
  // still reach the bank ahead of the invalidation.
  function automatic void choose_victim_injection();
    if (inject_on && !inj_valid && !wr_valid && wr_queue.size() == 0 && $urandom_range(99) < 30)
        begin
      int set;
      bit match;
      sf_dir_t dir;
      Event probe;
      set = set_of_line(vic_held.line);
      probe = new();
      probe.way = int'(vic_held.way);
      probe.tag = line_tag(vic_held.line);
      sets[set].named_view(sets[set].latest(), probe, match, dir);
      // An eviction still to come could read the set either side of the
      // requester's release, and so see the error or not
      foreach (evict_queue[i]) begin
        if (set_of_line(evict_queue[i].line) == set) match = 1'b0;
      end
      if (match) begin
        vic_inject = 1'b1;
        // A double error in the field of an empty way would become a
        // shared-by-all entry of a line outside the pool, so it is left out
        vic_injection = random_injection(pool_index[set], int'(vic_held.way), set_retired[set],
                                         vic_tag_fault, vic_dir_fault, 1'b1);
        if (vic_tag_fault == 2) set_retired[set] = 1'b1;
      end
    end
  endfunction

  // Handshakes that completed at the clock edge
  task automatic after_edge();
    if (relk_fire) relk_valid = 1'b0;
    if (vic_fire) vic_valid = 1'b0;
    vic_fire = 1'b0;
    // The flip goes with the victim's invalidating write, so it is raised
    // once the victim read has left the input register for its bank
    if (vic_pushed && vic_inject) begin
      inj_valid = 1'b1;
      inj = vic_injection;
      inj_raised = cycle;
      inj_deadline = cycle + 300;
      vic_inject = 1'b0;
    end
    vic_pushed = 1'b0;
    if (wr_fire) begin
      wr_valid = 1'b0;
      if (wr_item.injected) begin
        // The write is the next one to reach its entry, so the flip goes with it
        inj_valid = 1'b1;
        inj = wr_item.injection;
        inj_raised = cycle;
        inj_deadline = cycle + 40;
      end
    end
    if (inj_fire) inj_valid = 1'b0;
    relk_fire = 1'b0;
    wr_fire   = 1'b0;
    inj_fire  = 1'b0;
  endtask

  function automatic void accept_lookup(sf_lookup_t lookup, int port);
    Lookup entry;
    int set;
    if (trace)
      $display("%0d: accept lookup hid %0d line %h port %0d", cycle, lookup.hid, lookup.line, port);
    entry = new();
    entry.hid = int'(lookup.hid);
    entry.line = lookup.line;
    entry.alloc = lookup.alloc;
    entry.stash = lookup.stash;
    entry.accept = cycle;
    entry.seq = cycle * 4 + longint'(port);
    if (outstanding[entry.hid] != null) fail("two lookups for one home id");
    outstanding[entry.hid] = entry;
    set = set_of_line(lookup.line);
    sets[set].pending.push_back(entry);
  endfunction

  // Victim read taken: ordered in its bank like an eviction
  function automatic void accept_victim(sf_victim_t read);
    Event e;
    int set;
    int slot;
    slot = int'(read.hid);
    set = set_of_line(read.line);
    e = new();
    e.kind = EV_VICTIM;
    e.time_ = cycle;
    e.seq = cycle * 4 + 3;
    e.line = read.line;
    e.tag = line_tag(read.line);
    e.way = int'(read.way);
    e.hid = slot;
    if (vic_inject) begin
      e.tag_fault = vic_tag_fault;
      e.dir_fault = vic_dir_fault;
      last_inject[set] = cycle;
      count_injections++;
    end
    if (trace) $display("%0d: accept victim read slot %0d line %h way %0d", cycle, slot, read.line,
                        read.way);
    if (victim_event[slot] != null) fail($sformatf("slot %0d has two victim reads open", slot));
    victim_event[slot] = e;
    sets[set].log.push_back(e);
    sets[set].fold();
    count_victim_reads++;
  endfunction

  // Victim answer: the way's field as the model had it just before the read.
  // The requester may write its way from here on.
  task automatic take_victim_answer();
    int slot;
    int set;
    int requester;
    bit match;
    sf_dir_t dir;
    Event e;
    slot = int'(vic_rsp.hid);
    if (trace) begin
      $display("%0d: victim answer slot %0d valid %b dir %h", cycle, slot, vic_rsp.valid,
               vic_rsp.dir);
    end
    if (slot < SLOT_HID_BASE || slot >= DONE_ACK_HID_BASE || victim_event[slot] == null) begin
      fail($sformatf("victim answer for home id %0d without a read", slot));
      return;
    end
    e = victim_event[slot];
    victim_event[slot] = null;
    set = set_of_line(e.line);
    sets[set].victim_expect(e, match, dir);
    if (vic_rsp.valid != match || (match && vic_rsp.dir != dir)) begin
      fail($sformatf("victim answer slot %0d line %h way %0d: valid %b dir %h, expected %b %h%s",
                     slot, e.line, e.way, vic_rsp.valid, vic_rsp.dir, match, dir,
                     describe(sets[set].latest())));
    end
    if (vic_rsp.valid) count_victim_hits++;
    requester = home_partner[slot];
    state[requester] = H_HOLD;
    home_timer[requester] = $urandom_range(knob_hold_max);
    home_hit[requester] = 1'b0;
    state[slot] = H_RECALL;
    home_timer[slot] = $urandom_range(knob_hold_max);
  endtask

  // A release or a slot end wakes its bank one cycle later. Any other wake
  // must follow an eviction of that bank.
  localparam int unsigned EVICT_WAKE_WINDOW = 100;

  function automatic void check_wakes();
    for (int b = 0; b < SF_BANKS; b++) begin
      if (wake_due[b] && !wake[b]) fail($sformatf("bank %0d: release or slot end did not wake", b));
      if (wake[b] && !wake_due[b] && cycle - last_bank_evict[b] > EVICT_WAKE_WINDOW) begin
        fail($sformatf("bank %0d: wake without a release, slot end or eviction", b));
      end
      wake_due[b] = 1'b0;
    end
  endfunction

  function automatic void accept_evict(sf_rmw_t rmw, int port);
    Event e;
    int   set;
    e = new();
    e.kind = EV_EVICT;
    e.time_ = cycle;
    e.seq = cycle * 4 + longint'(port);
    e.line = rmw.line;
    e.agent = rmw.agent;
    if (line_holder[pool_of_line(rmw.line)] == EVICT_HOLDER) line_holder[pool_of_line(rmw.line)] = -1;
    evict_pending[pool_of_line(rmw.line)] = 1'b0;
    set = set_of_line(rmw.line);
    last_bank_evict[set_bank(set)] = cycle;
    if (trace) $display("%0d: accept evict line %h agent %0d", cycle, rmw.line, rmw.agent);
    sets[set].log.push_back(e);
    sets[set].fold();
    last_evict[set] = cycle;
    count_evicts++;
  endfunction

  // Cycle driver. A task is inlined at every call, so the per-cycle code runs
  // in this one process and run_cycles only posts a cycle count.
  int cycles_left;

  initial begin
    forever begin
      wait (cycles_left > 0);
      @(posedge clk);
      cycle++;
      #1;
      after_edge();
      drive_cycle();
      cycles_left--;
    end
  end

  task automatic run_cycles(int cycles);
    cycles_left = cycles;
    wait (cycles_left == 0);
  endtask

  function automatic bit idle();
    for (int h = 0; h < NUM_HOME_IDS; h++) begin
      if (state[h] != H_IDLE) return 1'b0;
    end
    return lane_queue.size() == 0 && evict_queue.size() == 0 && relk_queue.size() == 0
        && wr_queue.size() == 0 && vic_queue.size() == 0 && !relk_valid && !wr_valid && !inj_valid
        && !vic_valid && !slot_end_pending && !relk_held_valid && !vic_held_valid;
  endfunction

  task automatic drain();
    int waited;
    traffic_on = 1'b0;
    waited = 0;
    while (!idle()) begin
      run_cycles(1);
      waited++;
      if (waited > 20000) $fatal(1, "drain did not finish");
    end
    run_cycles(40);
  endtask

  // Every pool line looked up once without alloc and checked against the model
  task automatic sweep_pool();
    for (int line = 0; line < POOL_LINES; line++) begin
      int hid;
      do begin
        hid = free_tracker();
        if (hid < 0) run_cycles(1);
      end while (hid < 0);
      line_holder[line] = hid;
      start_lookup(hid, line, 1'b0);
      run_cycles(1);
    end
    drain();
  endtask

  function automatic void check_errors();
    expected_error_t expected[$];
    foreach (sets[s]) begin
      sets[s].fold();
      foreach (sets[s].expected[i]) begin
        if (!sets[s].expected[i].optional) expected.push_back(sets[s].expected[i]);
      end
    end
    foreach (sets[s]) begin
      foreach (sets[s].expected[i]) begin
        if (sets[s].expected[i].optional) expected.push_back(sets[s].expected[i]);
      end
    end
    foreach (seen_errors[i]) begin
      bit found;
      found = 1'b0;
      foreach (expected[j]) begin
        if (expected[j].class_ == seen_errors[i].class_ && expected[j].set == seen_errors[i].set
            && expected[j].line == seen_errors[i].line && expected[j].retire == seen_retire[i]
            && (seen_errors[i].class_ == ERR_PROTOCOL ? expected[j].agent == seen_errors[i].agent :
                expected[j].way == seen_errors[i].way)) begin
          expected.delete(j);
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        fail($sformatf(
             "unexpected error event class %0d set %0d way %0d line %h agent %0d retire %b",
             seen_errors[i].class_,
             seen_errors[i].set,
             seen_errors[i].way,
             seen_errors[i].line,
             seen_errors[i].agent,
             seen_retire[i]
             ));
      end
    end
    foreach (expected[j]) begin
      if (expected[j].optional) continue;
      fail($sformatf(
           "missing error event class %0d set %0d way %0d line %h agent %0d",
           expected[j].class_,
           expected[j].set,
           expected[j].way,
           expected[j].line,
           expected[j].agent
           ));
    end
    $display("error events: %0d seen", seen_errors.size());
  endfunction

  // Reset and init sweep
  task automatic reset_dut();
    rst_n = 1'b0;
    lane_lk_valid = 1'b0;
    lane_rmw_valid = 1'b0;
    relk_valid = 1'b0;
    wr_valid = 1'b0;
    inj_valid = 1'b0;
    vic_valid = 1'b0;
    vic = '0;
    vic_fire = 1'b0;
    vic_inject = 1'b0;
    relk_held_valid = 1'b0;
    vic_held_valid = 1'b0;
    vic_pushed = 1'b0;
    slot_end = 1'b0;
    lane_lk = '0;
    lane_rmw = '0;
    relk = '0;
    wr = '0;
    inj = '0;
    lane_ready_prev = 1'b0;
    relk_fire = 1'b0;
    wr_fire = 1'b0;
    inj_fire = 1'b0;
    repeat (3) @(posedge clk);
    cycle += 3;
    #1;
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int cycles;
    cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      #1;
      cycles++;
      cycle++;
      if (!init_done && (lane_ready || relk_ready || wr_ready || vic_ready)) begin
        fail($sformatf(
             "ready before init done: lane %b relk %b wr %b init %b %b",
             lane_ready,
             relk_ready,
             wr_ready,
             init_done,
             u_dut.init_done
             ));
      end
      if (cycles > SF_BANK_SETS + 10) $fatal(1, "init sweep too long");
    end
    $display("init done after %0d cycles", cycles);
    if (cycles < SF_BANK_SETS) fail("init sweep too short");
  endtask

  function automatic void reset_model();
    for (int s = 0; s < POOL_SETS; s++) begin
      sets[s] = new(pool_index[s]);
    end
    for (int l = 0; l < POOL_LINES; l++) begin
      line_holder[l] = -1;
      evict_pending[l] = 1'b0;
    end
    for (int h = 0; h < NUM_HOME_IDS; h++) begin
      state[h] = H_IDLE;
      home_record[h] = 1'b0;
      outstanding[h] = null;
      victim_event[h] = null;
    end
    for (int b = 0; b < SF_BANKS; b++) begin
      wake_cycle[b] = -10;
      last_victim[b] = -1;
      wake_due[b] = 1'b0;
      last_bank_evict[b] = -1000;
    end
    vic_queue.delete();
    foreach (recent_writes[s]) recent_writes[s].delete();
    slot_end_pending = 1'b0;
    slot_end_at = -1;
    lane_queue.delete();
    evict_queue.delete();
    relk_queue.delete();
    wr_queue.delete();
    seen_errors.delete();
    seen_retire.delete();
    for (int s = 0; s < POOL_SETS; s++) begin
      last_evict[s]  = -1000;
      last_inject[s] = -1000;
      set_retired[s] = 1'b0;
    end
    relk_fire = 1'b0;
    wr_fire   = 1'b0;
    inj_fire  = 1'b0;
  endfunction

  // Relookup offered in the first cycle with init done
  task automatic first_access();
    int hid;
    hid = 1;
    line_holder[1] = hid;
    home_line[hid] = 1;
    home_alloc[hid] = 1'b1;
    state[hid] = H_WAIT;
    relk_valid = 1'b1;
    relk = '{hid: hid_t'(hid), line: pool_line[1], alloc: 1'b1, stash: 1'b0};
    #1;
    if (!relk_ready) fail("relookup refused in the first cycle after init");
    relk_fire = relk_valid && relk_ready;
    if (relk_fire) begin
      relk_held = relk;
      relk_held_valid = 1'b1;
    end
    while (state[hid] == H_WAIT) run_cycles(1);
    drain();
  endtask

  // First lookup after init: result two cycles after the lane presents it
  task automatic check_latency();
    int hid;
    hid = 0;
    line_holder[0] = hid;
    home_line[hid] = 0;
    home_alloc[hid] = 1'b1;
    state[hid] = H_WAIT;
    lane_queue.push_back('{hid: hid_t'(hid), line: pool_line[0], alloc: 1'b1, stash: 1'b0});
    while (!lane_ready_prev) run_cycles(1);
    while (state[hid] == H_WAIT) run_cycles(1);
    if (last_latency != 2) fail($sformatf("idle lookup latency %0d cycles", last_latency));
    drain();
  endtask

  task automatic wait_for(int hid, home_state_e target, int limit, string what);
    int waited;
    waited = 0;
    while (state[hid] != target) begin
      run_cycles(1);
      waited++;
      if (waited > limit) begin
        fail($sformatf("home id %0d: %s (state %s)", hid, what, state[hid].name()));
        return;
      end
    end
  endtask

  // Every way of a set reserved, then a miss parks. It must stay parked until
  // a way of its own bank is given back, and then look up again.
  task automatic park_and_wake(int set);
    int holders[$];
    int waiter;
    hold_forever = 1'b1;
    for (int w = 0; w < SF_WAYS; w++) begin
      int hid;
      hid = free_tracker();
      line_holder[set*POOL_TAGS+w] = hid;
      start_lookup(hid, set * POOL_TAGS + w, 1'b1);
      holders.push_back(hid);
      run_cycles(1);
    end
    foreach (holders[i]) wait_for(holders[i], H_HOLD, 200, "reserving lookup did not finish");
    waiter = free_tracker();
    line_holder[set*POOL_TAGS+SF_WAYS] = waiter;
    start_lookup(waiter, set * POOL_TAGS + SF_WAYS, 1'b1);
    wait_for(waiter, H_PARKED, 200, "miss in a full set did not park");
    run_cycles(30);
    if (state[waiter] != H_PARKED) fail("parked lookup looked up again without a wake");
    queue_write(holders[0], 1'b0, home_line[holders[0]], home_way[holders[0]], '0, 1'b0);
    wait_for(waiter, H_HOLD, 60, "parked lookup not woken by the release in its bank");
    hold_forever = 1'b0;
    drain();
  endtask

  // A lookup that is replayed for a fault, with a slot end at each offset from
  // its start, so that the wake falls on every cycle between read and result
  task automatic replay_wake_sweep();
    int saved_release;
    int saved_handoff;
    int saved_hold;
    saved_release = knob_release_pct;
    saved_handoff = knob_handoff_pct;
    saved_hold = knob_hold_max;
    knob_release_pct = 0;
    knob_handoff_pct = 0;
    knob_hold_max = 0;
    for (int offset = 0; offset < 8; offset++) begin
      int line;
      int writer;
      int reader;
      line = (offset % POOL_SETS) * POOL_TAGS + SF_WAYS + 1 + offset / POOL_SETS;
      writer = free_tracker();
      line_holder[line] = writer;
      force_inject = 1'b1;
      start_lookup(writer, line, 1'b1);
      while (state[writer] != H_IDLE || inj_valid || wr_queue.size() != 0) run_cycles(1);
      force_inject = 1'b0;
      run_cycles(4);
      reader = free_tracker();
      line_holder[line] = reader;
      start_lookup(reader, line, 1'b0);
      slot_end_at = cycle + 1 + offset;
      drain();
    end
    slot_end_at = -1;
    knob_release_pct = saved_release;
    knob_handoff_pct = saved_handoff;
    knob_hold_max = saved_hold;
  endtask

  // Lookups from the lane in every cycle with relookups queued in other banks
  task automatic lane_burst(int cycles);
    int saved_lookup;
    int saved_alloc;
    int saved_stall;
    int saved_evict;
    saved_lookup = knob_lookup_pct;
    saved_alloc = knob_alloc_pct;
    saved_stall = knob_stall_pct;
    saved_evict = knob_evict_pct;
    knob_lookup_pct = 100;
    knob_alloc_pct = 0;
    knob_stall_pct = 0;
    knob_evict_pct = 0;
    traffic_on = 1'b1;
    run_cycles(cycles);
    knob_lookup_pct = saved_lookup;
    knob_alloc_pct = saved_alloc;
    knob_stall_pct = saved_stall;
    knob_evict_pct = saved_evict;
    drain();
  endtask

  // Lookup through the lane, taken for a tracker's own line
  function automatic void lane_lookup(int hid, int line, bit alloc);
    line_holder[line] = hid;
    home_line[hid] = line;
    home_alloc[hid] = alloc;
    state[hid] = H_WAIT;
    lane_queue.push_back('{hid: hid_t'(hid), line: pool_line[line], alloc: alloc, stash: 1'b0});
  endfunction

  // Tracker A misses and reserves an invalid way. Its completion write and a
  // lane lookup for another line of the set are offered at every offset from
  // three cycles apart to the same cycle, so that the write is taken in the
  // cycle in which the lookup reads the set. The lookup must take another way
  // or park, and the model judges its result.
  task automatic race_completion_vs_lookup();
    int saved_stall;
    int met_before;
    int rounds;
    int next_tag[POOL_SETS];
    saved_stall = knob_stall_pct;
    knob_stall_pct = 0;
    hold_forever = 1'b1;
    met_before = count_write_meets_read;
    rounds = 0;
    foreach (next_tag[s]) next_tag[s] = 0;
    for (int offset = -3; offset <= 3; offset++) begin
      for (int pick = 0; pick < 2; pick++) begin
        int set;
        int first;
        int second;
        int writer;
        int reader;
        set = 1 + 2 * pick;
        first = set * POOL_TAGS + next_tag[set];
        second = first + 1;
        next_tag[set] += 2;
        writer = free_tracker();
        lane_lookup(writer, first, 1'b1);
        wait_for(writer, H_HOLD, 100, "first miss did not reserve a way");
        if (home_hit[writer] || !home_record[writer]) begin
          fail($sformatf("race_completion_vs_lookup: line %0d did not miss into a free way",
                         first));
          continue;
        end
        reader = free_tracker();
        if (offset < 0) begin
          lane_lookup(reader, second, 1'b1);
          run_cycles(-offset);
        end
        queue_write(writer, 1'b1, first, home_way[writer], random_dir('0, 1'b0), 1'b0);
        if (offset >= 0) begin
          run_cycles(offset);
          lane_lookup(reader, second, 1'b1);
        end
        wait_for(reader, H_HOLD, 100, "second lookup did not finish");
        if (state[reader] == H_HOLD) begin
          if (!home_hit[reader] && home_way[reader] == home_way[writer]) begin
            fail($sformatf("race_completion_vs_lookup: both lines in way %0d", home_way[writer]));
          end
          queue_write(reader, 1'b0, second, home_way[reader], '0, 1'b0);
        end
        while (state[writer] != H_IDLE || state[reader] != H_IDLE) run_cycles(1);
        rounds++;
      end
    end
    hold_forever = 1'b0;
    knob_stall_pct = saved_stall;
    drain();
    $display("race_completion_vs_lookup: %0d rounds, %0d lookups read their set %s", rounds,
             count_write_meets_read - met_before, "in the cycle of a completion write");
    if (count_write_meets_read == met_before) begin
      fail("race_completion_vs_lookup: no completion write taken in the cycle of a lookup read");
    end
  endtask

  // The model's lost wakeup after a refused claim. Every way of the set but
  // the victim's is held, and the victim line V has a single sharer. X misses
  // and is offered V, but V's tracker passed the hazard unit first, so X gives
  // the way back and later parks. V's sharer drops V before V's lookup, so V's
  // tracker misses into the emptied way and ends with a release and no write.
  // With nothing else in flight, that release must wake X, which then takes
  // the way.
  task automatic race_claim_fail_release();
    int set;
    int holders[$];
    int victim_line;
    int filler;
    int waiter;
    int victim_tracker;
    int victim_way;
    int victim_written;
    int saved_stall;
    dir_live_t live;
    sf_rmw_t rmw;
    set = POOL_SETS - 1;
    victim_line = set * POOL_TAGS;
    saved_stall = knob_stall_pct;
    knob_stall_pct = 0;

    // Fill the set, the victim with one sharer and no owner
    hold_forever = 1'b1;
    for (int w = 0; w < SF_WAYS; w++) begin
      filler = free_tracker();
      lane_lookup(filler, victim_line + w, 1'b1);
      wait_for(filler, H_HOLD, 100, "filling lookup did not finish");
      live = '0;
      live.kind = DIR_EXACT;
      if (w == 0) begin
        live.sharers[2] = 1'b1;
      end else begin
        live.owner_valid = 1'b1;
        live.owner = agent_t'(w % NUM_AGENTS);
      end
      if (w == 0) victim_written = home_way[filler];
      queue_write(filler, 1'b1, victim_line + w, home_way[filler], dir_encode(live), 1'b0);
      while (state[filler] != H_IDLE) run_cycles(1);
    end

    // Every other way held by a tracker that hit it
    for (int w = 1; w < SF_WAYS; w++) begin
      int hid;
      hid = free_tracker();
      lane_lookup(hid, victim_line + w, 1'b1);
      holders.push_back(hid);
      run_cycles(1);
    end
    foreach (holders[i]) wait_for(holders[i], H_HOLD, 200, "holding lookup did not finish");

    // X's lookup, then V's drop and V's own lookup one cycle later
    waiter = free_tracker();
    lane_lookup(waiter, victim_line + SF_WAYS, 1'b1);
    while (outstanding[waiter] == null) run_cycles(1);
    victim_tracker = free_tracker();
    rmw.line = pool_line[victim_line];
    rmw.flush = 1'b0;
    rmw.agent = agent_t'(2);
    evict_pending[victim_line] = 1'b1;
    evict_queue.push_back(rmw);
    lane_lookup(victim_tracker, victim_line, 1'b1);
    wait_for(waiter, H_REGIVE, 100, "X was not refused its victim");
    if (state[waiter] != H_REGIVE) begin
      hold_forever = 1'b0;
      knob_stall_pct = saved_stall;
      drain();
      return;
    end
    victim_way = home_way[waiter];
    if (victim_way != victim_written) begin
      fail($sformatf("race_claim_fail_release: X was offered way %0d, V is in way %0d",
                     victim_way, victim_written));
    end
    // X looks up again only after V's tracker holds the emptied way
    home_timer[waiter] = 60;
    wait_for(victim_tracker, H_HOLD, 100, "V's lookup did not finish");
    if (home_hit[victim_tracker] || !home_record[victim_tracker]
        || home_way[victim_tracker] != victim_way) begin
      fail($sformatf("race_claim_fail_release: V's tracker hit %b record %b way %0d, %s %0d",
                     home_hit[victim_tracker], home_record[victim_tracker],
                     home_way[victim_tracker], "expected a miss into way", victim_way));
    end
    wait_for(waiter, H_PARKED, 200, "X did not park");
    run_cycles(30);
    if (state[waiter] != H_PARKED) begin
      fail($sformatf("race_claim_fail_release: X left the park (%s) before V's tracker ended",
                     state[waiter].name()));
    end

    // No traffic but V's tracker giving its way back without a write
    queue_write(victim_tracker, 1'b0, victim_line, victim_way, '0, 1'b0);
    wait_for(waiter, H_HOLD, 60, "X was not woken by V's release");
    if (state[waiter] == H_HOLD && (home_hit[waiter] || home_way[waiter] != victim_way)) begin
      fail($sformatf("race_claim_fail_release: X took way %0d, expected the emptied way %0d",
                     home_way[waiter], victim_way));
    end
    $display("race_claim_fail_release: X refused victim way %0d, parked, then woken by V's release",
             victim_way);
    hold_forever = 1'b0;
    knob_stall_pct = saved_stall;
    drain();
  endtask

  // Random traffic with stash lookups on a reset pipeline: a clean run, one
  // hot set so that stashes find every way taken, then injected errors
  task automatic stash_traffic(bit long_run);
    reset_model();
    reset_dut();
    wait_init();
    knob_alloc_pct = 50;
    knob_stash_pct = 60;
    knob_hold_max  = 30;
    traffic_on     = 1'b1;
    run_cycles(long_run ? 30000 : 8000);
    drain();
    sweep_pool();

    hot_set = 3;
    knob_hold_max = 200;
    knob_lookup_pct = 100;
    traffic_on = 1'b1;
    run_cycles(long_run ? 10000 : 4000);
    hot_set = -1;
    knob_lookup_pct = 70;
    drain();
    sweep_pool();

    inject_on = 1'b1;
    knob_hold_max = 10;
    traffic_on = 1'b1;
    run_cycles(long_run ? 20000 : 8000);
    drain();
    inject_on = 1'b0;
    sweep_pool();
    check_errors();
    knob_alloc_pct = 85;
    knob_stash_pct = 0;
    knob_hold_max  = 30;
    $display("stash lookups %0d hits %0d free ways %0d none %0d with recover %0d",
             count_stash_lookups, count_stash_hits, count_stash_ways, count_stash_dropped,
             count_stash_recovers);
  endtask

  `include "tb_sf_errors.svh"
  `include "tb_sf_stash.svh"
  `include "tb_sf_room.svh"

  initial begin
    string test;
    failures = 0;
    cycle = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    trace = $test$plusargs("trace");
    sf_model_pkg::trace = trace;
    void'($urandom(seed));
    slice_id = slice_t'($urandom);
    sf_model_pkg::slice_id = slice_id;
    $display("tb_sf: test %s seed %0d, %0d ways, %0d banks", test, seed, SF_WAYS, SF_BANKS);

    for (int s = 0; s < POOL_SETS; s++) begin
      pool_index[s] = sf_index_t'((s == POOL_SETS - 1) ? SF_SETS - 1 : (s % 2) * 4 + s / 2);
      for (int t = 0; t < POOL_TAGS; t++) begin
        pool_line[s*POOL_TAGS+t] = make_line(pool_index[s], sf_tag_t'(t * 32'h9e37 + s * 7 + 1));
      end
    end

    knob_lookup_pct = 70;
    knob_evict_pct = 30;
    knob_bad_evict_pct = 5;
    knob_release_pct = 15;
    knob_stall_pct = 20;
    knob_hold_max = 30;
    knob_alloc_pct = 85;
    knob_stash_pct = 0;
    knob_handoff_pct = 40;
    knob_victim_evict_pct = 30;
    knob_lane_pct = 80;
    wake_storm = 1'b0;
    vic_hold = 1'b0;
    traffic_on = 1'b0;
    inject_on = 1'b0;
    force_inject = 1'b0;
    hold_forever = 1'b0;
    hot_set = -1;

    reset_model();
    reset_dut();
    wait_init();
    check_latency();

    // Directed cases on a clean filter
    park_and_wake(0);
    park_and_wake(2);
    replay_wake_sweep();
    lane_burst(2000);
    sweep_pool();

    // Random traffic without errors
    traffic_on = 1'b1;
    run_cycles(test == "long" ? 60000 : 15000);
    drain();
    sweep_pool();

    // One hot set, so that every way gets busy and lookups park
    hot_set = 1;
    traffic_on = 1'b1;
    knob_hold_max = 200;
    knob_lookup_pct = 100;
    run_cycles(test == "long" ? 20000 : 5000);
    hot_set = -1;
    knob_lookup_pct = 70;
    drain();
    sweep_pool();

    // Random traffic with injected errors
    inject_on = 1'b1;
    knob_hold_max = 10;
    traffic_on = 1'b1;
    run_cycles(test == "long" ? 30000 : 8000);
    drain();
    inject_on = 1'b0;
    sweep_pool();
    check_errors();

    // Reset in the middle of traffic, then a lookup in the first cycle after init
    traffic_on = 1'b1;
    knob_hold_max = 30;
    run_cycles(3000 + $urandom_range(500));
    reset_model();
    reset_dut();
    wait_init();
    first_access();
    traffic_on = 1'b1;
    run_cycles(test == "long" ? 20000 : 5000);
    drain();
    sweep_pool();
    check_errors();

    // Directed error cases on a freshly reset pipeline
    ErrorCases::errors_directed();

    // Pipeline model counterexamples. They run last and on a reset pipeline,
    // so the phases before them get the same stimulus as without them.
    reset_model();
    reset_dut();
    wait_init();
    race_completion_vs_lookup();
    race_claim_fail_release();
    sweep_pool();

    // Stash lookups, after everything above for the same reason
    StashCases::stash_directed();
    stash_traffic(test == "long");

    // Queue room with one hot set relooking, each case on a reset pipeline
    RoomCases::victim_read_under_relookups(0);
    RoomCases::victim_read_under_relookups(80);
    RoomCases::lane_ready_under_relookups();
    sweep_pool();

    $display("lookups %0d hits %0d victims %0d parks %0d reserved-way hits %0d wake_seen %0d",
             count_lookups, count_hits, count_victims, count_parks, count_reserved_hits,
             count_wake_seen);
    $display("evictions %0d writes %0d releases %0d injections %0d reads with faults %0d",
             count_evicts, count_writes, count_releases, count_injections, count_replays);
    $display("victim reads %0d with a copy %0d, hand-offs %0d done-ack releases %0d rotations %0d",
             count_victim_reads, count_victim_hits, count_handoffs, count_done_ack_releases,
             count_rotations);
    // The stimulus must have reached the cases it is for
    if (count_parks == 0) fail("no lookup parked");
    if (count_victims == 0) fail("no victim chosen");
    if (count_reserved_hits == 0) fail("no hit in a reserved way");
    if (count_replays == 0) fail("no read saw an injected error");
    if (count_wake_seen == 0) fail("no result reported a wake");
    if (count_victim_hits == 0) fail("no victim read found its line");
    if (count_victim_hits == count_victim_reads) fail("no victim read found its way emptied");
    if (count_done_ack_releases == 0) fail("no done-ack entry released its record");
    if (count_rotations == 0) fail("the victim pointer never wrapped");
    if (count_stash_hits == 0) fail("no stash lookup hit");
    if (count_stash_ways == 0) fail("no stash lookup took a free way");
    if (count_stash_dropped == 0) fail("no stash lookup found every way taken");
    if (count_stash_recovers == 0) fail("no stash lookup reported recover");
    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
