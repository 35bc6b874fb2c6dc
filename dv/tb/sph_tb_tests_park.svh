// Park and retry tests, included in sph_tb_tests.svh

// Requests as they reach the slice, with the park's fill at that moment
typedef struct {
  int     agent;
  int     txn;
  int     op;
  longint line;
  bit     resend;
  int     parked;
  int     kept;
  longint cycle;
} arrival_t;

arrival_t    park_arrivals[$];
bit          park_log_on = 1'b0;
longint      park_reads[$];
bit          park_read_seen[longint];
int unsigned resends_parked;
int unsigned resends_straight;
int unsigned io_answers_park_full;

// The I/O loop of park_io_bridge_loop runs in a process of its own
bit          io_loop_on;
bit          io_loop_running;
int unsigned io_loop_done;
int unsigned io_loop_failed;
bit          park_trace = $test$plusargs("PARK_TRACE");

always @(posedge clk) begin
`ifndef SPH_NETLIST
  if (rst_n && park_trace && (park_used != 0 || park_kept != 0)) begin
    $display("%0d park %0d parked, %0d kept, %0d trackers free and unclaimed, allocation %0d", cycle, park_used,
             park_kept, trackers_unclaimed, u_dut.u_ingress.alloc_valid_o);
  end
`endif
  if (rst_n && park_log_on) begin
    if (req_valid && !junk && req_flit.op != REQ_DROP) begin
      park_arrivals.push_back('{agent: int'(req_flit.src), txn: int'(req_flit.txn), op: int'(req_flit.op),
                                line: longint'(req_flit.line), resend: req_flit.resend, parked: int'(park_used),
                                kept: int'(park_kept), cycle: cycle});
      if (req_flit.resend && park_used != 0) resends_parked++;
      if (req_flit.resend && park_used == 0 && trackers_busy < sph_cfg_pkg::NUM_TRACKERS) resends_straight++;
    end

    // First memory read of each line, in order
    if (arvalid && arready && !park_read_seen.exists(longint'(araddr >> LINE_OFFSET_W))) begin
      park_read_seen[longint'(araddr >> LINE_OFFSET_W)] = 1'b1;
      park_reads.push_back(longint'(araddr >> LINE_OFFSET_W));
    end

    if (park_used + park_kept == PARK_SIZE &&
        ((io_bvalid && io_bready) || (io_rvalid && io_rready && io_rlast))) begin
      io_answers_park_full++;
    end
  end
end

// Ports whose agents stay idle in park_resend_unused_op, so that the test sends their flits
localparam int HAND_AGENTS = 3;

// Hot-set probe: request arrivals, the park's fill, the free trackers and the
// grants owed as lane R decides each link head, the decisions that ended in a
// retry, and the last cycle in which any port moved. Owed grants are retries
// less grants that left the ingress.
typedef struct {
  int     fill;
  int     fill_before;
  int     owed;
  int     free;
  int     arrivals;
  longint cycle;
} head_decision_t;

bit             hot_probe_on = 1'b0;
int unsigned    hot_arrivals;
int             hot_fill_before;
int             hot_owed;
head_decision_t hot_decisions[int];
head_decision_t hot_refusals[$];
int             hot_refused[int];
longint         ports_last_move = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (req_valid || snp_valid || rsp_in_valid || rsp_out_valid || dat_in_valid || dat_out_valid ||
        (arvalid && arready) || (rvalid && rready) || (awvalid && awready) || (wvalid && wready) ||
        (bvalid && bready)) begin
      ports_last_move = cycle;
    end
    if (hot_probe_on) begin
      int key;
      if (req_valid && !junk && req_flit.op != REQ_DROP) hot_arrivals++;
`ifndef SPH_NETLIST
      // Lane R decides the link head from registered state in the cycle it
      // pops it. A resend is never refused, so only new requests are kept.
      if (u_dut.u_ingress.u_lane_r.head_valid_i === 1'b1 && u_dut.u_ingress.u_lane_r.head_pop_o === 1'b1 &&
          !u_dut.u_ingress.u_lane_r.head_i.resend) begin
        key = u_monitor.request_key(int'(u_dut.u_ingress.u_lane_r.head_i.src),
                                    int'(u_dut.u_ingress.u_lane_r.head_i.txn));
        hot_decisions[key] = '{fill: int'(park_used + park_kept), fill_before: hot_fill_before, owed: hot_owed,
                               free: int'(trackers_unclaimed), arrivals: int'(hot_arrivals), cycle: cycle};
      end
      if (u_dut.u_ingress.ctl_valid_o === 1'b1 && u_dut.u_ingress.ctl_ready_i === 1'b1) begin
        if (u_dut.u_ingress.ctl_o.op == ROUT_RETRY) hot_owed++;
        if (u_dut.u_ingress.ctl_o.op == ROUT_RESEND) hot_owed--;
      end
`endif
      hot_fill_before = int'(park_used + park_kept);
      if (rsp_out_valid && rsp_out_flit.op == ROUT_RETRY) begin
        key = u_monitor.request_key(int'(rsp_out_flit.dst), int'(rsp_out_flit.txn));
        if (!hot_refused.exists(key)) hot_refused[key] = 0;
        hot_refused[key]++;
        if (hot_decisions.exists(key)) begin
          hot_refusals.push_back(hot_decisions[key]);
          hot_decisions.delete(key);
        end else begin
          hot_refusals.push_back('{fill: -1, fill_before: -1, owed: -1, free: -1, arrivals: -1, cycle: -1});
        end
      end
    end
  end
end

function automatic void hot_probe_start();
  hot_arrivals = 0;
  hot_fill_before = int'(park_used + park_kept);
  hot_owed = 0;
  hot_decisions.delete();
  hot_refusals.delete();
  hot_refused.delete();
  hot_probe_on = 1'b1;
endfunction

class ParkTests extends DataTests;

  static function int trackers();
    return int'(sph_cfg_pkg::NUM_TRACKERS);
  endfunction

  // Fixed fabric delay and memory latency, so that trackers free when a test expects
  static task park_setup(int delay, int unsigned latency);
    fabric_knobs_t fabric_knobs = fabric_default_knobs();
    mem_knobs_t mem_knobs = mem_default_knobs();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fabric_knobs.delay_min[c] = delay;
      fabric_knobs.delay_max[c] = delay;
    end
    fabric_knobs.rsp_credit_limit = 31;
    u_fabric.configure(fabric_knobs);
    mem_knobs.fixed = 1'b1;
    mem_knobs.fixed_latency = latency;
    u_mem.configure(mem_knobs);
    park_arrivals.delete();
    park_reads.delete();
    park_read_seen.delete();
    resends_parked = 0;
    resends_straight = 0;
    io_answers_park_full = 0;
    park_log_on = 1'b1;
  endtask

  static task wait_park(int used, int timeout = 4000);
    int waited = 0;
    while (park_used < used) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        $fatal(1, "%s: park holds %0d requests after %0d cycles, expected %0d", test_name, park_used, waited, used);
      end
    end
  endtask

  static task wait_retries(int count, int timeout = 4000);
    int waited = 0;
    while (u_monitor.retries_seen < count) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        $fatal(1, "%s: %0d retries after %0d cycles, expected %0d", test_name, u_monitor.retries_seen, waited, count);
      end
    end
  endtask

  // Agents that take part in directed load. The last one stays idle, so that a
  // test can send flits of its own through that port.
  static function int loader(int index);
    return index % (NUM_PORTS - 1);
  endfunction

  // Every tracker busy with a cold fetch-shared whose memory data comes back
  // hold + spacing * k cycles late
  static task fill_trackers(int region, int unsigned hold, int unsigned spacing = 0);
    int waited = 0;
    for (int k = 0; k < trackers(); k++) begin
      u_mem.slow_line(line_of(region, k), hold + spacing * k);
      command(loader(k), CMD_START_LOAD, line_of(region, k));
    end
    while (trackers_busy < trackers()) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "%s: %0d trackers busy after %0d cycles", test_name, trackers_busy, waited);
    end
  endtask

  // Cold fetches from the loaders, every third one a fetch-owned
  static task send_fetches(int region, int first, int count);
    for (int k = first; k < first + count; k++) begin
      command(loader(k), k % 3 == 2 ? CMD_START_STORE : CMD_START_LOAD, line_of(region, k));
    end
  endtask

  static function bit in_region(longint line, int region);
    return line >= line_of(region, 0) && line < line_of(region + 1, 0);
  endfunction

  // Tests

  // Every tracker busy, then requests park and must take trackers in arrival
  // order, the later arrivals behind them, and no tracker may stand idle
  static task test_park_arrival_order();
    int parked = int'(PARK_SIZE) - 4;
    int later = 8;
    longint expected[$];
    int reads_from;
    park_setup(2, 20);
    fill_trackers(80, 300);
    send_fetches(81, 0, parked);
    wait_park(parked);
    check(u_monitor.retries_seen == 0, "a request was refused while the park had room");
    check(park_reads.size() == trackers(), $sformatf("%0d memory reads while only the trackers' lines may be read",
                                                    park_reads.size()));

    // The trackers free one a cycle. New requests that arrive meanwhile join the park's tail.
    park_idle_longest = 0;
    park_idle_check = 1'b1;
    while (trackers_busy == trackers()) @(posedge clk);
    send_fetches(82, 0, later);
    wait_all_idle();
    park_idle_check = 1'b0;

    foreach (park_arrivals[i]) begin
      if (in_region(park_arrivals[i].line, 81) || in_region(park_arrivals[i].line, 82)) begin
        expected.push_back(park_arrivals[i].line);
      end
    end
    reads_from = trackers();
    check(park_reads.size() == reads_from + expected.size(),
          $sformatf("%0d memory reads, expected %0d", park_reads.size(), reads_from + expected.size()));
    foreach (expected[i]) begin
      check(park_reads[reads_from+i] == expected[i],
            $sformatf("memory read %0d is of line 0x%0h, the request that arrived %0d-th was for 0x%0h", i,
                      park_reads[reads_from+i], i, expected[i]));
    end
    $display("%s: %0d requests parked, %0d more arrived during the drain, at most %0d cycles in a row without an allocation while a tracker was free and requests parked",
             test_name, parked, later, park_idle_longest);
    check(park_idle_longest <= 2, $sformatf("no tracker taken for %0d cycles while one was free and requests parked",
                                            park_idle_longest));
    check(u_monitor.retries_seen == 0, "a request was refused");
  endtask

  // A drop and a flush of lines whose requests are parked act as for idle lines
  static task test_park_evict_parked_line();
    longint flushed = line_of(83, 1);
    longint dropped = line_of(83, 2);
    int owner = 0;
    int requester = 1;
    int dropper = 2;
    int sharer = 3;
    int parked_before;
    park_setup(2, 20);
    agent_op(owner, CMD_STORE, flushed);
    agent_op(dropper, CMD_LOAD, dropped);
    agent_op(sharer, CMD_LOAD, dropped);
    wait_quiet();
    clear_snoop_log();

    fill_trackers(80, 300);
    command(requester, CMD_START_LOAD, flushed);
    command(requester, CMD_START_STORE, dropped);
    wait_park(2);
    parked_before = park_used;
    agent_op(owner, CMD_EVICT, flushed);
    agent_op(dropper, CMD_EVICT, dropped);
    check(park_used == parked_before && trackers_busy == trackers(),
          "the evictions were not acknowledged while the requests for their lines were parked");

    wait_all_idle();
    expect_state(requester, flushed, ST_E);
    expect_state(requester, dropped, ST_M);
    expect_state(sharer, dropped, ST_I);
    check(snoops_on_line(flushed) == 0, "the flushed line was snooped after its only owner had flushed it");
    check(snoops_on_line(dropped) == 1 && snoops_on(dropped, SNP_KILL, sharer) == 1,
          "only the sharer that kept its copy is killed");
    check(u_monitor.retries_seen == 0, "a request was refused");
  endtask

  // Atomics on one line park behind busy trackers and run in arrival order
  static task test_park_atomic();
    longint line = line_of(84, 1);
    int owner = 0;
    int count = NUM_PORTS > 5 ? 4 : NUM_PORTS - 2;
    longint version;
    longint unsigned earlier;
    int order[$];
    park_setup(2, 20);
    io_setup();
    agent_op(owner, CMD_STORE, line);
    get_version(owner, line, version);
    earlier = operand_value(model_line(line, version), 6, 1'b1);

    fill_trackers(80, 300);
    for (int a = 1; a <= count; a++) begin
      command_t entry;
      entry.op = CMD_ATOMIC;
      entry.line = line;
      entry.args = make_args(ATOMIC_ADD, 1'b1, 6, 1);
      commands[a].push_back(entry);
    end
    wait_park(count);
    for (int a = 1; a <= count; a++) wait_agent(a);

    foreach (park_arrivals[i]) begin
      if (park_arrivals[i].line == line && park_arrivals[i].op == int'(REQ_ATOMIC)) order.push_back(park_arrivals[i].agent);
    end
    check(order.size() == count, $sformatf("%0d atomics arrived, expected %0d", order.size(), count));
    foreach (order[k]) begin
      check(agent_atomic_old[order[k]] == earlier + longint'(k),
            $sformatf("atomic %0d in arrival order (agent %0d) saw 0x%0h, expected 0x%0h", k, order[k],
                      agent_atomic_old[order[k]], earlier + longint'(k)));
    end
    check(snoops_on(line, SNP_RECALL, owner) == 1, "the owner is recalled once");
    expect_uncached(line);
    check(current_field(line, 6, 1'b1) == earlier + longint'(count), "sum after the parked adds");
    check(u_monitor.retries_seen == 0, "a request was refused");
  endtask

  // Reset with the park full and grants owed, and in a second round with
  // entries kept for grants that are held in the fabric
  static task test_park_reset_grants_owed();
    int extra = 8;
    for (int round = 0; round < 2; round++) begin
      int base = 100 + 10 * round;
      int retries_before = u_monitor.retries_seen;
      int grants_before = u_monitor.grants_seen;
      park_setup(4, 20);
      fill_trackers(base, round == 0 ? 3000 : 400);
      send_fetches(base + 1, 0, int'(PARK_SIZE));
      wait_park(int'(PARK_SIZE));
      if (round == 1) u_fabric.hold_op(CH_RSP_OUT, int'(ROUT_RESEND));
      send_fetches(base + 2, 0, extra);
      wait_retries(retries_before + extra);
      if (round == 1) begin
        int waited = 0;
        while (park_kept < extra) begin
          @(posedge clk);
          waited++;
          if (waited > 4000) $fatal(1, "%s: %0d entries kept after %0d cycles", test_name, park_kept, waited);
        end
      end
      $display("%s: reset with %0d requests parked, %0d entries kept and %0d grants sent of %0d owed", test_name,
               park_used, park_kept, u_monitor.grants_seen - grants_before, u_monitor.retries_seen - retries_before);
      check(park_used > 0, "no request parked at the reset");

      reset_all(4 + 3 * round, 1'b1);
      check(park_used == 0 && park_kept == 0,
            $sformatf("park holds %0d requests and keeps %0d entries after reset", park_used, park_kept));
      u_fabric.clear_hooks();
      traffic_off();

      // First access after link-up, then no stale grant may follow
      command(round, CMD_LOAD, line_of(base + 3, 1));
      wait_link_up();
      wait_agent(round);
      expect_held(round, line_of(base + 3, 1));
      retries_before = u_monitor.retries_seen;
      grants_before = u_monitor.grants_seen;
      repeat (200) @(posedge clk);
      check(u_monitor.grants_seen == grants_before && u_monitor.retries_seen == retries_before,
            "a retry or grant left after the reset");
    end

    // The park and its grants work again
    begin
      int retries_before = u_monitor.retries_seen;
      park_setup(4, 20);
      fill_trackers(130, 200);
      send_fetches(131, 0, int'(PARK_SIZE) + extra);
      wait_all_idle();
      check(u_monitor.retries_seen > retries_before, "no request was refused in the last round");
    end
  endtask

  // The I/O bridge is served with the trackers and the park full and grants
  // owed, and it leaves no entry kept behind it
  static task test_park_io_bridge_loop();
    int cycles = plusarg_int("CYCLES", NUM_PORTS > 8 ? 3000 : 4000);
    park_setup(4, 200);
    io_setup();
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(140 + a, 4096);
      knobs[a].max_outstanding = (trackers() + int'(PARK_SIZE)) / NUM_PORTS + 4;
      knobs[a].pct_load = 70;
      knobs[a].pct_store = 30;
      knobs[a].pct_evict = 0;
      knobs[a].think_max = 0;
      knobs[a].capacity = 64;
      command(a, CMD_CONFIGURE);
    end
    io_loop_on = 1'b1;
    io_loop_running = 1'b1;
    io_loop_done = 0;
    io_loop_failed = 0;
    fork
      begin
        while (io_loop_on) begin
          int handle = u_io.post_random(line_of(139, io_loop_done % 8), io_loop_done % 4, 50, 0);
          u_io.wait_done(handle, 20000);
          if (!u_io.accesses.exists(handle) || !u_io.accesses[handle].done) io_loop_failed++;
          else if (u_io.accesses[handle].resp != 2'b00) io_loop_failed++;
          io_loop_done++;
        end
        io_loop_running = 1'b0;
      end
    join_none
    repeat (cycles) @(posedge clk);
    io_loop_on = 1'b0;
    while (io_loop_running) @(posedge clk);
    traffic_off();
    wait_all_idle();
    u_io.wait_idle();
    $display("%s: %0d I/O accesses done, %0d I/O answers while the park was full, %0d retries, %0d grants", test_name,
             io_loop_done, io_answers_park_full, u_monitor.retries_seen, u_monitor.grants_seen);
    check(io_loop_failed == 0, $sformatf("%0d I/O accesses not answered OKAY", io_loop_failed));
    check(u_monitor.retries_seen > 0, "the park never filled");
    check(io_answers_park_full > 0, "no I/O access was served while the park was full");
    check(io_loop_done >= 8, "too few I/O accesses to mean anything");
  endtask

  // More refused requests than park entries, so that grants are still owed when
  // the park has drained and resends go straight to free trackers
  static task test_park_grant_after_drain();
    int extra = int'(PARK_SIZE) + 4;
    int hold = 2 * (trackers() + int'(PARK_SIZE) + extra) + 200;
    park_setup(4, 20);
    fill_trackers(80, hold);
    send_fetches(81, 0, int'(PARK_SIZE));
    wait_park(int'(PARK_SIZE));

    // Grants reach their agents late, once the park has drained and trackers are free
    u_fabric.delay_op(CH_RSP_OUT, int'(ROUT_RESEND), 400);
    send_fetches(82, 0, extra);
    wait_retries(extra, hold);
    check(trackers_busy == trackers(), "a tracker freed before every extra request had been refused");
    wait_all_idle();
    u_fabric.clear_hooks();
    $display("%s: %0d retries, %0d grants, %0d resends went straight to a tracker and %0d parked", test_name,
             u_monitor.retries_seen, u_monitor.grants_seen, resends_straight, resends_parked);
    check(u_monitor.retries_seen == extra, $sformatf("%0d retries, expected %0d", u_monitor.retries_seen, extra));
    check(resends_straight > 0, "no resend went straight to a tracker");
  endtask

  // Requests arrive one at a time at the park's edge, so that a request is
  // written as the only parked one is read ahead or leaves. Memory is slow
  // enough that trackers free more slowly than this loop can send.
  static task test_park_one_entry_read_ahead();
    int cycles = plusarg_int("CYCLES", NUM_PORTS > 8 ? 2500 : 4000);
    int sent = 0;
    int base;
    int edge_arrivals = 0;
    int empty_arrivals = 0;
    park_setup(1, NUM_PORTS > 8 ? 300 : 100);
    base = u_monitor.requests_seen;
    for (int c = 0; c < cycles; c++) begin
      int in_flight = sent - (u_monitor.requests_seen - base);
      if (int'(park_used) + in_flight < 2) begin
        command(loader(sent), sent % 4 == 3 ? CMD_START_STORE : CMD_START_LOAD, line_of(86, sent));
        sent++;
      end
      @(posedge clk);
    end
    wait_all_idle();
    foreach (park_arrivals[i]) begin
      if (park_arrivals[i].parked == 1) edge_arrivals++;
      if (park_arrivals[i].parked == 0) empty_arrivals++;
    end
    $display("%s: %0d requests, %0d arrived with one request parked and %0d with none", test_name, sent,
             edge_arrivals, empty_arrivals);
    check(edge_arrivals >= 20, "too few requests arrived with exactly one request parked");
    check(u_monitor.retries_seen == 0, "a request was refused");
  endtask

  // Refused requests resend while requests are still parked, so the resends
  // park in their kept entries. A resend without a grant parks as well, as a
  // new request, and is logged.
  static task test_park_resend_parks();
    int extra = 8;
    longint stray_line = line_of(87, 1);
    int key;
    packet_t fill;
    bit bad;
    longint unsigned version;
    int waited = 0;
    park_setup(4, 20);
    fill_trackers(80, 300, 6);
    send_fetches(81, 0, int'(PARK_SIZE));
    wait_park(int'(PARK_SIZE));
    send_fetches(82, 0, extra);
    wait_retries(extra);

    // Wait until every grant is out and the park has room with requests still
    // parked. An entry that frees while a grant is owed is kept at once.
    while (!(u_monitor.grants_seen == u_monitor.retries_seen && park_used + park_kept < PARK_SIZE &&
             park_used > 2)) begin
      @(posedge clk);
      waited++;
      if (waited > 6000) $fatal(1, "%s: no room in the park while requests were parked", test_name);
    end
    expect_log_empty("before the resend without a grant");
    key = u_monitor.request_key(PHANTOM, 230);
    u_monitor.requests[key] = '{agent: PHANTOM, op: int'(REQ_FETCH_SHARED), line: stray_line,
                                first_arrival: u_monitor.cycle, last_arrival: u_monitor.cycle, retries: 1,
                                completed: 1'b0, completion: 0, hid: -1, served_before: 0};
    u_fabric.hold(CH_DAT_OUT, PHANTOM);
    send_request_flit(PHANTOM, int'(REQ_FETCH_SHARED), 230, 1'b1, stray_line);
    swallow(CH_DAT_OUT, PHANTOM, stray_line, int'(DOUT_FILL), fill, "fill of the resend without a grant");
    u_fabric.release_hold(CH_DAT_OUT, PHANTOM);
    version = sph_tb_agent_pkg::pattern_decode(stray_line, fill.dat_out[0].data, fill.dat_out[1].data, bad);
    check(!bad, "the resend without a grant got a bad fill");
    sph_model_check_data(PHANTOM, stray_line, longint'(version));
    sph_model_set_state(PHANTOM, stray_line, int'(fill.dat_out[0].state));
    send_response_flit(PHANTOM, RIN_DONE_ACK, int'(fill.dat_out[0].hid), ST_I);
    expect_protocol_record("resend without a grant", PHANTOM, stray_line);

    wait_all_idle();
    foreach (park_arrivals[i]) begin
      if (park_arrivals[i].line == stray_line) begin
        check(park_arrivals[i].parked > 0, "the resend without a grant found the park empty");
      end
    end
    $display("%s: %0d retries, %0d resends parked, %0d went straight to a tracker", test_name, u_monitor.retries_seen,
             resends_parked, resends_straight);
    foreach (park_arrivals[i]) begin
      if (park_arrivals[i].line == stray_line) begin
        $display("%s: the resend without a grant arrived at cycle %0d with %0d parked and %0d kept", test_name,
                 park_arrivals[i].cycle, park_arrivals[i].parked, park_arrivals[i].kept);
      end
    end
    check(u_monitor.retries_seen == extra, $sformatf("%0d retries, expected %0d", u_monitor.retries_seen, extra));
    check(resends_parked > 0, "no resend parked");
    wait_link_quiet();
    phantom_drop(stray_line, 231);
    sph_model_set_state(PHANTOM, stray_line, int'(ST_I));
    expect_log_empty("at the end");
  endtask

  // A resend without a grant that finds the park full is refused as a new
  // request would be, is logged, and is served after its own retry and grant
  static task test_park_stray_resend_refused();
    longint stray_line = line_of(88, 1);
    int key;
    int txn = 232;
    int waited = 0;
    int found;
    packet_t packet;
    packet_t fill;
    state_e fill_state;
    bit bad;
    longint unsigned version;
    park_setup(4, 20);
    fill_trackers(80, 400);
    send_fetches(81, 0, int'(PARK_SIZE));
    wait_park(int'(PARK_SIZE));
    check(park_used + park_kept == PARK_SIZE, "the park is not full before the stray resend");
    expect_log_empty("before the resend without a grant");

    // The monitor takes a resend only after a retry, so the stray one is
    // entered as retried and set back once it has arrived
    key = u_monitor.request_key(PHANTOM, txn);
    u_monitor.requests[key] = '{agent: PHANTOM, op: int'(REQ_FETCH_SHARED), line: stray_line,
                                first_arrival: -1, last_arrival: -1, retries: 1,
                                completed: 1'b0, completion: 0, hid: -1, served_before: 0};
    u_fabric.hold(CH_RSP_OUT, PHANTOM);
    u_fabric.hold(CH_DAT_OUT, PHANTOM);
    send_request_flit(PHANTOM, int'(REQ_FETCH_SHARED), txn, 1'b1, stray_line);
    while (u_monitor.requests[key].last_arrival < 0) begin
      @(posedge clk);
      waited++;
      if (waited > 200) $fatal(1, "%s: the resend without a grant did not arrive", test_name);
    end
    u_monitor.requests[key].retries = 0;
    u_monitor.requests[key].first_arrival = u_monitor.requests[key].last_arrival;
    swallow(CH_RSP_OUT, PHANTOM, stray_line, int'(ROUT_RETRY), packet, "retry of the resend without a grant");
    check(u_monitor.retries_seen == 1, $sformatf("%0d retries, only the resend without a grant may be refused",
                                                u_monitor.retries_seen));
    expect_protocol_record("resend without a grant", PHANTOM, stray_line);

    // Its grant, then a proper resend
    waited = 0;
    found = -1;
    while (found < 0) begin
      foreach (u_fabric.pool[CH_RSP_OUT][i]) begin
        if (found < 0 && u_fabric.pool[CH_RSP_OUT][i].dst == PHANTOM &&
            u_fabric.pool[CH_RSP_OUT][i].op == int'(ROUT_RESEND)) begin
          found = i;
        end
      end
      if (found < 0) begin
        @(posedge clk);
        waited++;
        if (waited > 4000) $fatal(1, "%s: no resend grant for the refused stray resend", test_name);
      end
    end
    u_fabric.pool[CH_RSP_OUT].delete(found);
    u_fabric.release_hold(CH_RSP_OUT, PHANTOM);
    send_request_flit(PHANTOM, int'(REQ_FETCH_SHARED), txn, 1'b1, stray_line);
    swallow(CH_DAT_OUT, PHANTOM, stray_line, int'(DOUT_FILL), fill, "fill of the granted resend");
    u_fabric.release_hold(CH_DAT_OUT, PHANTOM);
    version = sph_tb_agent_pkg::pattern_decode(stray_line, fill.dat_out[0].data, fill.dat_out[1].data, bad);
    check(!bad, "the granted resend got a bad fill");
    sph_model_check_data(PHANTOM, stray_line, longint'(version));
    sph_model_set_state(PHANTOM, stray_line, int'(fill.dat_out[0].state));
    send_response_flit(PHANTOM, RIN_DONE_ACK, int'(fill.dat_out[0].hid), ST_I);

    wait_all_idle();
    fill_state = state_e'(fill.dat_out[0].state);
    $display("%s: %0d retries and %0d grants, the granted resend was filled in %s", test_name,
             u_monitor.retries_seen, u_monitor.grants_seen, fill_state.name());
    check(u_monitor.retries_seen == 1 && u_monitor.grants_seen == 1,
          $sformatf("%0d retries and %0d grants, expected one of each", u_monitor.retries_seen, u_monitor.grants_seen));
    wait_link_quiet();
    phantom_drop(stray_line, txn + 1);
    sph_model_set_state(PHANTOM, stray_line, int'(ST_I));
    expect_log_empty("at the end");
  endtask

  // Hand-made flits of the idle ports

  static function int hand_agent(int index);
    return NUM_PORTS - HAND_AGENTS + index;
  endfunction

  static function int busy_agent(int index);
    return index % (NUM_PORTS - HAND_AGENTS);
  endfunction

  static task take_grant(int agent_id, int timeout = 4000);
    int waited = 0;
    forever begin
      int found = -1;
      foreach (u_fabric.pool[CH_RSP_OUT][i]) begin
        if (found < 0 && u_fabric.pool[CH_RSP_OUT][i].dst == agent_id &&
            u_fabric.pool[CH_RSP_OUT][i].op == int'(ROUT_RESEND)) begin
          found = i;
        end
      end
      if (found >= 0) begin
        u_fabric.pool[CH_RSP_OUT].delete(found);
        return;
      end
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: no resend grant for agent %0d after %0d cycles", test_name, agent_id, waited);
    end
  endtask

  static task hand_fetch(int agent_id, longint line, int txn);
    packet_t fill;
    bit bad;
    longint unsigned version;
    send_request_flit(agent_id, int'(REQ_FETCH_SHARED), txn, 1'b0, line);
    swallow(CH_DAT_OUT, agent_id, line, int'(DOUT_FILL), fill, "fill of a hand-made request");
    version = sph_tb_agent_pkg::pattern_decode(line, fill.dat_out[0].data, fill.dat_out[1].data, bad);
    check(!bad, $sformatf("agent %0d got a bad fill of line 0x%0h", agent_id, line));
    sph_model_check_data(agent_id, line, longint'(version));
    sph_model_set_state(agent_id, line, int'(fill.dat_out[0].state));
    send_response_flit(agent_id, RIN_DONE_ACK, int'(fill.dat_out[0].hid), ST_I);
  endtask

  static task hand_drop(int agent_id, longint line, int txn);
    packet_t packet;
    send_request_flit(agent_id, int'(REQ_DROP), txn, 1'b0, line);
    swallow(CH_RSP_OUT, agent_id, line, int'(ROUT_DROP_ACK), packet, "drop-ack of a hand-made drop");
    sph_model_set_state(agent_id, line, int'(ST_I));
  endtask

  // Agents that hold a resend grant resend with an unused op code while
  // grants are owed to others. Each such resend must spend its grant, free
  // the entry kept for it (which then goes to an owed grant) and be logged
  // once. Trackers are held so that no entry frees in any other way meanwhile.
  static task test_park_resend_unused_op();
    int extra = HAND_AGENTS + 2;
    int unsigned early = 600;
    int unsigned late = 3000;
    int txn = 240;
    int waited;
    int level;
    int overflow;
    int grants_before;
    int slowed = 0;
    bit valid;
    bit logged[HAND_AGENTS];
    error_record_t record;
    packet_t packet;
    longint hand_line[HAND_AGENTS];
    park_setup(4, 20);
    expect_log_empty("before the test");
    for (int i = 0; i < HAND_AGENTS; i++) begin
      hand_line[i] = line_of(89, i);
      logged[i] = 1'b0;
      u_fabric.hold(CH_RSP_OUT, hand_agent(i));
      u_fabric.hold(CH_DAT_OUT, hand_agent(i));
    end

    // A few trackers free early. The rest, and the parked requests that take
    // the early ones, hold their trackers until long after the resends.
    for (int k = 0; k < trackers(); k++) begin
      u_mem.slow_line(line_of(90, k), k < HAND_AGENTS ? early + 10 * k : late + 4 * k);
      command(busy_agent(k), CMD_START_LOAD, line_of(90, k));
    end
    waited = 0;
    while (trackers_busy < trackers()) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "%s: %0d trackers busy after %0d cycles", test_name, trackers_busy, waited);
    end
    for (int k = 0; k < int'(PARK_SIZE); k++) begin
      command(busy_agent(k), k % 3 == 2 ? CMD_START_STORE : CMD_START_LOAD, line_of(91, k));
    end
    wait_park(int'(PARK_SIZE));
    check(u_monitor.retries_seen == 0 && trackers_busy == trackers(), "a tracker freed before the park was full");

    // The park's head takes the early trackers, so the first arrivals are slowed, with a few more to spare
    foreach (park_arrivals[i]) begin
      if (slowed < HAND_AGENTS + 4 && in_region(park_arrivals[i].line, 91)) begin
        u_mem.slow_line(park_arrivals[i].line, late);
        slowed++;
      end
    end

    // The hand agents are refused and get their grants as the early trackers free
    for (int i = 0; i < HAND_AGENTS; i++) begin
      send_request_flit(hand_agent(i), int'(REQ_FETCH_SHARED), txn, 1'b0, hand_line[i]);
    end
    for (int i = 0; i < HAND_AGENTS; i++) begin
      swallow(CH_RSP_OUT, hand_agent(i), hand_line[i], int'(ROUT_RETRY), packet, "retry of a hand-made request");
    end
    for (int i = 0; i < HAND_AGENTS; i++) take_grant(hand_agent(i), 2 * early);
    repeat (50) @(posedge clk);
    check(park_kept == HAND_AGENTS && park_used == PARK_SIZE - HAND_AGENTS && trackers_busy == trackers(),
          $sformatf("with the hand agents' grants out the park holds %0d requests and keeps %0d entries, %0d trackers busy",
                    park_used, park_kept, trackers_busy));

    // Further requests are refused, so grants are owed
    for (int k = 0; k < extra; k++) command(busy_agent(k), CMD_START_LOAD, line_of(92, k));
    wait_retries(HAND_AGENTS + extra);
    check(u_monitor.grants_seen == HAND_AGENTS, $sformatf("%0d grants while no entry was free", u_monitor.grants_seen));

    // Resends with the unused op codes 5 to 7
    grants_before = u_monitor.grants_seen;
    for (int i = 0; i < HAND_AGENTS; i++) begin
      int key = u_monitor.request_key(hand_agent(i), txn);
      send_request_flit(hand_agent(i), 5 + i % 3, txn, 1'b1, hand_line[i]);
      waited = 0;
      while (u_monitor.requests[key].last_arrival == u_monitor.requests[key].first_arrival) begin
        @(posedge clk);
        waited++;
        if (waited > 200) $fatal(1, "%s: the resend of agent %0d did not arrive", test_name, hand_agent(i));
      end
      u_monitor.requests.delete(key);
      repeat (20) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    $display("%s: after the resends with unused op codes the park holds %0d requests and keeps %0d entries, %0d of %0d grants out",
             test_name, park_used, park_kept, u_monitor.grants_seen, u_monitor.retries_seen);
    check(u_monitor.grants_seen == grants_before + HAND_AGENTS,
          $sformatf("%0d grants went out for the %0d entries the resends should free", u_monitor.grants_seen - grants_before,
                    HAND_AGENTS));
    check(park_kept == 0 && park_used == PARK_SIZE,
          $sformatf("park holds %0d requests and keeps %0d entries, expected %0d and none", park_used, park_kept,
                    PARK_SIZE));
    check(trackers_busy == trackers(), "a tracker freed during the resends");

    // One record each, as an unused op code of the hand agent and its line
    wait_log_level(HAND_AGENTS, "records of the resends with unused op codes");
    repeat (50) @(posedge clk);
    log_status(level, overflow);
    check(level == HAND_AGENTS && overflow == 0, $sformatf("log holds %0d records with %0d lost, expected %0d", level,
                                                           overflow, HAND_AGENTS));
    for (int r = 0; r < HAND_AGENTS; r++) begin
      int match = -1;
      log_head(valid, record);
      for (int i = 0; i < HAND_AGENTS; i++) begin
        if (!logged[i] && record.agent == hand_agent(i) && record.line == hand_line[i]) match = i;
      end
      check(valid && match >= 0 && record.error_class == 3 && record.way == 0 &&
                record.set == set_of_line(hand_line[match]),
            $sformatf("record %0d is %s, expected class 3 for a hand agent's resend", r, record_text(record)));
      logged[match] = 1'b1;
      log_pop();
    end
    expect_register("INT_STATUS", class_bit(3), class_bit(3));
    register_write("INT_STATUS", class_bit(3));

    // The park drains and every owed grant goes out
    wait_all_idle();
    $display("%s: %0d retries and %0d grants, %0d resends parked", test_name, u_monitor.retries_seen,
             u_monitor.grants_seen, resends_parked);
    check(u_monitor.retries_seen == HAND_AGENTS + extra && u_monitor.grants_seen == u_monitor.retries_seen,
          $sformatf("%0d retries and %0d grants, expected %0d of each", u_monitor.retries_seen, u_monitor.grants_seen,
                    HAND_AGENTS + extra));
    check(park_used == 0 && park_kept == 0,
          $sformatf("park holds %0d requests and keeps %0d entries after the drain", park_used, park_kept));

    // The hand agents' requests are served once when sent again as new ones
    for (int i = 0; i < HAND_AGENTS; i++) hand_fetch(hand_agent(i), hand_line[i], txn);
    wait_link_quiet();
    for (int i = 0; i < HAND_AGENTS; i++) hand_drop(hand_agent(i), hand_line[i], txn + 1);
    for (int i = 0; i < HAND_AGENTS; i++) begin
      u_fabric.release_hold(CH_RSP_OUT, hand_agent(i));
      u_fabric.release_hold(CH_DAT_OUT, hand_agent(i));
    end
    expect_log_empty("at the end");
  endtask

  // Fetch-shared of distinct lines of one set (tags first_tag and up), one a
  // cycle and from the agents in turn
  static task fetch_set_in_turn(int set, int first_tag, int count);
    for (int k = 0; k < count; k++) begin
      command(k % NUM_PORTS, CMD_START_LOAD, set_line(set, first_tag + k));
      @(posedge clk);
    end
  endtask

  static function int served_in_set(int set, int first_tag, int count);
    int served = 0;
    for (int k = 0; k < count; k++) served += int'(u_monitor.served_on(set_line(set, first_tag + k)) != 0);
    return served;
  endfunction

  // A slice that stops short of filling every fetch fails here with how far it got
  static task wait_set_served(int set, int first_tag, int count, int unsigned slot_snoops_before, int timeout);
    int waited = 0;
    while (served_in_set(set, first_tag, count) < count) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        $fatal(1, "%s: %0d of %0d fetches to set 0x%0h filled after %0d cycles, %0d slot snoops, no port moved since cycle %0d (now %0d)",
               test_name, served_in_set(set, first_tag, count), count, set, timeout,
               slot_snoops - slot_snoops_before, ports_last_move, cycle);
      end
    end
  endtask

  // NUM_TRACKERS + PARK_ENTRIES fetch-shared of distinct lines in one set, one
  // a cycle from the agents in turn. The lane waits while the set's bank has
  // no room, so the park may fill and refuse some of them. A request may be
  // refused only with the park full, and a refused one is resent once and
  // then served. The park itself may add no idle cycle beyond the two of the
  // registered free flags.
  static task test_park_hot_set_no_retry();
    int set = plusarg_int("SET", 'h321);
    int count = trackers() + int'(PARK_SIZE);
    int unsigned slot_snoops_before = slot_snoops;
    int refused_short = 0;
    int resent_wrong = 0;
    int served_wrong = 0;
    int resends[int];
    string first;

    park_setup(1, plusarg_int("MEMORY", 10));
    hot_probe_start();
    park_idle_longest = 0;
    park_lane_idle_longest = 0;
    park_idle_check = 1'b1;
    fetch_set_in_turn(set, 1, count);
    wait_set_served(set, 1, count, slot_snoops_before, plusarg_int("TIMEOUT", 40000));
    park_idle_check = 1'b0;
    wait_quiet();
    hot_probe_on = 1'b0;

    first = hot_refusals.size() == 0 ? "no retry" :
        $sformatf("first retry after %0d of %0d arrivals with %0d trackers free and %0d of %0d park entries used or kept",
                  hot_refusals[0].arrivals, count, hot_refusals[0].free, hot_refusals[0].fill, PARK_SIZE);
    $display("%s: %0d fetches to set 0x%0h, %s, %0d retries, %0d slot snoops", test_name, count, set, first,
             hot_refusals.size(), slot_snoops - slot_snoops_before);
    $display("%s: at most %0d cycles in a row without an allocation while a tracker was free and requests parked, %0d not counting those in which the lane waited",
             test_name, park_idle_longest, park_lane_idle_longest);

    // Each refused request resent once, and never refused again
    foreach (park_arrivals[i]) begin
      if (park_arrivals[i].resend) begin
        int key = u_monitor.request_key(park_arrivals[i].agent, park_arrivals[i].txn);
        if (!resends.exists(key)) resends[key] = 0;
        resends[key]++;
      end
    end
    foreach (hot_refused[key]) begin
      if (hot_refused[key] != 1 || !resends.exists(key) || resends[key] != 1) resent_wrong++;
    end
    foreach (resends[key]) begin
      if (!hot_refused.exists(key)) resent_wrong++;
    end
    check(resent_wrong == 0, $sformatf("%0d requests not refused once and resent once", resent_wrong));
    check(u_monitor.grants_seen == u_monitor.retries_seen && u_monitor.retries_seen == hot_refusals.size(),
          $sformatf("%0d retries and %0d grants, %0d retries in the probe", u_monitor.retries_seen,
                    u_monitor.grants_seen, hot_refusals.size()));

    // Every fetch served exactly once
    for (int k = 1; k <= count; k++) served_wrong += int'(u_monitor.served_on(set_line(set, k)) != 1);
    check(served_wrong == 0, $sformatf("%0d of %0d fetches not served exactly once", served_wrong, count));

    check(park_lane_idle_longest <= 2,
          $sformatf("no tracker taken for %0d cycles with room in every bank while one was free and requests parked",
                    park_lane_idle_longest));
    check(cached_in_set(set, count) == SET_WAYS,
          $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, count), SET_WAYS));
    check(slot_snoops_in_set(set, count) == count - SET_WAYS,
          $sformatf("%0d slot snoops for %0d victims", slot_snoops_in_set(set, count), count - SET_WAYS));
    drain_caches();

    // Refusals only with every park entry holding a request, kept, or going to
    // a grant that is owed (an entry that frees while a grant is owed goes to
    // the grant), checked last so that a failure here still shows the other
    // checks
    foreach (hot_refusals[i]) begin
      if (hot_refusals[i].fill < 0 || hot_refusals[i].fill + hot_refusals[i].owed < int'(PARK_SIZE)) begin
        $display("%s: request refused at cycle %0d with %0d of %0d park entries used or kept (%0d a cycle before), %0d grants owed, %0d trackers free",
                 test_name, hot_refusals[i].cycle, hot_refusals[i].fill, PARK_SIZE, hot_refusals[i].fill_before,
                 hot_refusals[i].owed, hot_refusals[i].free);
        refused_short++;
      end
    end
    check(refused_short == 0, $sformatf("%0d of %0d retries decided while a park entry was free and no grant owed", refused_short,
                                        hot_refusals.size()));
  endtask

endclass

`SPH_TB_TEST("park_arrival_order", ParkTests::test_park_arrival_order())
`SPH_TB_TEST("park_evict_parked_line", ParkTests::test_park_evict_parked_line())
`SPH_TB_TEST("park_atomic", ParkTests::test_park_atomic())
`SPH_TB_TEST("park_reset_grants_owed", ParkTests::test_park_reset_grants_owed())
`SPH_TB_TEST("park_io_bridge_loop", begin ParkTests::test_park_io_bridge_loop(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("park_grant_after_drain", ParkTests::test_park_grant_after_drain())
`SPH_TB_TEST("park_one_entry_read_ahead", ParkTests::test_park_one_entry_read_ahead())
`SPH_TB_TEST("park_resend_parks", ParkTests::test_park_resend_parks())
`SPH_TB_TEST("park_stray_resend_refused", ParkTests::test_park_stray_resend_refused())
`SPH_TB_TEST("park_resend_unused_op", ParkTests::test_park_resend_unused_op())
`SPH_TB_TEST("park_hot_set_no_retry", ParkTests::test_park_hot_set_no_retry())

// Victim read, requester's fill and completion write, and the slot's end, for
// the early-completion test below
int     victim_watch_set = -1;
longint victim_watch_line = -1;
int     victim_watch_agent = -1;
int     victim_requester;
int     victim_way;
int     victim_slot;
longint victim_answer_cycle;
longint victim_fill_cycle;
longint victim_write_cycle;
longint victim_end_cycle;

function automatic void victim_watch(int set, longint line, int agent_id);
  victim_watch_set = set;
  victim_watch_line = line;
  victim_watch_agent = agent_id;
  victim_requester = -1;
  victim_way = -1;
  victim_slot = -1;
  victim_answer_cycle = -1;
  victim_fill_cycle = -1;
  victim_write_cycle = -1;
  victim_end_cycle = -1;
endfunction

`ifndef SPH_NETLIST
always @(posedge clk) begin
  if (rst_n && victim_watch_set >= 0) begin
    if (u_dut.u_sf_pipe.lk_rsp_valid_o && u_dut.u_sf_pipe.lk_rsp_o.need_victim && victim_requester < 0 &&
        int'(u_dut.u_sf_pipe.lk_rsp_o.set) == victim_watch_set) begin
      victim_requester = int'(u_dut.u_sf_pipe.lk_rsp_o.hid);
      victim_way = int'(u_dut.u_sf_pipe.lk_rsp_o.way);
    end
    if (u_dut.u_sf_pipe.vic_valid_i && u_dut.u_sf_pipe.vic_ready_o && victim_requester >= 0 && victim_slot < 0 &&
        int'(line_index(u_dut.u_sf_pipe.vic_i.line)) == victim_watch_set &&
        int'(u_dut.u_sf_pipe.vic_i.way) == victim_way) begin
      victim_slot = int'(u_dut.u_sf_pipe.vic_i.hid);
    end
    if (u_dut.u_sf_pipe.vic_rsp_valid_o && victim_slot >= 0 && victim_answer_cycle < 0 &&
        int'(u_dut.u_sf_pipe.vic_rsp_o.hid) == victim_slot) begin
      victim_answer_cycle = cycle;
    end
    if (dat_out_valid && dat_out_flit.beat == 1'b0 && victim_fill_cycle < 0 &&
        longint'(dat_out_flit.line) == victim_watch_line && int'(dat_out_flit.dst) == victim_watch_agent) begin
      victim_fill_cycle = cycle;
    end
    if (u_dut.u_sf_pipe.wr_valid_i && u_dut.u_sf_pipe.wr_ready_o && u_dut.u_sf_pipe.wr_i.write &&
        victim_requester >= 0 && victim_write_cycle < 0 && int'(u_dut.u_sf_pipe.wr_i.hid) == victim_requester) begin
      victim_write_cycle = cycle;
    end
    if (u_dut.u_hazard.slot_release_valid_i && victim_slot >= 0 && victim_end_cycle < 0 &&
        int'(u_dut.u_hazard.slot_release_hid_i) == victim_slot) begin
      victim_end_cycle = cycle;
    end
  end
end
`endif

class ModelRaceTests extends ParkTests;

  // A miss that takes a dirty victim is served from a fast memory while the
  // owner's recall stays in the fabric. Its fill leaves before the slot's
  // victim read answers, and its completion write must still wait for that
  // answer, or the invalidating write would erase the new entry.
  static task test_race_victim_completion_early();
    int rounds = 0;
    int early = 0;
    for (int round = 0; round < 4; round++) begin
      int set = 'h5a3 + round;
      int requester = (SET_WAYS + round) % NUM_PORTS;
      int writer = (requester + 1) % NUM_PORTS;
      longint line = set_line(set, SET_WAYS + 1);
      int owner;
      int op;
      longint victim;
      longint version;

      steady_timing(1 + round % 2, 1 + round / 2);
      fill_set_dirty(set, round);
      wait_quiet();
      clear_snoop_log();

      hold_all(CH_SNP, 1'b1);
      victim_watch(set, line, requester);
      command(requester, CMD_START_LOAD, line);
      wait_slot_snoop(owner, victim, op, "recall of the victim");
      check(op == int'(SNP_RECALL), $sformatf("round %0d: dirty victim got %0d, not a recall", round, op));
      get_version(owner, victim, version);
      repeat (300) @(posedge clk);
      check(victim_end_cycle < 0, $sformatf("round %0d: the slot ended with its recall in the fabric", round));
      hold_all(CH_SNP, 1'b0);
      wait_quiet();

      $display("%s: round %0d tracker %0d way %0d slot %0d: fill at %0d, victim answer at %0d, %s %0d, %s %0d",
               test_name, round, victim_requester, victim_way, victim_slot, victim_fill_cycle,
               victim_answer_cycle, "completion write at", victim_write_cycle, "slot end at", victim_end_cycle);
      check(victim_requester >= 0 && hid_is_tracker(hid_t'(victim_requester)),
            $sformatf("round %0d: the miss took no victim", round));
      check(victim_answer_cycle >= 0 && victim_fill_cycle >= 0 && victim_write_cycle >= 0 && victim_end_cycle >= 0,
            $sformatf("round %0d: victim answer, fill, completion write or slot end not seen", round));
      if (victim_fill_cycle < victim_answer_cycle) early++;
      check(victim_write_cycle > victim_answer_cycle,
            $sformatf("round %0d: completion write at %0d, not after the victim answer at %0d", round,
                      victim_write_cycle, victim_answer_cycle));
      check(victim_end_cycle > victim_write_cycle,
            $sformatf("round %0d: the slot ended at %0d, before the completion write", round, victim_end_cycle));
      victim_watch_set = -1;

      // The entry written before the slot ended still lists the requester
      expect_state(requester, line, ST_E);
      expect_state(owner, victim, ST_I);
      expect_memory(victim, version);
      clear_snoop_log();
      agent_op(writer, CMD_STORE, line);
      wait_quiet();
      check(snoop_log.exists(line) && snoop_log[line].size() == 1 && snoop_log[line][0].op == SNP_FWD_OWNED &&
            snoop_log[line][0].dst == requester,
            $sformatf("round %0d: the store after the slot did not forward from agent %0d", round, requester));
      expect_state(requester, line, ST_I);
      expect_state(writer, line, ST_M);
      check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
            $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + 1), SET_WAYS));
      rounds++;
    end
    $display("%s: %0d of %0d fills left before their victim answer", test_name, early, rounds);
    check(early > 0, "no fill left before its victim answer");
    drain_caches();
  endtask

endclass

`SPH_TB_TEST("race_victim_completion_early", ModelRaceTests::test_race_victim_completion_early())
