// Top-level tests, included in sph_tb_top

string       test_name = "smoke";
int unsigned seed = 1;
int unsigned checks_done = 0;

localparam int SET_WAYS = sph_cfg_pkg::SF_WAYS;
localparam int DONE_ACKS = sph_cfg_pkg::NUM_DONE_ACKS;
localparam int SET_SHIFT = sph_cfg_pkg::SLICE_BITS;
localparam int TAG_SHIFT = SF_INDEX_W + sph_cfg_pkg::SLICE_BITS;

// Port counters for the throughput report
bit          port_probe_on = 1'b0;
longint      probe_cycles;
longint      request_flits;
longint      response_flits;
longint      read_beats;
longint      data_flits;
longint      read_idle_due;
longint      data_idle_waiting;
longint      request_credit_waits;
longint      write_slots_sum;
int          write_slots_peak;
int          write_slots_now;
int          request_of_tracker[int];
int          request_of_read[int];
bit          request_forwarded[int];
bit          fill_owed[int];

function automatic void start_port_probe();
  port_probe_on = 1'b1;
  probe_cycles = 0;
  request_flits = 0;
  response_flits = 0;
  read_beats = 0;
  data_flits = 0;
  read_idle_due = 0;
  data_idle_waiting = 0;
  request_credit_waits = 0;
  write_slots_sum = 0;
  write_slots_peak = 0;
endfunction

// A fill is owed once the memory data of a request's read is in, the request
// has no completion yet and no forward was sent for it. Reads whose data will
// be dropped, such as the speculative read of a forwarded request, owe nothing.
always @(posedge clk) begin
  if (!rst_n) begin
    request_of_tracker.delete();
    request_of_read.delete();
    request_forwarded.delete();
    fill_owed.delete();
    write_slots_now = 0;
  end else begin
    int key;
`ifndef SPH_NETLIST
    if (u_dut.u_ingress.alloc_valid_o === 1'b1) begin
      request_of_tracker[int'(u_dut.u_ingress.alloc_tracker_o)] =
          u_dut.u_ingress.alloc_req_o.op inside {HOP_IO_READ, HOP_IO_WRITE} ? -1 :
          int'(u_dut.u_ingress.alloc_req_o.agent) * 256 + int'(u_dut.u_ingress.alloc_req_o.txn);
    end
`endif
    if (arvalid && arready) begin
      request_of_read[int'(arid)] = request_of_tracker.exists(int'(arid)) ? request_of_tracker[int'(arid)] : -1;
    end
    if (snp_valid && snp_flit.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED}) begin
      key = int'(snp_flit.requester) * 256 + int'(snp_flit.requester_txn);
      request_forwarded[key] = 1'b1;
      if (fill_owed.exists(key)) fill_owed.delete(key);
    end
    if (rvalid && rready && rlast && request_of_read.exists(int'(rid))) begin
      key = request_of_read[int'(rid)];
      if (key >= 0 && !request_forwarded.exists(key) && u_monitor.requests.exists(key) &&
          !u_monitor.requests[key].completed) begin
        fill_owed[key] = 1'b1;
      end
    end
    if (fill_owed.num() != 0 || request_forwarded.num() != 0) begin
      int finished[$];
      foreach (fill_owed[k]) begin
        if (!u_monitor.requests.exists(k) || u_monitor.requests[k].completed) finished.push_back(k);
      end
      foreach (finished[i]) fill_owed.delete(finished[i]);
      finished.delete();
      foreach (request_forwarded[k]) begin
        if (!u_monitor.requests.exists(k) || u_monitor.requests[k].completed) finished.push_back(k);
      end
      foreach (finished[i]) request_forwarded.delete(finished[i]);
    end
    if (awvalid && awready) write_slots_now++;
    if (bvalid && bready) write_slots_now--;
    if (port_probe_on) begin
      probe_cycles++;
      request_flits += longint'(req_valid);
      response_flits += longint'(rsp_out_valid);
      read_beats += longint'(rvalid && rready);
      data_flits += longint'(dat_out_valid);
      if (!(rvalid && rready) && u_mem.read_due()) read_idle_due++;
      if (!dat_out_valid && fill_owed.num() != 0) data_idle_waiting++;
      write_slots_sum += longint'(write_slots_now);
      if (write_slots_now > write_slots_peak) write_slots_peak = write_slots_now;
    end
  end
end

// Request link cycles in which the fabric had a flit due but no credit. The
// fabric settles its send on the rising edge, so this is read on the falling one.
always @(negedge clk) begin
  if (rst_n && port_probe_on && !req_valid && u_fabric.req_credits == 0) begin
    foreach (u_fabric.pool[CH_REQ][i]) begin
      if (u_fabric.eligible(CH_REQ, i)) begin
        request_credit_waits++;
        break;
      end
    end
  end
end

// Retries of the hammered line
longint      hammer_line = -1;
int unsigned hammer_line_retries = 0;
bit          hammer_background_on = 1'b0;
int unsigned hammer_background_sent = 0;

always @(posedge clk) begin
  if (rst_n && rsp_out_valid && rsp_out_flit.op == ROUT_RETRY && longint'(rsp_out_flit.line) == hammer_line) begin
    hammer_line_retries++;
  end
end

// Snoop credits the slice holds plus snoop flits on their way to an agent,
// counted at the ports
bit          snoop_buffer_probe_on = 1'b0;
int          snoop_credits_held;
int          snoop_flits_in_fabric;
int          snoop_buffer_peak;
int unsigned snoop_flits_probed;

always @(posedge clk) begin
  if (!rst_n) begin
    snoop_credits_held = 0;
    snoop_flits_in_fabric = 0;
  end else begin
    snoop_credits_held += int'(snp_credit === 1'b1) - int'(snp_valid === 1'b1);
    snoop_flits_in_fabric += int'(snp_valid === 1'b1) - $countones(agent_snp_valid);
    if (snoop_buffer_probe_on) begin
      snoop_flits_probed += int'(snp_valid === 1'b1);
      if (snoop_credits_held + snoop_flits_in_fabric > snoop_buffer_peak) begin
        snoop_buffer_peak = snoop_credits_held + snoop_flits_in_fabric;
      end
    end
  end
end

// Outbound data credits the slice holds plus its data flits not yet delivered
// to an agent, counted at the ports
bit          data_buffer_probe_on = 1'b0;
int          data_credits_held;
int          data_flits_in_fabric;
int          data_buffer_peak;
int unsigned data_flits_probed;

always @(posedge clk) begin
  if (!rst_n) begin
    data_credits_held = 0;
    data_flits_in_fabric = 0;
  end else begin
    int delivered;
    delivered = 0;
    for (int a = 0; a < NUM_PORTS; a++) begin
      delivered += int'(agent_dat_out_valid[a] === 1'b1 && agent_dat_out_flit[a].op != DOUT_FORWARD);
    end
    data_credits_held += int'(dat_out_credit === 1'b1) - int'(dat_out_valid === 1'b1);
    data_flits_in_fabric += int'(dat_out_valid === 1'b1) - delivered;
    if (data_buffer_probe_on) begin
      data_flits_probed += int'(dat_out_valid === 1'b1);
      if (data_credits_held + data_flits_in_fabric > data_buffer_peak) begin
        data_buffer_peak = data_credits_held + data_flits_in_fabric;
      end
    end
  end
end

// Flushes of the probed line that reach the slice while a memory read of the
// line is out and a request for it is open. Only reads accepted after the
// line was chosen count, and one accepted in the flush's own cycle does not.
longint      flush_probe_line = -1;
bit          flush_probe_reads[int];
int unsigned flushes_behind_read = 0;

always @(posedge clk) begin
  if (!rst_n || flush_probe_line < 0) begin
    flush_probe_reads.delete();
  end else begin
    if (dat_in_valid && !junk && dat_in_flit.beat == 1'b0 && dat_in_flit.op == DIN_FLUSH &&
        longint'(dat_in_flit.line) == flush_probe_line && flush_probe_reads.num() != 0 &&
        u_monitor.uncompleted_on_line(flush_probe_line) != 0) begin
      flushes_behind_read++;
    end
    if (arvalid && arready && longint'(araddr >> LINE_OFFSET_W) == flush_probe_line) begin
      flush_probe_reads[int'(arid)] = 1'b1;
    end
    if (rvalid && rready && rlast && flush_probe_reads.exists(int'(rid))) flush_probe_reads.delete(int'(rid));
  end
end

// No port accepts a transfer while the logic behind it is in reset
always @(posedge clk) begin
  if (junk && (io_awready === 1'b1 || io_arready === 1'b1 || io_wready === 1'b1)) begin
    $fatal(1, "%s: I/O port accepted a transfer in the first cycle after reset", test_name);
  end
end

// Tests and their helpers are static methods, because the simulator compiles a
// class method once where it inlines a module task at every call.
class TopTests;

  // Agent access by number
  static task command(int agent_id, command_e op, longint line = 0);
    command_t entry;
    entry.op = op;
    entry.line = line;
    commands[agent_id].push_back(entry);
  endtask

  static task wait_agent(int agent_id, int timeout = 40000);
    int waited = 0;
    while (commands[agent_id].size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        $fatal(1, "%s: agent %0d still busy with command %0d after %0d cycles", test_name, agent_id,
               commands[agent_id][0].op, timeout);
      end
    end
  endtask

  static task agent_op(int agent_id, command_e op, longint line);
    command(agent_id, op, line);
    wait_agent(agent_id);
  endtask

  static task get_state(int agent_id, longint line, output state_e state);
    agent_op(agent_id, CMD_STATE, line);
    state = agent_state[agent_id];
  endtask

  static task configure_agent(int agent_id, agent_knobs_t agent_knobs);
    knobs[agent_id] = agent_knobs;
    agent_op(agent_id, CMD_CONFIGURE, 0);
  endtask

  static task wait_all_idle(int timeout = 60000);
    for (int a = 0; a < NUM_PORTS; a++) command(a, CMD_WAIT_IDLE);
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a, timeout);
  endtask

  // Agents idle, fabric and memory empty, and the slice silent for 50 cycles
  static task wait_quiet(int timeout = 40000);
    int waited = 0;
    int silent = 0;
    wait_all_idle();
    while (silent < 50) begin
      @(posedge clk);
      waited++;
      if (u_fabric.empty() && u_mem.idle() && u_monitor.open_snoops(-1) == 0 &&
          !(snp_valid || rsp_out_valid || dat_out_valid || arvalid || awvalid)) begin
        silent++;
      end else begin
        silent = 0;
      end
      if (waited > timeout) $fatal(1, "%s: traffic still moving after %0d cycles", test_name, timeout);
    end
    u_home_check.check_snoop_filter(test_name);
  endtask

  static task traffic_off();
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a].enable = 1'b0;
      command(a, CMD_CONFIGURE);
    end
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
  endtask

  // Every line carries the select bits of this slice
  static function longint line_of(int region, int index);
    return longint'(region) * 64'h10_0000 + longint'(index) * longint'(STRIDE) + longint'(slice_id);
  endfunction

  // Lines with one tag each in a chosen snoop-filter set
  static function longint set_line(int set, int tag);
    return (longint'(tag) << TAG_SHIFT) + (longint'(set) << SET_SHIFT) + longint'(slice_id);
  endfunction

  static task check(bit condition, string what);
    checks_done++;
    if (!condition) $fatal(1, "%s: check failed: %s", test_name, what);
  endtask

  static task expect_state(int agent_id, longint line, state_e expected);
    state_e state;
    get_state(agent_id, line, state);
    check(state == expected, $sformatf("agent %0d line 0x%0h in %s, expected %s", agent_id, line,
                                       state.name(), expected.name()));
  endtask

  static task expect_held(int agent_id, longint line);
    state_e state;
    get_state(agent_id, line, state);
    check(state != ST_I, $sformatf("agent %0d line 0x%0h not held", agent_id, line));
  endtask

  static task wait_pending(channel_e channel, int agent_id, longint line, int op, string what,
                           int timeout = 5000);
    int waited = 0;
    while (u_fabric.pending(channel, agent_id, line, op) == 0) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: no %s after %0d cycles", test_name, what, timeout);
    end
  endtask

  static task wait_memory_read(longint line, int timeout = 2000);
    int waited = 0;
    while (u_mem.last_ar_line != line) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: no memory read of line 0x%0h", test_name, line);
    end
  endtask

  // A read of the line accepted after reads_before reads in all, so that an
  // earlier read of the line does not count
  static task wait_new_memory_read(longint line, int unsigned reads_before, int timeout = 2000);
    int waited = 0;
    while (!(u_mem.reads_accepted > reads_before && u_mem.last_ar_line == line)) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: no new memory read of line 0x%0h", test_name, line);
    end
  endtask

  static task wait_link_up(int timeout = 20000);
    int waited = 0;
    while (link_up !== 1'b1) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: link-up not raised %0d cycles after reset", test_name, timeout);
    end
  endtask

  // Reset of the home and every model, with a junk transfer in the first cycle after it
  static task reset_all(int cycles, bit offer_junk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    sph_model_init(NUM_PORTS);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    junk <= offer_junk;
    @(posedge clk);
    junk <= 1'b0;
  endtask

  // Snoops, answers and completions of one line
  static task clear_watch(longint line);
    u_monitor.clear_watch(line);
    clear_line_answers(line);
  endtask

  // Holder answers in when the agent's completion for the watched line left
  static function int holders_at(int agent_id);
    longint line = u_monitor.watch_line;
    if (!holders_at_completion.exists(line) || !holders_at_completion[line].exists(agent_id)) return -1;
    return holders_at_completion[line][agent_id];
  endfunction

  // Knob presets
  static function agent_knobs_t random_knobs(int region, int pool);
    agent_knobs_t agent_knobs;
    agent_knobs = default_knobs();
    agent_knobs.enable = 1'b1;
    agent_knobs.line_base = line_of(region, 0);
    agent_knobs.line_stride = STRIDE;
    agent_knobs.line_count = pool;
    agent_knobs.max_outstanding = 4;
    agent_knobs.pct_load = 45;
    agent_knobs.pct_store = 35;
    agent_knobs.pct_evict = 20;
    agent_knobs.think_max = 6;
    agent_knobs.capacity = 6;
    return agent_knobs;
  endfunction

  static function fabric_knobs_t random_fabric(int unsigned delay_max);
    fabric_knobs_t fabric_knobs;
    fabric_knobs = fabric_default_knobs();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fabric_knobs.delay_min[c] = 1;
      fabric_knobs.delay_max[c] = delay_max;
    end
    fabric_knobs.ready_pct = 80;
    fabric_knobs.beat_gap_pct = 20;
    return fabric_knobs;
  endfunction

  static function mem_knobs_t random_memory();
    mem_knobs_t mem_knobs;
    mem_knobs = mem_default_knobs();
    mem_knobs.latency_min = 4;
    mem_knobs.latency_max = 80;
    mem_knobs.ready_pct = 70;
    mem_knobs.valid_pct = 70;
    return mem_knobs;
  endfunction

  static function int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Every agent loads every line of a pool, so each line's data is checked once more
  static task sweep_pool(int region, int pool);
    for (int k = 0; k < pool; k++) begin
      command(k % NUM_PORTS, CMD_LOAD, line_of(region, k));
    end
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
  endtask

  static task finish_test();
    int open;
    traffic_off();
    wait_quiet();
    open = u_monitor.report_open();
    check(open == 0, $sformatf("%0d transactions open at the end", open));
    check(u_fabric.empty(), "fabric not empty at the end");
    check(u_fabric.inbound_credits_home_full(),
          $sformatf("home holds inbound credits at the end (%s)", u_fabric.credit_text()));
    sph_model_report();
    check(sph_model_errors() == 0, $sformatf("%0d reference model errors", sph_model_errors()));
    foreach (passed_over[key]) $display("%s: agent %0d txn %0d was passed and never refused", test_name, key / 256,
                                        key % 256);
    check(passed_over.num() == 0, "requests took trackers out of arrival order");
    check(park_used == 0 && park_kept == 0,
          $sformatf("park holds %0d requests and keeps %0d entries at the end", park_used, park_kept));
    $display("%s: %0d requests took trackers in arrival order", test_name, allocations_in_order);
    $display("%s: %0d requests, %0d retries, %0d grants, %0d snoops, %0d checks, %0d cycles",
             test_name, u_monitor.requests_seen, u_monitor.retries_seen, u_monitor.grants_seen,
             u_monitor.snoops_seen, checks_done, cycle);
    $display("%s: control outputs known on %0d cycles out of reset", test_name, control_checks);
    $display("TEST PASSED");
    $finish;
  endtask

  // Tests
  static task test_smoke();
    longint line = line_of(1, 5);
    agent_op(0, CMD_LOAD, line);
    expect_held(0, line);
    agent_op(0, CMD_STORE, line);
    expect_state(0, line, ST_M);
  endtask

  // The seed picks the pool size (4, 8 or 16 lines) and the longest fabric delay
  static task test_random_mix();
    int pool = plusarg_int("POOL", 4 << (seed % 3));
    int cycles = plusarg_int("CYCLES", NUM_PORTS > 8 ? 12000 : 20000);
    int delay_max = plusarg_int("DELAY", (seed / 3) % 2 == 0 ? 8 : 32);
    $display("%s: pool of %0d lines, fabric delay 1 to %0d", test_name, pool, delay_max);
    u_fabric.configure(random_fabric(delay_max));
    u_mem.configure(random_memory());
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(2, pool);
      command(a, CMD_CONFIGURE);
    end
    repeat (cycles) @(posedge clk);
    traffic_off();
    wait_all_idle();
    sweep_pool(2, pool);
  endtask

  // Request to speculative read and to first snoop, or to the read of a request without one
  static task measure_latency(int agent_id, command_e op, longint line, bit expect_snoop,
                              bit expect_spec);
    repeat (300) @(posedge clk);
    u_monitor.clear_latency();
    u_monitor.latency_on = 1'b1;
    agent_op(agent_id, op, line);
    u_monitor.latency_on = 1'b0;
    check(u_monitor.latency_request.exists(line),
          $sformatf("agent %0d %s line 0x%0h sent no request", agent_id, op.name(), line));
    if (expect_spec) begin
      check(u_monitor.latency_ar.exists(line), $sformatf("line 0x%0h: no speculative read", line));
      $display("%s: agent %0d %s line 0x%0h: speculative read at cycle %0d", test_name, agent_id,
               op.name(), line, u_monitor.latency_ar[line]);
      check(u_monitor.latency_ar[line] <= 3,
            $sformatf("line 0x%0h: speculative read at cycle %0d, target 3", line,
                      u_monitor.latency_ar[line]));
    end
    if (expect_snoop) begin
      check(u_monitor.latency_snoop.exists(line), $sformatf("line 0x%0h: no snoop", line));
      $display("%s: agent %0d %s line 0x%0h: first snoop at cycle %0d", test_name, agent_id,
               op.name(), line, u_monitor.latency_snoop[line]);
      check(u_monitor.latency_snoop[line] <= 6,
            $sformatf("line 0x%0h: first snoop at cycle %0d, target 6", line,
                      u_monitor.latency_snoop[line]));
    end
    if (!expect_spec && !expect_snoop) begin
      check(u_monitor.latency_ar.exists(line), $sformatf("line 0x%0h: no memory read", line));
      check(u_monitor.latency_ar[line] <= 6,
            $sformatf("line 0x%0h: memory read at cycle %0d, target 6", line, u_monitor.latency_ar[line]));
    end
  endtask

  static task test_latency_idle();
    mem_knobs_t mem_knobs = mem_default_knobs();
    mem_knobs.fixed = 1'b1;
    mem_knobs.fixed_latency = 20;
    u_mem.configure(mem_knobs);
    for (int round = 0; round < 3; round++) begin
      longint a_line = line_of(3, 16 * round + 1);
      longint b_line = line_of(3, 16 * round + 2);
      longint c_line = line_of(3, 16 * round + 3);
      int first = (5 * round) % NUM_PORTS;
      int second = (first + 1) % NUM_PORTS;
      int third = (first + 2) % NUM_PORTS;

      // Fetch-shared with no holders, then with an E owner, then fetch-owned over two sharers
      measure_latency(first, CMD_LOAD, a_line, 1'b0, 1'b1);
      measure_latency(second, CMD_LOAD, a_line, 1'b1, 1'b1);
      measure_latency(third, CMD_STORE, a_line, 1'b1, 1'b1);

      // Fetch-owned from memory, then fetch-shared from an M owner
      measure_latency(first, CMD_STORE, b_line, 1'b0, 1'b1);
      measure_latency(second, CMD_LOAD, b_line, 1'b1, 1'b1);

      // Upgrade of a shared line, which reads nothing
      measure_latency(first, CMD_LOAD, c_line, 1'b0, 1'b1);
      measure_latency(second, CMD_LOAD, c_line, 1'b1, 1'b1);
      measure_latency(first, CMD_STORE, c_line, 1'b1, 1'b0);
    end
  endtask

  // Every agent on one line. With +BACKGROUND=n the test also keeps cold
  // fetches outstanding, so that the slice holds n more requests than its
  // trackers and park, and hammering requests are refused too.
  static task test_hammer_one_line();
    int cycles = plusarg_int("CYCLES", 20000);
    int background = plusarg_int("BACKGROUND", 0);
    u_fabric.configure(random_fabric(8));
    u_mem.configure(random_memory());
    u_monitor.hammer_check = 1'b1;
    hammer_line = line_of(4, 0);
    hammer_background_on = background > 0;
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(4, 1);
      knobs[a].max_outstanding = background > 0 ? 64 : 1;
      knobs[a].think_max = 2;
      knobs[a].pct_load = 50;
      knobs[a].pct_store = 40;
      knobs[a].pct_evict = 10;
      command(a, CMD_CONFIGURE);
    end
    if (background > 0) begin
      fork
        while (hammer_background_on) begin
          if (u_monitor.requests.num() < int'(sph_cfg_pkg::NUM_TRACKERS + PARK_SIZE) + background) begin
            longint line = line_of(5, hammer_background_sent);
            u_mem.slow_line(line, 200);
            command(hammer_background_sent % NUM_PORTS, CMD_START_LOAD, line);
            hammer_background_sent++;
          end
          @(posedge clk);
        end
      join_none
    end
    repeat (cycles) @(posedge clk);
    hammer_background_on = 1'b0;
    traffic_off();
    wait_all_idle();
    $display("%s: %0d requests, at most %0d served ahead of one, at most %0d retries of one", test_name,
             u_monitor.requests_seen, u_monitor.max_served_ahead, u_monitor.max_retries);
    check(u_monitor.max_served_ahead <= NUM_PORTS - 1, "served out of arrival order");
    check(u_monitor.max_retries <= 1, "a request was retried twice");
    for (int a = 0; a < NUM_PORTS; a++) begin
      check(agent_loads[a] + agent_stores[a] > 0, $sformatf("agent %0d made no progress", a));
    end
    if (background > 0) begin
      $display("%s: %0d background fetches, %0d retries in all, %0d of them on the hammered line", test_name,
               hammer_background_sent, u_monitor.retries_seen, hammer_line_retries);
      check(hammer_line_retries > 0, "no hammering request was refused");
    end
  endtask

  // All agents share a line, then the first of them writes it
  static task share_all(longint line, int count);
    for (int a = 0; a < count; a++) agent_op(a, CMD_LOAD, line);
  endtask

  // A partner gives its buffer depth as credits at link-up, so the one-flit
  // snoop buffer takes effect through a reset of the slice and its partners.
  // Set after link-up, it would leave the slice every credit handed out before.
  static task test_credit_exhaustion_snoop();
    fabric_knobs_t fabric_knobs = random_fabric(12);
    longint line = line_of(5, 3);
    fabric_knobs.snp_credit_limit = 1;
    u_fabric.configure(fabric_knobs);
    u_mem.configure(random_memory());
    reset_all(4, 1'b0);
    wait_link_up();
    repeat (20) @(posedge clk);
    snoop_buffer_peak = 0;
    snoop_flits_probed = 0;
    snoop_buffer_probe_on = 1'b1;

    // Broadcast over one credit
    share_all(line, NUM_PORTS);
    clear_watch(line);
    agent_op(NUM_PORTS - 1, CMD_STORE, line);
    wait_quiet();
    expect_state(NUM_PORTS - 1, line, ST_M);
    check(u_monitor.watch_completions.size() == 1, "one completion for the write");
    $display("%s: write over %0d sharers sent %0d snoops", test_name, NUM_PORTS, snoops_total());
    check(snoops_total() >= NUM_PORTS - 1, "every other sharer snooped");
    check(snoop_buffer_peak == 1,
          $sformatf("snoop credits held and snoop flits in the fabric reached %0d during the broadcast",
                    snoop_buffer_peak));

    // Random traffic with one snoop credit
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(6, 6);
      command(a, CMD_CONFIGURE);
    end
    repeat (plusarg_int("CYCLES", 6000)) @(posedge clk);
    traffic_off();
    wait_quiet();
    snoop_buffer_probe_on = 1'b0;
    $display("%s: %0d snoops with at most %0d snoop credit held or snoop flit in the fabric", test_name,
             snoop_flits_probed, snoop_buffer_peak);
    check(snoop_buffer_peak == 1,
          $sformatf("snoop credits held and snoop flits in the fabric reached %0d", snoop_buffer_peak));
  endtask

  // Trackers and the park full behind slow memory, so requests are refused
  static task overload(int cycles, int unsigned latency);
    mem_knobs_t mem_knobs = mem_default_knobs();
    mem_knobs.fixed = 1'b1;
    mem_knobs.fixed_latency = latency;
    u_mem.configure(mem_knobs);
    u_fabric.configure(random_fabric(4));
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(7 + a, 4096);
      knobs[a].max_outstanding = (sph_cfg_pkg::NUM_TRACKERS + PARK_SIZE) / NUM_PORTS + 6;
      knobs[a].pct_load = 70;
      knobs[a].pct_store = 30;
      knobs[a].pct_evict = 0;
      knobs[a].think_max = 0;
      knobs[a].capacity = 64;
      command(a, CMD_CONFIGURE);
    end
    repeat (cycles) @(posedge clk);
    traffic_off();
    wait_all_idle();
  endtask

  static task check_retries();
    int unsigned retries = 0;
    int unsigned resends = 0;
    for (int a = 0; a < NUM_PORTS; a++) begin
      retries += agent_retries[a];
      resends += agent_resends[a];
    end
    $display("%s: %0d retries and %0d grants at the home, agents saw %0d retries and resent %0d, %0d grants came first",
             test_name, u_monitor.retries_seen, u_monitor.grants_seen, retries, resends,
             u_monitor.grants_before_retry);
    check(u_monitor.retries_seen > 0, "no request was refused");
    check(u_monitor.grants_seen > 0, "no resend grant was sent");
    check(u_monitor.max_retries <= 1, "a request was retried twice");
  endtask

  static task test_retry_resend();
    overload(plusarg_int("CYCLES", 6000), 300);
    check_retries();
  endtask

  static task test_resend_before_retry();
    // Retries travel far slower than grants, so most grants arrive first
    u_fabric.delay_op(CH_RSP_OUT, int'(ROUT_RETRY), 600);
    overload(plusarg_int("CYCLES", 6000), 100);
    check_retries();
    check(u_monitor.grants_before_retry > 0, "no grant reached its agent ahead of the retry");
    u_fabric.clear_hooks();
  endtask

  static task test_reset_mid_traffic();
    longint first_line;

    // Memory keeps its data over a reset while the reference model restarts, so
    // each round works on lines that no earlier round wrote.
    for (int round = 0; round < 3; round++) begin
      u_fabric.configure(random_fabric(16));
      u_mem.configure(random_memory());
      for (int a = 0; a < NUM_PORTS; a++) begin
        knobs[a] = random_knobs(20 + round, 8);
        command(a, CMD_CONFIGURE);
      end
      repeat (1500 + $urandom % 1500) @(posedge clk);

      // Reset in mid-traffic, which stops the agents too
      reset_all(4 + round * 3, 1'b1);
      traffic_off();

      // First access after link-up
      first_line = line_of(24 + round, 1);
      command(round % NUM_PORTS, CMD_LOAD, first_line);
      wait_link_up();
      wait_agent(round % NUM_PORTS);
      expect_held(round % NUM_PORTS, first_line);
      agent_op((round + 1) % NUM_PORTS, CMD_STORE, first_line);
      expect_state((round + 1) % NUM_PORTS, first_line, ST_M);
    end
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(23, 8);
      command(a, CMD_CONFIGURE);
    end
    repeat (2000) @(posedge clk);
    traffic_off();
    wait_all_idle();
    sweep_pool(23, 8);
  endtask

  // Uniform random traffic at the throughput conditions. With a target the
  // run must reach 0.5 requests a cycle, and without one it only reports.
  static task run_throughput(int outstanding, int extra, bit targeted);
    fabric_knobs_t fabric_knobs = fabric_default_knobs();
    mem_knobs_t mem_knobs = mem_default_knobs();
    int warmup = plusarg_int("WARMUP", 4000);
    int window = plusarg_int("CYCLES", 8000);
    real rate;
    real occupancy;
    string target_text = "";
    if (targeted) target_text = " (target 0.5)";
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fabric_knobs.delay_min[c] = 4;
      fabric_knobs.delay_max[c] = 4;
    end
    fabric_knobs.snp_credit_limit = 31;
    fabric_knobs.rsp_credit_limit = 31;
    fabric_knobs.dat_credit_limit = 31;
    u_fabric.configure(fabric_knobs);
    mem_knobs.fixed = 1'b1;
    mem_knobs.fixed_latency = 100;
    u_mem.configure(mem_knobs);
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(16, 1 << 20);
      knobs[a].max_outstanding = outstanding + (a < extra ? 1 : 0);
      knobs[a].pct_load = 75;
      knobs[a].pct_store = 25;
      knobs[a].pct_evict = 0;
      knobs[a].think_max = 0;
      knobs[a].capacity = 16;
      command(a, CMD_CONFIGURE);
    end
    repeat (warmup) @(posedge clk);
    u_monitor.start_occupancy();
    start_occupancy_probe();
    start_port_probe();
    repeat (window) @(posedge clk);
    occupancy_on = 1'b0;
    port_probe_on = 1'b0;
    rate = real'(u_monitor.done_acks) / real'(window);
    occupancy = real'(u_monitor.occupancy_sum) / real'(u_monitor.occupancy_samples);
    $display("%s: %0.3f requests per cycle%s, %0.1f requests in the slice on average, %0d requests allowed per agent",
             test_name, rate, target_text, occupancy, outstanding);
    $display("%s: trackers in use %0.1f mean, %0d peak of %0d", test_name,
             real'(trackers_sum) / real'(occupancy_samples), trackers_peak, sph_cfg_pkg::NUM_TRACKERS);
    $display("%s: done-ack entries named and not yet acknowledged %0.1f mean, %0d peak of %0d", test_name,
             real'(done_ack_sum) / real'(occupancy_samples), done_ack_peak, DONE_ACKS);
    $display("%s: write-back entries in use %0.1f mean, %0d peak of %0d", test_name,
             real'(wb_sum) / real'(occupancy_samples), wb_peak, sph_cfg_pkg::WB_ENTRIES);
    $display("%s: %0d fills and forwards named a done-ack entry, %0d their tracker", test_name,
             completions_to_done_ack, completions_to_tracker);
    $display("%s: parked requests %0.1f mean, %0d peak of %0d, park full or kept in %0d cycles", test_name,
             real'(park_sum) / real'(occupancy_samples), park_peak, PARK_SIZE, park_full_cycles);
    $display("%s: %0.1f cycles from request to completion without retry, %0d retries in %0d cycles",
             test_name, real'(u_monitor.service_sum) / real'(u_monitor.service_count),
             u_monitor.window_retries, window);
    $display("%s: AXI read data %0.3f beats per cycle, idle in %0d cycles while memory had data due", test_name,
             real'(read_beats) / real'(probe_cycles), read_idle_due);
    $display("%s: outbound data link %0.3f flits per cycle, idle in %0d cycles while owed fills waited", test_name,
             real'(data_flits) / real'(probe_cycles), data_idle_waiting);
    $display("%s: request link %0.3f flits per cycle, response link out %0.3f flits per cycle", test_name,
             real'(request_flits) / real'(probe_cycles), real'(response_flits) / real'(probe_cycles));
    $display("%s: request link out of credits in %0d cycles while a flit was due", test_name,
             request_credit_waits);
    $display("%s: AXI write slots in use %0.1f mean, %0d peak", test_name,
             real'(write_slots_sum) / real'(probe_cycles), write_slots_peak);
    $display("%s: %0d retries and %0d resend grants over the whole run", test_name, u_monitor.retries_seen,
             u_monitor.grants_seen);
    if (targeted) begin
      check(rate >= 0.5, $sformatf("%0.3f requests per cycle, below the 0.5 target", rate));
      check(u_monitor.retries_seen == 0, $sformatf("%0d requests were refused", u_monitor.retries_seen));
    end
  endtask

  // Four requests per agent fit in the trackers and the park. The large build
  // has the target, and the small build's run is a figure.
  static task test_throughput_uniform();
    run_throughput(plusarg_int("OUTSTANDING", 4), plusarg_int("EXTRA", 0), sph_cfg_pkg::BUILD_ID == 0);
  endtask

  // Eight requests per agent overflow the park, so nearly every request is refused once
  static task test_throughput_overload();
    run_throughput(plusarg_int("OUTSTANDING", 8), 0, 1'b0);
  endtask

  // Races
  static task test_race_evict_vs_forward(bit owned);
    int a = 1;
    int b = 2;
    int c = 3 % NUM_PORTS;
    command_e request = owned ? CMD_START_STORE : CMD_START_LOAD;
    int snoop_op = owned ? int'(SNP_FWD_OWNED) : int'(SNP_FWD_SHARED);
    longint m_line = line_of(10, 1);
    longint e_line = line_of(10, 2);
    longint held_line = line_of(10, 3);
    longint o_line = line_of(10, 4);

    // M owner evicts after the forward was sent, and its drop-ack overtakes the snoop
    agent_op(a, CMD_STORE, m_line);
    u_fabric.hold(CH_SNP, a);
    command(b, request, m_line);
    wait_pending(CH_SNP, a, m_line, snoop_op, "forward to the owner");
    agent_op(a, CMD_EVICT, m_line);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_held(b, m_line);
    expect_state(a, m_line, ST_I);

    // E owner drops with the forward in flight
    agent_op(a, CMD_LOAD, e_line);
    u_fabric.hold(CH_SNP, a);
    command(b, request, e_line);
    wait_pending(CH_SNP, a, e_line, snoop_op, "forward to the E owner");
    agent_op(a, CMD_EVICT, e_line);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_held(b, e_line);

    // Forward reaches the owner while its flush waits for the drop-ack
    agent_op(a, CMD_STORE, held_line);
    u_fabric.hold(CH_SNP, a);
    command(b, request, held_line);
    wait_pending(CH_SNP, a, held_line, snoop_op, "forward to the flushing owner");
    u_fabric.hold(CH_RSP_OUT, a);
    command(a, CMD_START_EVICT, held_line);
    wait_pending(CH_RSP_OUT, a, held_line, int'(ROUT_DROP_ACK), "drop-ack");
    u_fabric.release_hold(CH_SNP, a);
    repeat (60) @(posedge clk);
    check(u_fabric.pending(CH_FWD, a, held_line) == 0, "owner forwarded while its flush was pending");
    check(u_monitor.open_snoops(a) == 1, "owner answered the forward before its drop-ack");
    u_fabric.release_hold(CH_RSP_OUT, a);
    wait_all_idle();
    expect_held(b, held_line);

    // O owner with a sharer evicts with the forward in flight
    agent_op(a, CMD_STORE, o_line);
    agent_op(c, CMD_LOAD, o_line);
    u_fabric.hold(CH_SNP, a);
    command(b, request, o_line);
    wait_pending(CH_SNP, a, o_line, -1, "snoop to the O owner");
    agent_op(a, CMD_EVICT, o_line);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_held(b, o_line);

    // An unsnooped sharer drops while the owner's answer is outstanding, in pointer
    // and, in the large build, count mode. A later writer must not wait for it.
    for (int sharers = 1; sharers <= (NUM_PORTS > 8 ? 6 : 1); sharers += 5) begin
      longint line = line_of(10, 4 + sharers);
      int first_sharer = 4 % NUM_PORTS;
      agent_op(a, CMD_STORE, line);
      for (int s = 0; s < sharers; s++) agent_op((first_sharer + s) % NUM_PORTS, CMD_LOAD, line);
      u_fabric.hold(CH_SNP, a);
      command(b, request, line);
      wait_pending(CH_SNP, a, line, -1, "snoop to the owner");
      agent_op(first_sharer, CMD_EVICT, line);
      u_fabric.release_hold(CH_SNP, a);
      wait_all_idle();
      expect_state(first_sharer, line, ST_I);
      agent_op(c, CMD_STORE, line);
      expect_state(c, line, ST_M);
    end

    // Data check by a third agent
    for (int k = 1; k <= 4; k++) agent_op(c, CMD_LOAD, line_of(10, k));
  endtask

  static task test_race_flush_vs_snoop();
    int a = 0;
    int b = 1;
    int c = 2;
    int d = 3 % NUM_PORTS;
    longint fwd_line = line_of(11, 1);
    longint kill_line = line_of(11, 2);
    longint late_line = line_of(11, 3);

    // O owner flushes while forward-owned and kill are in flight
    agent_op(a, CMD_STORE, fwd_line);
    agent_op(b, CMD_LOAD, fwd_line);
    u_fabric.hold(CH_SNP, a);
    command(c, CMD_START_STORE, fwd_line);
    wait_pending(CH_SNP, a, fwd_line, -1, "snoop to the O owner");
    agent_op(a, CMD_EVICT, fwd_line);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_state(c, fwd_line, ST_M);

    // O owner flushes while the kill of an upgrade is in flight
    agent_op(a, CMD_STORE, kill_line);
    agent_op(b, CMD_LOAD, kill_line);
    u_fabric.hold(CH_SNP, a);
    command(b, CMD_START_STORE, kill_line);
    wait_pending(CH_SNP, a, kill_line, -1, "kill to the O owner");
    agent_op(a, CMD_EVICT, kill_line);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_state(b, kill_line, ST_M);

    // Flush still in the fabric when the snoop arrives, so the answer waits for the drop-ack
    agent_op(a, CMD_STORE, late_line);
    u_fabric.hold(CH_DAT_IN, a);
    command(a, CMD_START_EVICT, late_line);
    wait_pending(CH_DAT_IN, a, late_line, int'(DIN_FLUSH), "flush in the fabric");
    command(c, CMD_START_STORE, late_line);
    repeat (80) @(posedge clk);
    u_fabric.release_hold(CH_DAT_IN, a);
    wait_all_idle();
    expect_state(c, late_line, ST_M);

    for (int k = 1; k <= 3; k++) agent_op(d, CMD_LOAD, line_of(11, k));
  endtask

  // The owner's own fetch was the last read of the line, so the flush waits
  // for a read that comes after the new request. Every round must see the
  // flush reach the slice with that read still out.
  static task test_race_flush_after_spec_read();
    int a = 0;
    int b = 1;
    int c = 2;
    for (int round = 0; round < 3; round++) begin
      longint line = line_of(12, round);
      int unsigned reads_before;
      int unsigned flushes_before;

      // Slow memory for the first rounds, so the speculative data comes back last
      if (round < 2) u_mem.slow_line(line, 150 + 100 * round);
      agent_op(a, CMD_STORE, line);
      u_fabric.hold(CH_DAT_IN, a);
      u_fabric.hold(CH_SNP, a);
      command(a, CMD_START_EVICT, line);
      wait_pending(CH_DAT_IN, a, line, int'(DIN_FLUSH), "flush in the fabric");
      flush_probe_line = line;
      flushes_before = flushes_behind_read;
      reads_before = u_mem.reads_accepted;
      command(b, round == 1 ? CMD_START_STORE : CMD_START_LOAD, line);
      wait_new_memory_read(line, reads_before);
      repeat (round) @(posedge clk);
      u_fabric.release_hold(CH_DAT_IN, a);
      repeat (40) @(posedge clk);
      u_fabric.release_hold(CH_SNP, a);
      wait_all_idle();
      flush_probe_line = -1;
      $display("%s: round %0d: %0d flush arrivals with a memory read of the line out", test_name, round,
               flushes_behind_read - flushes_before);
      check(flushes_behind_read > flushes_before,
            $sformatf("round %0d: the flush reached the slice with no memory read of its line out", round));
      expect_held(b, line);
      agent_op(c, CMD_LOAD, line);
    end
  endtask

  static task test_race_upgrade_loses();
    int a = 0;
    int b = 1;
    int c = 2;
    longint line = line_of(13, 1);
    longint three_line = line_of(13, 2);

    // Two sharers upgrade together and the second one's kill arrives with its upgrade pending
    agent_op(a, CMD_LOAD, line);
    agent_op(b, CMD_LOAD, line);
    u_fabric.hold(CH_REQ, b);
    u_fabric.hold(CH_SNP, b);
    clear_watch(line);
    command(a, CMD_START_STORE, line);
    command(b, CMD_START_STORE, line);
    wait_pending(CH_SNP, b, line, -1, "kill to the losing sharer");
    u_fabric.release_hold(CH_REQ, b);
    repeat (30) @(posedge clk);
    u_fabric.release_hold(CH_SNP, b);
    wait_all_idle();
    expect_state(b, line, ST_M);
    expect_state(a, line, ST_I);
    for (int i = 0; i < u_monitor.watch_completions.size(); i++) begin
      if (u_monitor.watch_completions[i].dst == b) begin
        check(u_monitor.watch_completions[i].op != 16 + int'(ROUT_UPGRADED),
              "losing upgrade was completed without data");
      end
    end

    // Three sharers, two of them lose
    agent_op(a, CMD_LOAD, three_line);
    agent_op(b, CMD_LOAD, three_line);
    agent_op(c, CMD_LOAD, three_line);
    u_fabric.hold(CH_SNP, b);
    u_fabric.hold(CH_SNP, c);
    command(a, CMD_START_STORE, three_line);
    command(b, CMD_START_STORE, three_line);
    command(c, CMD_START_STORE, three_line);
    repeat (60) @(posedge clk);
    u_fabric.release_hold(CH_SNP, b);
    u_fabric.release_hold(CH_SNP, c);
    wait_all_idle();
    agent_op(a, CMD_LOAD, three_line);
  endtask

  static task test_race_snoop_with_pending_request();
    int a = 0;
    int b = 1;
    int c = 2;
    longint o_line = line_of(14, 1);
    longint count_line = line_of(14, 2);
    longint fwd_line = line_of(14, 3);

    // O owner with its own upgrade pending is killed by a sharer's upgrade
    agent_op(a, CMD_STORE, o_line);
    agent_op(b, CMD_LOAD, o_line);
    u_fabric.hold(CH_SNP, a);
    command(b, CMD_START_STORE, o_line);
    wait_pending(CH_SNP, a, o_line, -1, "kill to the O owner");
    command(a, CMD_START_STORE, o_line);
    repeat (40) @(posedge clk);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_state(a, o_line, ST_M);
    expect_state(b, o_line, ST_I);

    // O owner with its own upgrade pending forwards shared data and stays owner
    agent_op(a, CMD_STORE, fwd_line);
    agent_op(b, CMD_LOAD, fwd_line);
    u_fabric.hold(CH_SNP, a);
    clear_watch(fwd_line);
    command(c, CMD_START_LOAD, fwd_line);
    wait_pending(CH_SNP, a, fwd_line, int'(SNP_FWD_SHARED), "forward to the O owner");
    command(a, CMD_START_STORE, fwd_line);
    repeat (40) @(posedge clk);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_state(a, fwd_line, ST_M);
    expect_state(b, fwd_line, ST_I);
    expect_state(c, fwd_line, ST_I);
    for (int i = 0; i < u_monitor.watch_completions.size(); i++) begin
      if (u_monitor.watch_completions[i].dst == a) begin
        check(u_monitor.watch_completions[i].op == 16 + int'(ROUT_UPGRADED),
              "owner upgrade after forwarding was not served as an upgrade");
      end
    end

    // A fetch still in the fabric when a count-mode kill-all reaches its agent
    if (NUM_PORTS > 8) begin
      for (int s = 2; s < 9; s++) agent_op(s, CMD_LOAD, count_line);
      u_fabric.hold(CH_REQ, a);
      command(a, CMD_START_LOAD, count_line);
      wait_pending(CH_REQ, a, count_line, -1, "held fetch");
      agent_op(c, CMD_STORE, count_line);
      u_fabric.release_hold(CH_REQ, a);
      wait_all_idle();
      expect_held(a, count_line);
      expect_state(c, count_line, ST_O);
    end else begin
      agent_op(b, CMD_LOAD, count_line);
      agent_op(c, CMD_LOAD, count_line);
      u_fabric.hold(CH_SNP, c);
      command(b, CMD_START_STORE, count_line);
      wait_pending(CH_SNP, c, count_line, -1, "kill to a sharer");
      command(c, CMD_START_STORE, count_line);
      repeat (40) @(posedge clk);
      u_fabric.release_hold(CH_SNP, c);
      wait_all_idle();
      expect_state(c, count_line, ST_M);
    end
  endtask

  static task test_race_snoop_overtaken_by_drop_ack();
    int a = 0;
    int b = 1;
    int c = 2;
    longint line = line_of(15, 1);
    longint owner_line = line_of(15, 2);

    // A sharer drops while its kill is in flight, then asks again behind the busy line
    agent_op(a, CMD_LOAD, line);
    agent_op(b, CMD_LOAD, line);
    u_fabric.hold(CH_SNP, a);
    command(c, CMD_START_STORE, line);
    wait_pending(CH_SNP, a, line, -1, "kill to the sharer");
    agent_op(a, CMD_EVICT, line);
    command(a, CMD_START_LOAD, line);
    repeat (50) @(posedge clk);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_held(a, line);
    expect_held(c, line);

    // An M owner's flush-ack overtakes a forward, and the owner is in I when it arrives
    agent_op(a, CMD_STORE, owner_line);
    u_fabric.hold(CH_SNP, a);
    command(b, CMD_START_LOAD, owner_line);
    wait_pending(CH_SNP, a, owner_line, -1, "forward to the owner");
    agent_op(a, CMD_EVICT, owner_line);
    repeat (30) @(posedge clk);
    u_fabric.release_hold(CH_SNP, a);
    wait_all_idle();
    expect_held(b, owner_line);
    agent_op(c, CMD_LOAD, owner_line);
  endtask

  static task test_race_evict_before_lookup();
    int a = 0;
    int b = 1;
    int c = 2;
    for (int gap = 0; gap < 6; gap++) begin
      for (int kind = 0; kind < 3; kind++) begin
        longint line = line_of(16, gap * 4 + kind);
        channel_e evict_channel = (kind == 0) ? CH_REQ : CH_DAT_IN;

        // Kinds: an E owner drops, an M owner flushes, an M owner flushes under a fetch-owned
        if (kind == 0) agent_op(a, CMD_LOAD, line);
        else agent_op(a, CMD_STORE, line);
        u_fabric.hold(CH_REQ, b);
        u_fabric.hold(evict_channel, a);
        command(b, kind == 2 ? CMD_START_STORE : CMD_START_LOAD, line);
        command(a, CMD_START_EVICT, line);
        wait_pending(CH_REQ, b, line, -1, "request in the fabric");
        wait_pending(evict_channel, a, line, -1, "eviction in the fabric");
        u_fabric.release_hold(CH_REQ, b);
        repeat (gap) @(posedge clk);
        u_fabric.release_hold(evict_channel, a);
        wait_all_idle();
        expect_held(b, line);
        expect_state(a, line, ST_I);
        agent_op(c, CMD_LOAD, line);
      end
    end
  endtask

  static task test_race_spec_read_after_forward();
    int a = 0;
    int b = 1;
    int c = 2;
    int d = 3 % NUM_PORTS;
    for (int round = 0; round < 2; round++) begin
      longint line = line_of(17, round);
      int unsigned reads_before;

      // The owner forwards long before the speculative data comes back
      agent_op(a, CMD_STORE, line);
      u_mem.slow_line(line, 400);
      reads_before = u_mem.reads_accepted;
      command(b, round == 0 ? CMD_START_LOAD : CMD_START_STORE, line);
      wait_new_memory_read(line, reads_before);
      wait_agent(b);
      command(c, CMD_START_LOAD, line);
      wait_all_idle();
      expect_held(b, line);
      expect_held(c, line);
      while (!u_mem.idle()) @(posedge clk);
      u_mem.slow_line(line, 0);
      agent_op(d, CMD_LOAD, line);
      agent_op(d, CMD_STORE, line);
      agent_op(a, CMD_LOAD, line);
    end
  endtask

  static task test_upgrade_from_owner();
    int a = 0;
    int b = 1;
    int c = 2;
    longint line = line_of(18, 1);
    longint count_line = line_of(18, 2);

    // O owner with two sharers upgrades: only the sharers are killed, no data comes back
    agent_op(a, CMD_STORE, line);
    agent_op(b, CMD_LOAD, line);
    agent_op(c, CMD_LOAD, line);
    expect_state(a, line, ST_O);
    clear_watch(line);
    agent_op(a, CMD_STORE, line);
    expect_state(a, line, ST_M);
    expect_state(b, line, ST_I);
    expect_state(c, line, ST_I);
    check(u_monitor.watch_completions.size() == 1, "one completion for the upgrade");
    check(u_monitor.watch_completions[0].op == 16 + int'(ROUT_UPGRADED), "owner upgrade completed with data");
    check(snoops_to(a) == 0, "the upgrading owner was snooped");
    check(snoops_total() == 2, "both sharers snooped");

    // The same in count mode. The completion may leave before the kill-all
    // broadcast is complete, so the targets are counted once all is idle.
    if (NUM_PORTS > 8) begin
      agent_op(a, CMD_STORE, count_line);
      for (int s = 1; s <= 6; s++) agent_op(s, CMD_LOAD, count_line);
      clear_watch(count_line);
      agent_op(a, CMD_STORE, count_line);
      wait_quiet();
      expect_state(a, count_line, ST_M);
      check(u_monitor.watch_completions.size() == 1, "one completion for the count-mode upgrade");
      check(u_monitor.watch_completions[0].op == 16 + int'(ROUT_UPGRADED),
            "count-mode owner upgrade completed with data");
      check(holders_at(a) == 6, $sformatf("upgrade completed after %0d holder answers, count was 6", holders_at(a)));
      check(snoops_to(a) == 0, "the upgrading owner was snooped in count mode");
      check(snoops_total() == NUM_PORTS - 1, "kill-all to every other agent");
      for (int s = 1; s <= 6; s++) expect_state(s, count_line, ST_I);
    end
  endtask

  static task test_count_mode_overflow();
    int writer = 7 % NUM_PORTS;
    int reader = 9 % NUM_PORTS;
    int second_writer = 12 % NUM_PORTS;
    longint line = line_of(19, 1);
    int count;

    if (NUM_PORTS <= 8) $fatal(1, "%s needs the large build", test_name);

    // Every agent reads the line, then one writes it
    share_all(line, NUM_PORTS);
    clear_watch(line);
    agent_op(writer, CMD_STORE, line);
    wait_quiet();
    expect_state(writer, line, ST_M);
    check(u_monitor.watch_completions.size() == 1, "one completion for the write");
    count = holders_at(writer);
    $display("%s: write completed after %0d holder answers of %0d snoops (kill-all %0d)", test_name,
             count, snoops_total(), u_monitor.watch_snoops[SNP_KILL_ALL]);
    check(count == NUM_PORTS, $sformatf("write completed after %0d holder answers, expected %0d",
                                        count, NUM_PORTS));
    check(u_monitor.watch_snoops[SNP_KILL_ALL] == snoops_total(),
          "count-mode write used kill-all");
    for (int a = 0; a < NUM_PORTS; a++) begin
      if (a != writer) expect_state(a, line, ST_I);
    end

    // The entry left count mode: a read forwards from the owner alone, then a write snoops two
    clear_watch(line);
    agent_op(reader, CMD_LOAD, line);
    check(u_monitor.watch_completions.size() == 1, "one completion for the read");
    check(snoops_total() == 1 && snoops_to(writer) == 1,
          "read after the write snooped the owner alone");
    clear_watch(line);
    agent_op(second_writer, CMD_STORE, line);
    check(u_monitor.watch_snoops[SNP_KILL_ALL] == 0, "second write used kill-all");
    check(snoops_total() == 2, "second write snooped owner and sharer only");
  endtask

  // Watched-line helpers
  static function int completions_to(int agent_id);
    int count = 0;
    foreach (u_monitor.watch_completions[i]) begin
      if (u_monitor.watch_completions[i].dst == agent_id) count++;
    end
    return count;
  endfunction

  static function int completion_of(int agent_id);
    foreach (u_monitor.watch_completions[i]) begin
      if (u_monitor.watch_completions[i].dst == agent_id) return i;
    end
    return -1;
  endfunction

  static function int snoops_to(int agent_id);
    int count = 0;
    foreach (u_monitor.watch_targets[hid]) begin
      foreach (u_monitor.watch_targets[hid][i]) begin
        if (u_monitor.watch_targets[hid][i] == agent_id) count++;
      end
    end
    return count;
  endfunction

  static function int snoops_total();
    int count = 0;
    foreach (u_monitor.watch_targets[hid]) count += u_monitor.watch_targets[hid].size();
    return count;
  endfunction

  // Memory holds the version of the latest flush, and no clean line is stale there
  static task expect_flushed(longint line);
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] data = u_mem.read_line(line);
    check(u_monitor.flush_version.exists(line), $sformatf("line 0x%0h was never flushed", line));
    check(longint'(data[63:0]) == u_monitor.flush_version[line],
          $sformatf("line 0x%0h holds version %0d in memory, flushed %0d", line, data[63:0],
                    u_monitor.flush_version[line]));
    check(sph_model_check_idle() == 0, "a clean line is stale in memory");
  endtask

  // Writer takes the line after exactly as many holder answers as there are holders
  static task expect_clean_write(int writer, longint line, int skip);
    int holders = sph_model_holders(line);
    int index;
    clear_watch(line);
    agent_op(writer, CMD_STORE, line);
    wait_quiet();
    expect_state(writer, line, ST_M);
    check(completions_to(writer) == 1, $sformatf("agent %0d got %0d completions for its write", writer,
                                                 completions_to(writer)));
    index = completion_of(writer);
    if (index >= 0) begin
      check(holders_at(writer) == holders,
            $sformatf("write of line 0x%0h completed after %0d holder answers, %0d holders", line,
                      holders_at(writer), holders));
    end
    if (skip >= 0) check(snoops_to(skip) == 0, $sformatf("unlisted agent %0d was snooped", skip));
  endtask

  static task test_race_flush_overtakes_forward_done();
    int a = 0;
    int b = 1;
    int c = 2;

    // Rounds: M owner under fetch-shared, E owner under fetch-shared, M owner under fetch-owned
    for (int round = 0; round < 3; round++) begin
      longint line = line_of(30, round + 1);
      bit owned = (round == 2);

      if (round == 1) agent_op(a, CMD_LOAD, line);
      else agent_op(a, CMD_STORE, line);
      wait_quiet();
      u_fabric.hold(CH_RSP_IN, a);
      clear_watch(line);
      command(b, owned ? CMD_START_STORE : CMD_START_LOAD, line);
      wait_pending(CH_RSP_IN, a, -1, int'(RIN_FWD_DONE), "forward-done in the fabric");
      command(b, CMD_WAIT_IDLE);
      wait_agent(b);

      // The forward-owned left the owner in I, so the next writer queues up instead
      if (owned) begin
        command(c, CMD_START_STORE, line);
        repeat (60) @(posedge clk);
      end else begin
        agent_op(a, CMD_EVICT, line);
        repeat (20) @(posedge clk);
      end
      check(u_fabric.pending(CH_RSP_IN, a, -1, int'(RIN_FWD_DONE)) == 1, "forward-done left early");
      u_fabric.release_hold(CH_RSP_IN, a);
      wait_quiet();

      check(completions_to(b) == 1, $sformatf("agent %0d got %0d completions", b, completions_to(b)));
      if (completion_of(b) >= 0) begin
        check(u_monitor.watch_completions[completion_of(b)].op == int'(DOUT_FORWARD),
              "requester was not served by the forward");
      end
      expect_state(a, line, ST_I);
      if (owned) begin
        expect_state(c, line, ST_M);
        check(snoops_to(a) == 1, "old owner snooped again after its forward-owned");
      end else begin
        expect_state(b, line, ST_S);
        if (round == 0) expect_flushed(line);
        else check(sph_model_check_idle() == 0, "a clean line is stale in memory");
        expect_clean_write(c, line, a);
      end
      agent_op(b, CMD_LOAD, line);
    end
  endtask

  static task test_race_forward_then_evict();
    int a = 0;
    int b = 1;
    int c = 2;
    int first_reader = 3;
    int readers = NUM_PORTS > 8 ? 6 : NUM_PORTS - first_reader;

    // Rounds: E or M owner, fetch-owned then flush or fetch-shared then drop
    for (int round = 0; round < 4; round++) begin
      longint line = line_of(31, round + 1);
      bit dirty = round[0];
      bit owned = !round[1];

      if (dirty) agent_op(a, CMD_STORE, line);
      else agent_op(a, CMD_LOAD, line);
      wait_quiet();
      u_fabric.hold(CH_RSP_IN, a);
      clear_watch(line);
      agent_op(b, owned ? CMD_STORE : CMD_LOAD, line);
      command(b, CMD_WAIT_IDLE);
      wait_agent(b);
      while (u_fabric.pending(CH_RSP_IN, b, -1, int'(RIN_DONE_ACK)) != 0) @(posedge clk);
      agent_op(b, CMD_EVICT, line);
      check(u_fabric.pending(CH_RSP_IN, a, -1, int'(RIN_FWD_DONE)) == 1,
            "forward-done reached the home before the requester's eviction");
      u_fabric.release_hold(CH_RSP_IN, a);
      wait_quiet();
      check(completions_to(b) == 1, $sformatf("agent %0d got %0d completions", b, completions_to(b)));
      expect_state(b, line, ST_I);

      if (owned) begin
        // Nobody is listed, so the next reader gets an E fill of the flushed data
        expect_state(a, line, ST_I);
        expect_flushed(line);
        clear_watch(line);
        agent_op(c, CMD_LOAD, line);
        wait_quiet();
        check(snoops_total() == 0, $sformatf("read after the race sent %0d snoops", snoops_total()));
        check(completions_to(c) == 1 &&
              u_monitor.watch_completions[completion_of(c)].op == int'(DOUT_FILL),
              "read after the race not served by a fill");
        expect_state(c, line, ST_E);
      end else begin
        // Readers take the entry into count mode in the large build, then a writer
        expect_held(a, line);
        for (int r = 0; r < readers; r++) agent_op(first_reader + r, CMD_LOAD, line);
        expect_clean_write(c, line, NUM_PORTS > 8 ? -1 : b);
      end
    end
  endtask

  static task test_race_unsnooped_sharer_drop();
    int a = 0;
    int b = 1;
    int c = 2;
    int first_sharer = 3;

    // One sharer in pointer mode, and six for count mode in the large build
    for (int sharers = 1; sharers <= (NUM_PORTS > 8 ? 6 : 1); sharers += 5) begin
      for (int dropper = 0; dropper < 2; dropper++) begin
        longint line = line_of(32, sharers * 2 + dropper);
        int leaving = dropper == 0 ? first_sharer : b;

        // O owner with its sharers, fetch-shared forwarded, forward-done held
        agent_op(a, CMD_STORE, line);
        for (int s = 0; s < sharers; s++) agent_op(first_sharer + s, CMD_LOAD, line);
        wait_quiet();
        u_fabric.hold(CH_RSP_IN, a);
        if (dropper == 1) u_fabric.hold(CH_RSP_IN, b);
        clear_watch(line);
        command(b, CMD_START_LOAD, line);
        wait_pending(CH_RSP_IN, a, -1, int'(RIN_FWD_DONE), "forward-done in the fabric");
        if (dropper == 1) begin
          command(b, CMD_WAIT_IDLE);
          wait_agent(b);
          wait_pending(CH_RSP_IN, b, -1, int'(RIN_DONE_ACK), "done-ack in the fabric");
        end

        // Either a sharer nobody snooped or the requester drops
        agent_op(leaving, CMD_EVICT, line);
        check(snoops_to(leaving) == 0, $sformatf("agent %0d was snooped by the read", leaving));
        repeat (20) @(posedge clk);
        u_fabric.release_hold(CH_RSP_IN, a);
        if (dropper == 1) begin
          repeat (20) @(posedge clk);
          u_fabric.release_hold(CH_RSP_IN, b);
        end
        wait_quiet();
        check(completions_to(b) == 1, $sformatf("agent %0d got %0d completions", b, completions_to(b)));
        expect_state(leaving, line, ST_I);
        expect_state(a, line, ST_O);

        expect_clean_write(c, line, sharers == 1 ? leaving : -1);
        for (int s = 0; s < sharers; s++) expect_state(first_sharer + s, line, ST_I);
      end
    end
  endtask

  // Victim and hand-off helpers
  static task hold_all(channel_e channel, bit enable);
    for (int a = 0; a < NUM_PORTS; a++) begin
      if (enable) u_fabric.hold(channel, a);
      else u_fabric.release_hold(channel, a);
    end
  endtask

  static task get_version(int agent_id, longint line, output longint version);
    agent_op(agent_id, CMD_VERSION, line);
    version = agent_version[agent_id];
  endtask

  static task expect_memory(longint line, longint version);
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] data = u_mem.read_line(line);
    check(longint'(data[63:0]) == version,
          $sformatf("line 0x%0h holds version %0d in memory, expected %0d", line, data[63:0], version));
  endtask

  // Each way of the set gets a dirty line, way k owned by agent first_owner + k
  static task fill_set_dirty(int set, int first_owner);
    for (int k = 0; k < SET_WAYS; k++) agent_op((first_owner + k) % NUM_PORTS, CMD_STORE, set_line(set, k + 1));
  endtask

  static task wait_slot_snoop(output int dst, output longint line, output int op, input string what,
                              input int timeout = 4000);
    int waited = 0;
    while (!u_fabric.slot_snoop(dst, line, op)) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) $fatal(1, "%s: no %s after %0d cycles", test_name, what, timeout);
    end
  endtask

  static task wait_fabric_count(channel_e channel, int op, int count, string what, int timeout = 4000);
    int waited = 0;
    while (u_fabric.pending(channel, -1, -1, op) < count) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        $fatal(1, "%s: %0d of %0d %s after %0d cycles", test_name, u_fabric.pending(channel, -1, -1, op), count,
               what, timeout);
      end
    end
  endtask

  static function int slot_snoops_of(longint line, int op = -1);
    int count = 0;
    if (!snoop_log.exists(line)) return 0;
    foreach (snoop_log[line][i]) begin
      if (hid_is_slot(hid_t'(snoop_log[line][i].hid)) && (op < 0 || int'(snoop_log[line][i].op) == op)) count++;
    end
    return count;
  endfunction

  // Lines of the set held by any cache; the filter can track no more than its ways
  static function int cached_in_set(int set, int tags);
    int count = 0;
    for (int tag = 1; tag <= tags; tag++) begin
      if (sph_model_holders(set_line(set, tag)) > 0) count++;
    end
    return count;
  endfunction

  static function int slot_snoops_in_set(int set, int tags);
    int count = 0;
    for (int tag = 1; tag <= tags; tag++) count += slot_snoops_of(set_line(set, tag));
    return count;
  endfunction

  // Every cache gives its lines back, after which memory must hold the last version of every line
  static task drain_caches();
    traffic_off();
    wait_all_idle();
    for (int a = 0; a < NUM_PORTS; a++) command(a, CMD_EVICT_ALL);
    wait_quiet();
    check(sph_model_check_idle() == 0, "memory is stale after every cache gave its lines back");
  endtask

  // Back-invalidation
  static task test_victim_under_load();
    int lines = 2 * (SET_WAYS + 8);
    int cycles = plusarg_int("CYCLES", NUM_PORTS > 8 ? 6000 : 10000);
    int set = 'h2c5;
    longint stride = longint'(1) << (TAG_SHIFT - 1);

    // Two sets with ways + 8 lines each, since the stride flips the top index bit
    u_fabric.configure(random_fabric(plusarg_int("DELAY", 16)));
    u_mem.configure(random_memory());
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(0, lines);
      knobs[a].line_base = set_line(set, 1);
      knobs[a].line_stride = stride;
      knobs[a].pct_load = 50;
      knobs[a].pct_store = 35;
      knobs[a].pct_evict = 5;
      knobs[a].think_max = 4;
      knobs[a].capacity = NUM_PORTS > 8 ? 4 : 6;
      command(a, CMD_CONFIGURE);
    end
    repeat (cycles) @(posedge clk);
    traffic_off();
    wait_all_idle();
    $display("%s: %0d snoops from back-invalidation slots, %0d of them answered with dirty data", test_name,
             slot_snoops, slot_dirty_answers);
    check(slot_snoops > 0, "no victim was taken");
    check(slot_dirty_answers > 0, "no victim had a dirty owner");

    for (int k = 0; k < lines; k++) command(k % NUM_PORTS, CMD_LOAD, set_line(set, 1) + longint'(k) * stride);
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
    drain_caches();
  endtask

  static task test_victim_dirty_waiting_request();
    for (int round = 0; round < 2; round++) begin
      int set = 'h3d6 + round;
      int requester = SET_WAYS % NUM_PORTS;
      int owner;
      int waiter;
      int op;
      longint victim;
      longint version;

      u_fabric.configure(random_fabric(4));
      u_mem.configure(random_memory());
      fill_set_dirty(set, 0);
      wait_quiet();
      clear_snoop_log();

      // Recalls stay in the fabric, so the slot stays busy while a request for its line arrives
      hold_all(CH_SNP, 1'b1);
      command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
      wait_slot_snoop(owner, victim, op, "snoop of a victim");
      check(op == int'(SNP_RECALL), $sformatf("dirty victim got %0d, not a recall", op));
      get_version(owner, victim, version);
      check(version >= 0, $sformatf("agent %0d holds no copy of victim 0x%0h", owner, victim));
      waiter = (owner + 1) % NUM_PORTS;
      command(waiter, round == 0 ? CMD_START_LOAD : CMD_START_STORE, victim);
      repeat (100) @(posedge clk);
      expect_state(waiter, victim, ST_I);
      hold_all(CH_SNP, 1'b0);
      wait_quiet();

      $display("%s: victim 0x%0h of agent %0d written back at version %0d, agent %0d waited for it", test_name,
               victim, owner, version, waiter);
      expect_state(owner, victim, ST_I);
      expect_state(waiter, victim, round == 0 ? ST_E : ST_M);
      expect_memory(victim, version);
      check(slot_snoops_of(victim) == 1, $sformatf("victim snooped %0d times", slot_snoops_of(victim)));
      check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
            $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + 1), SET_WAYS));
    end
    drain_caches();
  endtask

  static task test_victim_races_upgrade();
    int a = 0;
    int b = 1;
    int requester = 2;

    // Round 0: the upgrade crosses the kill; round 1: the store follows the kill as a fetch-owned
    for (int round = 0; round < 2; round++) begin
      int set = 'h4e7 + round;
      longint line = set_line(set, 1);

      // The only way without an owner is the victim
      agent_op(a, CMD_LOAD, line);
      agent_op(b, CMD_LOAD, line);
      expect_state(a, line, ST_S);
      expect_state(b, line, ST_S);
      for (int k = 2; k <= SET_WAYS; k++) agent_op(2 + (k - 2) % (NUM_PORTS - 2), CMD_STORE, set_line(set, k));
      wait_quiet();
      clear_snoop_log();

      if (round == 0) u_fabric.hold(CH_SNP, a);
      u_fabric.hold(CH_SNP, b);
      clear_watch(line);
      command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
      wait_pending(CH_SNP, b, line, -1, "kill of the victim's sharer");
      if (round == 0) begin
        wait_pending(CH_SNP, a, line, -1, "kill of the upgrading sharer");
      end else begin
        while (u_fabric.pending(CH_SNP, a, line) != 0) @(posedge clk);
        repeat (10) @(posedge clk);
        expect_state(a, line, ST_I);
      end
      command(a, CMD_START_STORE, line);
      repeat (80) @(posedge clk);
      check(completions_to(a) == 0, "the store went ahead of the back-invalidation");
      u_fabric.release_hold(CH_SNP, a);
      u_fabric.release_hold(CH_SNP, b);
      wait_quiet();

      expect_state(a, line, ST_M);
      expect_state(b, line, ST_I);
      check(completions_to(a) == 1, $sformatf("agent %0d got %0d completions", a, completions_to(a)));
      if (completion_of(a) >= 0) begin
        check(u_monitor.watch_completions[completion_of(a)].op == int'(DOUT_FILL),
              "store after the back-invalidation was not served by a fill");
      end
      check(slot_snoops_of(line) == 2 && slot_snoops_of(line, int'(SNP_KILL)) == 2,
            $sformatf("victim with two sharers got %0d slot snoops, %0d kills", slot_snoops_of(line),
                      slot_snoops_of(line, int'(SNP_KILL))));
      check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
            $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + 1), SET_WAYS));
    end
    drain_caches();
  endtask

  static task test_victim_count_mode();
    int set = 'h5f8;
    longint line = set_line(set, 1);
    int requester = 21;
    int waiter = 22;

    if (NUM_PORTS <= 8) $fatal(1, "%s needs the large build", test_name);

    // Six sharers and no owner put the victim in count mode
    for (int s = 0; s < 6; s++) agent_op(s, CMD_LOAD, line);
    for (int k = 2; k <= SET_WAYS; k++) agent_op(6 + (k - 2), CMD_STORE, set_line(set, k));
    wait_quiet();
    clear_snoop_log();

    u_fabric.hold(CH_SNP, 0);
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    wait_pending(CH_SNP, 0, line, int'(SNP_KILL_ALL), "kill-all of the count-mode victim");
    command(waiter, CMD_START_LOAD, line);
    repeat (80) @(posedge clk);
    expect_state(waiter, line, ST_I);
    u_fabric.release_hold(CH_SNP, 0);
    wait_quiet();

    $display("%s: victim 0x%0h got %0d kill-all snoops", test_name, line, slot_snoops_of(line, int'(SNP_KILL_ALL)));
    check(slot_snoops_of(line, int'(SNP_KILL_ALL)) == NUM_PORTS && slot_snoops_of(line) == NUM_PORTS,
          $sformatf("count-mode victim without owner got %0d slot snoops, %0d kill-all, expected %0d kill-all",
                    slot_snoops_of(line), slot_snoops_of(line, int'(SNP_KILL_ALL)), NUM_PORTS));
    for (int s = 0; s < 6; s++) expect_state(s, line, ST_I);
    expect_state(waiter, line, ST_E);
    check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
          $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + 1), SET_WAYS));
    drain_caches();
  endtask

  static task test_victim_writeback_crosses_recall();
    // Round 0: the flush reaches the slot before the recall reaches the owner.
    // Round 1: the recall reaches the owner while its flush is still in the fabric.
    for (int round = 0; round < 2; round++) begin
      int set = 'h6c8 + round;
      int requester = SET_WAYS % NUM_PORTS;
      int owner;
      int op;
      longint victim;
      longint version;

      u_fabric.configure(random_fabric(4));
      fill_set_dirty(set, 0);
      wait_quiet();
      clear_snoop_log();

      hold_all(CH_SNP, 1'b1);
      command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
      wait_slot_snoop(owner, victim, op, "recall of a victim");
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
        check(u_monitor.open_snoops(owner) == 1, "owner answered the recall before its drop-ack");
        u_fabric.release_hold(CH_DAT_IN, owner);
      end
      wait_quiet();

      $display("%s: agent %0d flushed victim 0x%0h at version %0d across the recall", test_name, owner, victim,
               version);
      expect_state(owner, victim, ST_I);
      expect_memory(victim, version);
      check(sph_model_check_idle() == 0, "a clean line is stale in memory");
      agent_op((owner + 2) % NUM_PORTS, CMD_LOAD, victim);
      check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
            $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + 1), SET_WAYS));
    end
    drain_caches();
  endtask

  static task test_victim_all_slots_busy();
    int set = 'h7a9;
    int misses = NUM_BI_SLOTS + 1;
    int served = 0;

    u_fabric.configure(random_fabric(4));
    fill_set_dirty(set, 0);
    wait_quiet();
    clear_snoop_log();

    // Owners answer no recall until released, so the slots stay busy
    u_fabric.hold_op(CH_SNP, int'(SNP_RECALL));
    for (int i = 0; i < misses; i++) command((SET_WAYS + i) % NUM_PORTS, CMD_START_LOAD, set_line(set, SET_WAYS + 1 + i));
    wait_fabric_count(CH_SNP, int'(SNP_RECALL), NUM_BI_SLOTS, "recalls from busy slots");
    repeat (300) @(posedge clk);
    for (int i = 0; i < misses; i++) begin
      state_e state;
      get_state((SET_WAYS + i) % NUM_PORTS, set_line(set, SET_WAYS + 1 + i), state);
      if (state != ST_I) served++;
    end
    $display("%s: %0d recalls held, %0d of %0d misses served", test_name,
             u_fabric.pending(CH_SNP, -1, -1, int'(SNP_RECALL)), served, misses);
    check(u_fabric.pending(CH_SNP, -1, -1, int'(SNP_RECALL)) == NUM_BI_SLOTS,
          $sformatf("%0d recalls out with %0d slots", u_fabric.pending(CH_SNP, -1, -1, int'(SNP_RECALL)),
                    NUM_BI_SLOTS));
    check(served < misses, "every miss was served while all slots were busy");
    u_fabric.release_op(CH_SNP, int'(SNP_RECALL));
    wait_quiet();

    check(slot_snoops_in_set(set, SET_WAYS + misses) == misses,
          $sformatf("%0d slot snoops for %0d victims", slot_snoops_in_set(set, SET_WAYS + misses), misses));
    check(cached_in_set(set, SET_WAYS + misses) == SET_WAYS,
          $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + misses), SET_WAYS));
    drain_caches();
  endtask

  static task test_victim_all_ways_busy();
    int set = 'h0ba;
    int fetcher_offset = NUM_PORTS > SET_WAYS ? SET_WAYS : 1;
    int requester = NUM_PORTS - 1;

    u_fabric.configure(random_fabric(4));
    fill_set_dirty(set, 0);
    wait_quiet();
    clear_snoop_log();

    // Every way is held by a tracker waiting for its owner's forward
    hold_all(CH_SNP, 1'b1);
    for (int k = 0; k < SET_WAYS; k++) command((k + fetcher_offset) % NUM_PORTS, CMD_START_STORE, set_line(set, k + 1));
    wait_fabric_count(CH_SNP, int'(SNP_FWD_OWNED), SET_WAYS, "forwards of the set's lines");
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    repeat (200) @(posedge clk);
    expect_state(requester, set_line(set, SET_WAYS + 1), ST_I);
    check(slot_snoops_in_set(set, SET_WAYS) == 0, "a busy way was taken as a victim");
    hold_all(CH_SNP, 1'b0);
    wait_quiet();

    expect_held(requester, set_line(set, SET_WAYS + 1));
    check(slot_snoops_in_set(set, SET_WAYS + 1) == 1,
          $sformatf("%0d slot snoops for one victim", slot_snoops_in_set(set, SET_WAYS + 1)));
    check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
          $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + 1), SET_WAYS));
    drain_caches();
  endtask

  // Tracker hand-off
  static task test_hammer_fetch_owned();
    fabric_knobs_t fabric_knobs = fabric_default_knobs();
    int cycles = plusarg_int("CYCLES", 5000);
    int forwards;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fabric_knobs.delay_min[c] = 4;
      fabric_knobs.delay_max[c] = 4;
    end
    u_fabric.configure(fabric_knobs);
    u_mem.configure(random_memory());
    u_monitor.hammer_check = 1'b1;
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(44, 1);
      knobs[a].max_outstanding = 1;
      knobs[a].think_max = 2;
      knobs[a].pct_load = 0;
      knobs[a].pct_store = 100;
      knobs[a].pct_evict = 0;
      command(a, CMD_CONFIGURE);
    end
    repeat (cycles) @(posedge clk);
    traffic_off();
    wait_all_idle();
    forwards = u_monitor.snoop_op_count[SNP_FWD_OWNED];
    $display("%s: %0d requests, %0d forward-owned, at most %0d served ahead of one, at most %0d retries of one",
             test_name, u_monitor.requests_seen, forwards, u_monitor.max_served_ahead, u_monitor.max_retries);
    check(u_monitor.max_served_ahead <= NUM_PORTS - 1, "served out of arrival order");
    check(u_monitor.max_retries <= 1, "a request was retried twice");
    check(2 * forwards >= int'(u_monitor.requests_seen), "fewer forwards than every other request");
    for (int a = 0; a < NUM_PORTS; a++) begin
      check(agent_stores[a] > 0, $sformatf("agent %0d made no progress", a));
    end
  endtask

  static task test_forward_done_ack_table_full();
    int owner = NUM_PORTS - 1;
    int reader = NUM_PORTS - 2;
    int writer = NUM_PORTS - 3;
    longint line = line_of(40, 1);
    longint free_line = line_of(40, 2);
    snoop_record_t forward;

    agent_op(owner, CMD_STORE, line);
    agent_op(owner, CMD_STORE, free_line);
    wait_quiet();

    // Completions whose done-acks stay in the fabric take every entry of the table
    for (int f = 0; f < DONE_ACKS; f++) begin
      u_fabric.hold(CH_RSP_IN, f);
      command(f, CMD_START_LOAD, line_of(40, 16 + f));
    end
    wait_fabric_count(CH_RSP_IN, int'(RIN_DONE_ACK), DONE_ACKS, "held done-acks");
    check(done_ack_named.num() == DONE_ACKS,
          $sformatf("%0d done-ack entries named by %0d completions", done_ack_named.num(), DONE_ACKS));
    clear_snoop_log();
    agent_op(reader, CMD_LOAD, line);
    command(reader, CMD_WAIT_IDLE);
    wait_agent(reader);
    check(snoop_log.exists(line) && snoop_log[line].size() == 1, "one forward for the read");
    forward = snoop_log[line][0];
    $display("%s: forward with the table full from home id %0d names %0d for the done-ack", test_name, forward.hid,
             forward.ack_hid);
    check(forward.op == SNP_FWD_SHARED && forward.ack_hid == forward.hid,
          "forward issued with the done-ack table full does not name its tracker");
    for (int f = 0; f < DONE_ACKS; f++) u_fabric.release_hold(CH_RSP_IN, f);
    wait_quiet();
    expect_state(owner, line, ST_O);
    expect_state(reader, line, ST_S);
    expect_clean_write(writer, line, -1);

    // With entries free the forward names one of them
    clear_snoop_log();
    agent_op(reader, CMD_LOAD, free_line);
    wait_quiet();
    check(snoop_log.exists(free_line) && snoop_log[free_line].size() == 1, "one forward for the second read");
    forward = snoop_log[free_line][0];
    check(hid_is_done_ack(hid_t'(forward.ack_hid)),
          $sformatf("forward with free entries names home id %0d for the done-ack", forward.ack_hid));
    for (int f = 0; f < DONE_ACKS; f++) agent_op(f, CMD_LOAD, line);
  endtask

  static task test_writeback_crosses_forward_slow_bresp();
    int a = 0;
    int b = 1;
    int c = 2;

    // Round 0: forward-owned and a later fetch-shared; round 1: forward-shared and a later fetch-owned
    for (int round = 0; round < 2; round++) begin
      longint line = line_of(41, round + 1);
      longint reader_cycle;

      agent_op(a, CMD_STORE, line);
      wait_quiet();
      u_mem.slow_line(line, 400);
      u_fabric.hold(CH_SNP, a);
      command(b, round == 0 ? CMD_START_STORE : CMD_START_LOAD, line);
      wait_pending(CH_SNP, a, line, round == 0 ? int'(SNP_FWD_OWNED) : int'(SNP_FWD_SHARED), "forward to the owner");
      agent_op(a, CMD_EVICT, line);
      u_fabric.release_hold(CH_SNP, a);
      command(b, CMD_WAIT_IDLE);
      wait_agent(b);

      // The reader asks while the flush's write response is still due
      reader_cycle = cycle;
      command(c, round == 0 ? CMD_START_LOAD : CMD_START_STORE, line);
      wait_quiet();
      $display("%s: round %0d reader sent its request %0d cycles before the write response", test_name, round,
               u_mem.last_b_cycle.exists(line) ? u_mem.last_b_cycle[line] - reader_cycle : -1);
      u_mem.slow_line(line, 0);

      expect_state(a, line, ST_I);
      expect_memory(line, u_monitor.flush_version[line]);
      if (round == 0) begin
        expect_state(b, line, ST_O);
        expect_state(c, line, ST_S);
      end else begin
        expect_state(b, line, ST_I);
        expect_state(c, line, ST_M);
      end
    end
  endtask

  static task test_done_ack_ways_then_miss();
    int set = 'h1cb;
    int requester = SET_WAYS % NUM_PORTS;
    int named;

    // Every way is held by a line whose done-ack stays in the fabric
    u_fabric.hold_op(CH_RSP_IN, int'(RIN_DONE_ACK));
    for (int k = 0; k < SET_WAYS; k++) command(k % NUM_PORTS, CMD_START_LOAD, set_line(set, k + 1));
    wait_fabric_count(CH_RSP_IN, int'(RIN_DONE_ACK), SET_WAYS, "held done-acks");
    repeat (50) @(posedge clk);
    named = done_ack_named.num();
    check(named == (SET_WAYS < DONE_ACKS ? SET_WAYS : DONE_ACKS),
          $sformatf("%0d of %0d fills named a done-ack entry", named, SET_WAYS));
    clear_snoop_log();
    command(requester, CMD_START_LOAD, set_line(set, SET_WAYS + 1));
    repeat (200) @(posedge clk);
    expect_state(requester, set_line(set, SET_WAYS + 1), ST_I);
    check(slot_snoops_in_set(set, SET_WAYS) == 0, "a way held for a done-ack was taken as a victim");
    u_fabric.release_op(CH_RSP_IN, int'(RIN_DONE_ACK));
    wait_quiet();

    $display("%s: %0d ways held by done-ack entries, miss served after the acks", test_name, named);
    expect_held(requester, set_line(set, SET_WAYS + 1));
    check(slot_snoops_in_set(set, SET_WAYS + 1) == 1,
          $sformatf("%0d slot snoops for one victim", slot_snoops_in_set(set, SET_WAYS + 1)));
    check(cached_in_set(set, SET_WAYS + 1) == SET_WAYS,
          $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, SET_WAYS + 1), SET_WAYS));
    drain_caches();
  endtask

  static task test_fills_stalled_on_credits();
    fabric_knobs_t fabric_knobs = fabric_default_knobs();
    mem_knobs_t mem_knobs = mem_default_knobs();
    int cycles = plusarg_int("CYCLES", 4000);
    int elapsed = 0;
    int stalls = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fabric_knobs.delay_min[c] = 4;
      fabric_knobs.delay_max[c] = 4;
    end
    fabric_knobs.snp_credit_limit = 31;
    fabric_knobs.rsp_credit_limit = 31;
    fabric_knobs.dat_credit_limit = 2;
    u_fabric.configure(fabric_knobs);
    mem_knobs.latency_min = 20;
    mem_knobs.latency_max = 40;
    u_mem.configure(mem_knobs);

    // The two-flit data buffer is given at link-up
    reset_all(4, 1'b0);
    wait_link_up();
    data_buffer_peak = 0;
    data_flits_probed = 0;
    data_buffer_probe_on = 1'b1;
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(45, 1 << 16);
      knobs[a].max_outstanding = 3;
      knobs[a].pct_load = 75;
      knobs[a].pct_store = 25;
      knobs[a].pct_evict = 0;
      knobs[a].think_max = 0;
      knobs[a].capacity = 16;
      command(a, CMD_CONFIGURE);
    end

    // Data credits come back in bursts
    while (elapsed < cycles) begin
      int pause = urange(20, 120);
      int run = urange(20, 200);
      u_fabric.withhold_credits(CH_DAT_OUT, 1'b1);
      repeat (pause) @(posedge clk);
      u_fabric.withhold_credits(CH_DAT_OUT, 1'b0);
      repeat (run) @(posedge clk);
      elapsed += pause + run;
      stalls++;
    end
    traffic_off();
    wait_quiet();
    data_buffer_probe_on = 1'b0;
    $display("%s: %0d credit stalls, %0d requests", test_name, stalls, u_monitor.requests_seen);
    $display("%s: %0d data flits with at most %0d data credits held or data flits in the fabric", test_name,
             data_flits_probed, data_buffer_peak);
    check(data_buffer_peak == 2,
          $sformatf("data credits held and data flits in the fabric reached %0d, limit 2", data_buffer_peak));
  endtask

  static task test_own_evict_overtakes_done_ack();
    int a = 0;
    int b = 1;
    int c = 2;

    // Kinds: E fill then drop, M fill then flush, forwarded M then flush; early and late evictions
    for (int round = 0; round < 6; round++) begin
      longint line = line_of(43, round + 1);
      int kind = round % 3;
      int gap = (round / 3) * 30;

      if (kind == 2) agent_op(a, CMD_STORE, line);
      wait_quiet();
      u_fabric.hold(CH_RSP_IN, b);
      agent_op(b, kind == 0 ? CMD_LOAD : CMD_STORE, line);
      wait_pending(CH_RSP_IN, b, -1, int'(RIN_DONE_ACK), "done-ack in the fabric");
      repeat (gap) @(posedge clk);
      agent_op(b, CMD_EVICT, line);
      check(u_fabric.pending(CH_RSP_IN, b, -1, int'(RIN_DONE_ACK)) == 1, "done-ack left before the eviction");
      u_fabric.release_hold(CH_RSP_IN, b);
      wait_quiet();

      expect_state(b, line, ST_I);
      if (kind != 0) expect_flushed(line);
      expect_clean_write(c, line, b);
      check(snoops_total() == 0, $sformatf("write after the eviction sent %0d snoops", snoops_total()));
    end
  endtask

  // The snoop link out of credits for a long stretch, with two snoop jobs
  // waiting behind it. Requests that need no snoop, evictions and completions
  // must go on meanwhile, and the waiting snoops leave in job order.
  static task test_snoop_credits_withheld();
    fabric_knobs_t fabric_knobs = random_fabric(4);
    int writer = NUM_PORTS - 1;
    int second_writer = NUM_PORTS - 2;
    int flusher = 4;
    int dropper = 5;
    int sharers = NUM_PORTS - 2;
    int cold = int'(sph_cfg_pkg::NUM_TRACKERS) + 8;
    longint shared_line = line_of(82, 1);
    longint second_line = line_of(82, 2);
    longint owned_line = line_of(82, 3);
    longint dropped_line = line_of(82, 4);
    longint burn_line = line_of(82, 5);
    int unsigned snoops_stalled;
    int waited;
    longint last_first_job;
    longint first_second_job;
    logic [AXI_DATA_W*BEATS_PER_LINE-1:0] memory_data;

    fabric_knobs.snp_credit_limit = 2;
    u_fabric.configure(fabric_knobs);
    u_mem.configure(random_memory());
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = default_knobs();
      knobs[a].capacity = 256;
      command(a, CMD_CONFIGURE);
    end

    // Holders: every agent but the two writers shares the first line, agents
    // 2 and 3 the second, the flusher owns a line in M and the dropper in E
    for (int a = 0; a < sharers; a++) agent_op(a, CMD_LOAD, shared_line);
    agent_op(2, CMD_LOAD, second_line);
    agent_op(3, CMD_LOAD, second_line);
    agent_op(flusher, CMD_STORE, owned_line);
    agent_op(dropper, CMD_LOAD, dropped_line);
    wait_quiet();
    clear_snoop_log();

    // No more credits come back, and forwards between the two writers spend
    // the ones the slice holds
    u_fabric.withhold_credits(CH_SNP, 1'b1);
    repeat (2) @(posedge clk);
    agent_op(writer, CMD_STORE, burn_line);
    for (int round = 0; u_fabric.snp_given > 0; round++) begin
      check(round < 64, $sformatf("the slice still holds %0d snoop credits", u_fabric.snp_given));
      agent_op(round % 2 == 0 ? second_writer : writer, CMD_STORE, burn_line);
    end

    // The first write cannot send a snoop
    clear_watch(shared_line);
    command(writer, CMD_START_STORE, shared_line);
    wait_agent(writer);
    repeat (300) @(posedge clk);
    check(snoops_total() == 0, $sformatf("%0d snoops of the first write left without credits", snoops_total()));
    command(second_writer, CMD_START_STORE, second_line);
    wait_agent(second_writer);
    repeat (100) @(posedge clk);
    snoops_stalled = u_monitor.snoops_seen;

    // Work that needs no snoop goes on: cold fetches past the trackers, a flush and a drop
    for (int k = 0; k < cold; k++) command(k % sharers, CMD_START_LOAD, line_of(83, k));
    command(flusher, CMD_EVICT, owned_line);
    command(dropper, CMD_EVICT, dropped_line);
    for (int a = 0; a < sharers; a++) command(a, CMD_WAIT_IDLE);
    for (int a = 0; a < sharers; a++) wait_agent(a, 8000);
    check(u_monitor.snoops_seen == snoops_stalled,
          $sformatf("%0d snoops left while the link had no credits", u_monitor.snoops_seen - snoops_stalled));
    check(completions_to(writer) == 0, "the first write completed before its snoops were answered");
    for (int k = 0; k < cold; k++) expect_held(k % sharers, line_of(83, k));
    expect_state(flusher, owned_line, ST_I);
    expect_state(dropper, dropped_line, ST_I);
    waited = 0;
    while (!u_mem.last_b_cycle.exists(owned_line)) begin
      @(posedge clk);
      waited++;
      check(waited < 4000, "the flush was not written to memory while snoops waited");
    end
    memory_data = u_mem.read_line(owned_line);
    check(longint'(memory_data[63:0]) == u_monitor.flush_version[owned_line], "memory does not hold the flushed data");
    $display("%s: %0d cold fetches, a flush and a drop served while both writes waited for snoop credits",
             test_name, cold);

    // Credits again: both writes complete, the first job's snoops ahead of the second's
    u_fabric.withhold_credits(CH_SNP, 1'b0);
    wait_quiet();
    expect_state(writer, shared_line, ST_M);
    expect_state(second_writer, second_line, ST_M);
    check(completions_to(writer) == 1, "the first write did not complete once");
    check(holders_at(writer) == sharers,
          $sformatf("first write completed after %0d holder answers, %0d holders", holders_at(writer), sharers));
    for (int a = 0; a < sharers; a++) expect_state(a, shared_line, ST_I);
    last_first_job = snoop_log[shared_line][snoop_log[shared_line].size()-1].cycle;
    first_second_job = snoop_log[second_line][0].cycle;
    check(last_first_job < first_second_job,
          $sformatf("a snoop of the second write left at cycle %0d, before the first write's last at %0d",
                    first_second_job, last_first_job));
  endtask

  // A snoop answered late must still land before its target takes the line
  // again. A forward is overtaken by its owner's drop-ack and the owner asks
  // again, and in the large build a count-mode kill-all to a non-holder is
  // held past the writer's completion before that agent asks for the line.
  static task test_race_late_snoop_next_copy();
    int a = 0;
    int b = 1;
    int c = 2;
    int writer = 7 % NUM_PORTS;
    int late = 20 % NUM_PORTS;
    int second_writer = 9 % NUM_PORTS;
    longint line = line_of(180, 1);
    longint count_line = line_of(180, 2);

    // Forward to an M owner, which flushes and asks again before the forward arrives
    agent_op(a, CMD_STORE, line);
    wait_quiet();
    u_fabric.hold(CH_SNP, a);
    clear_watch(line);
    command(b, CMD_START_LOAD, line);
    wait_pending(CH_SNP, a, line, int'(SNP_FWD_SHARED), "forward to the owner");
    agent_op(a, CMD_EVICT, line);
    command(a, CMD_START_LOAD, line);
    repeat (60) @(posedge clk);
    check(completions_to(a) == 0, "the old owner's new request was served before it answered the forward");
    u_fabric.release_hold(CH_SNP, a);
    wait_quiet();
    check(completions_to(a) == 1 && completions_to(b) == 1,
          $sformatf("requester got %0d completions and old owner %0d", completions_to(b), completions_to(a)));
    expect_held(a, line);
    expect_held(b, line);
    expect_clean_write(c, line, -1);

    if (NUM_PORTS <= 8) return;

    // Count mode: six sharers, a writer, and a kill-all held on its way to a non-holder
    for (int s = 0; s < 6; s++) agent_op(s, CMD_LOAD, count_line);
    wait_quiet();
    u_fabric.hold(CH_SNP, late);
    clear_watch(count_line);
    agent_op(writer, CMD_STORE, count_line);
    check(u_fabric.pending(CH_SNP, late, count_line, int'(SNP_KILL_ALL)) == 1,
          "kill-all to the non-holder left the fabric before the writer's completion");
    command(late, CMD_START_LOAD, count_line);
    repeat (80) @(posedge clk);
    check(completions_to(late) == 0, "a request was served while a kill-all of its line was unanswered");
    u_fabric.release_hold(CH_SNP, late);
    wait_quiet();
    check(completions_to(writer) == 1 && completions_to(late) == 1,
          $sformatf("writer got %0d completions and late reader %0d", completions_to(writer),
                    completions_to(late)));
    expect_held(late, count_line);
    expect_held(writer, count_line);
    for (int s = 0; s < 6; s++) expect_state(s, count_line, ST_I);
    expect_clean_write(second_writer, count_line, -1);
  endtask

endclass

// Test selection. Every test runs from its own initial block, so that no
// process holds the code of every test.
event tests_start;
bit   test_known;

`define SPH_TB_TEST(name, call) \
  initial begin \
    @(tests_start); \
    if (test_name == name) begin \
      test_known = 1'b1; \
      call; \
      TopTests::finish_test(); \
    end \
  end

`SPH_TB_TEST("smoke", TopTests::test_smoke())
`SPH_TB_TEST("random_mix", TopTests::test_random_mix())
`SPH_TB_TEST("latency_idle", TopTests::test_latency_idle())
`SPH_TB_TEST("hammer_one_line", TopTests::test_hammer_one_line())
`SPH_TB_TEST("credit_exhaustion_snoop", TopTests::test_credit_exhaustion_snoop())
`SPH_TB_TEST("retry_resend", TopTests::test_retry_resend())
`SPH_TB_TEST("resend_before_retry", TopTests::test_resend_before_retry())
`SPH_TB_TEST("reset_mid_traffic", TopTests::test_reset_mid_traffic())
`SPH_TB_TEST("throughput_uniform", TopTests::test_throughput_uniform())
`SPH_TB_TEST("throughput_overload", TopTests::test_throughput_overload())
`SPH_TB_TEST("race_evict_vs_forward_shared", TopTests::test_race_evict_vs_forward(1'b0))
`SPH_TB_TEST("race_evict_vs_forward_owned", TopTests::test_race_evict_vs_forward(1'b1))
`SPH_TB_TEST("race_flush_vs_snoop", TopTests::test_race_flush_vs_snoop())
`SPH_TB_TEST("race_flush_after_spec_read", TopTests::test_race_flush_after_spec_read())
`SPH_TB_TEST("race_upgrade_loses", TopTests::test_race_upgrade_loses())
`SPH_TB_TEST("race_snoop_with_pending_request", TopTests::test_race_snoop_with_pending_request())
`SPH_TB_TEST("race_snoop_overtaken_by_drop_ack", TopTests::test_race_snoop_overtaken_by_drop_ack())
`SPH_TB_TEST("race_evict_before_lookup", TopTests::test_race_evict_before_lookup())
`SPH_TB_TEST("race_spec_read_after_forward", TopTests::test_race_spec_read_after_forward())
`SPH_TB_TEST("upgrade_from_owner", TopTests::test_upgrade_from_owner())
`SPH_TB_TEST("count_mode_overflow", TopTests::test_count_mode_overflow())
`SPH_TB_TEST("race_flush_overtakes_forward_done", TopTests::test_race_flush_overtakes_forward_done())
`SPH_TB_TEST("race_forward_then_evict", TopTests::test_race_forward_then_evict())
`SPH_TB_TEST("race_unsnooped_sharer_drop", TopTests::test_race_unsnooped_sharer_drop())
`SPH_TB_TEST("victim_under_load", TopTests::test_victim_under_load())
`SPH_TB_TEST("victim_dirty_waiting_request", TopTests::test_victim_dirty_waiting_request())
`SPH_TB_TEST("victim_races_upgrade", TopTests::test_victim_races_upgrade())
`SPH_TB_TEST("victim_count_mode", TopTests::test_victim_count_mode())
`SPH_TB_TEST("victim_writeback_crosses_recall", TopTests::test_victim_writeback_crosses_recall())
`SPH_TB_TEST("victim_all_slots_busy", TopTests::test_victim_all_slots_busy())
`SPH_TB_TEST("victim_all_ways_busy", TopTests::test_victim_all_ways_busy())
`SPH_TB_TEST("hammer_fetch_owned", TopTests::test_hammer_fetch_owned())
`SPH_TB_TEST("forward_done_ack_table_full", TopTests::test_forward_done_ack_table_full())
`SPH_TB_TEST("writeback_crosses_forward_slow_bresp", TopTests::test_writeback_crosses_forward_slow_bresp())
`SPH_TB_TEST("done_ack_ways_then_miss", TopTests::test_done_ack_ways_then_miss())
`SPH_TB_TEST("fills_stalled_on_credits", TopTests::test_fills_stalled_on_credits())
`SPH_TB_TEST("own_evict_overtakes_done_ack", TopTests::test_own_evict_overtakes_done_ack())
`SPH_TB_TEST("snoop_credits_withheld", TopTests::test_snoop_credits_withheld())
`SPH_TB_TEST("race_late_snoop_next_copy", TopTests::test_race_late_snoop_next_copy())

`include "sph_tb_tests_err.svh"
`include "sph_tb_tests_io.svh"
`include "sph_tb_tests_count.svh"
`include "sph_tb_tests_data.svh"
`include "sph_tb_tests_park.svh"
`include "sph_tb_tests_stash.svh"
`include "sph_tb_tests_sets.svh"
`include "sph_tb_tests_stray.svh"
`include "sph_tb_tests_stray_tracker.svh"
`include "sph_tb_tests_stray_slot.svh"
`include "sph_tb_tests_stray_storm.svh"
`include "sph_tb_tests_hold.svh"

initial begin
  @(tests_start);
  @(posedge clk);
  if (!test_known) $fatal(1, "unknown test %s", test_name);
end

initial begin
  void'($value$plusargs("TEST=%s", test_name));
  void'($value$plusargs("SEED=%d", seed));
  void'($urandom(seed));
  if (TopTests::plusarg_int("SLICE", 0) < 0 || TopTests::plusarg_int("SLICE", 0) >= int'(STRIDE)) begin
    $fatal(1, "%s: slice %0d does not exist in this build", test_name, TopTests::plusarg_int("SLICE", 0));
  end
  slice_id = slice_t'(TopTests::plusarg_int("SLICE", 0));
  watchdog_limit = TopTests::plusarg_int("WATCHDOG", 400000);
  sph_model_init(NUM_PORTS);
  for (int a = 0; a < NUM_PORTS; a++) knobs[a] = default_knobs();
  $display("%s: seed %0d, %0d agents, slice %0d", test_name, seed, NUM_PORTS, slice_id);

  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  TopTests::wait_link_up();
  repeat (10) @(posedge clk);
  -> tests_start;
end
