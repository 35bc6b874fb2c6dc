// Hot-set tests, included in sph_tb_tests.svh

// A read names its tracker as ARID, so no ARID may start a read while its last
// read has not returned. The open reads are kept in every test, and a test
// turns the check on.
bit arid_check_on = 1'b0;
bit arid_open[int];
int unsigned arid_reuses;

always @(posedge clk) begin
  if (!rst_n) begin
    arid_open.delete();
  end else begin
    if (rvalid && rready && rlast && arid_open.exists(int'(rid))) arid_open.delete(int'(rid));
    if (arvalid && arready) begin
      if (arid_check_on && arid_open.exists(int'(arid))) begin
        arid_reuses++;
        $error("read of line 0x%0h with ARID %0d, whose read is still open", araddr >> LINE_OFFSET_W, arid);
      end
      arid_open[int'(arid)] = 1'b1;
    end
  end
end

class SetTests extends StashTests;

  // One fetch-shared per line of a set past its ways, one a cycle from an
  // idle slice. Every fetch must be filled, every victim recalled once and
  // every slot ended.
  static task test_victim_set_overflow();
    int set = plusarg_int("SET", 'h321);
    int count = plusarg_int("COUNT", NUM_PORTS > 8 ? 32 : 20);
    int unsigned slot_snoops_before = slot_snoops;

    park_setup(1, plusarg_int("MEMORY", 100));
    fetch_set_in_turn(set, 1, count);
    wait_set_served(set, 1, count, slot_snoops_before, plusarg_int("TIMEOUT", 4000));
    wait_quiet();

    $display("%s: %0d fetches to set 0x%0h filled, %0d slot snoops", test_name, count, set,
             slot_snoops - slot_snoops_before);
    check(cached_in_set(set, count) == SET_WAYS,
          $sformatf("%0d lines of the set cached, %0d ways", cached_in_set(set, count), SET_WAYS));
    check(slot_snoops_in_set(set, count) == count - SET_WAYS,
          $sformatf("%0d slot snoops for %0d victims", slot_snoops_in_set(set, count), count - SET_WAYS));
    drain_caches();
  endtask

  // Random fetches, upgrades, drops, flushes and atomics from every agent on
  // a few sets with more lines than ways each. Fixed fabric delay and memory
  // latency, and the sets are drawn from the seed unless given.
  static task test_hot_sets_mix();
    int sets = plusarg_int("SETS", 3);
    int lines = plusarg_int("LINES", 24);
    int cycles = plusarg_int("CYCLES", 30000);
    int step = plusarg_int("SET_STEP", urange(1, (int'(SF_SETS) - 1) / sets));
    int first_set = plusarg_int("SET", urange(0, int'(SF_SETS) - 1 -
                                                 (sets - 1) * step));
    int unsigned slot_snoops_before = slot_snoops;
    int unsigned atomics = 0;

    io_setup();
    park_setup(plusarg_int("DELAY", 1), plusarg_int("MEMORY", 20));
    arid_check_on = 1'b1;
    arid_reuses = 0;
    $display("%s: %0d sets from 0x%0h, %0d apart, %0d lines each, %0d cycles", test_name, sets, first_set, step, lines,
             cycles);
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(0, lines);
      knobs[a].line_base = set_line(first_set, 1);
      knobs[a].line_stride = 1 << TAG_SHIFT;
      knobs[a].pool_sets = sets;
      knobs[a].pool_set_step = longint'(step) << SET_SHIFT;
      knobs[a].pct_load = plusarg_int("LOAD", 40);
      knobs[a].pct_store = plusarg_int("STORE", 30);
      knobs[a].pct_evict = plusarg_int("EVICT", 20);
      knobs[a].pct_atomic = plusarg_int("ATOMIC", 10);
      knobs[a].think_max = plusarg_int("THINK", 6);
      command(a, CMD_CONFIGURE);
    end
    repeat (cycles) @(posedge clk);
    traffic_off();
    wait_all_idle(plusarg_int("TIMEOUT", 20000));

    for (int a = 0; a < NUM_PORTS; a++) atomics += agent_atomics[a];
    $display("%s: %0d requests, %0d atomics, %0d slot snoops, %0d retries", test_name, u_monitor.requests_seen,
             atomics, slot_snoops - slot_snoops_before, u_monitor.retries_seen);
    check(slot_snoops > slot_snoops_before, "no victim was taken");

    // Every line read once more, then every cache gives its lines back
    for (int s = 0; s < sets; s++) begin
      for (int k = 0; k < lines; k++) command((s + k) % NUM_PORTS, CMD_LOAD, set_line(first_set + s * step, 1 + k));
    end
    for (int a = 0; a < NUM_PORTS; a++) wait_agent(a);
    drain_caches();
    check(arid_reuses == 0, $sformatf("%0d reads reused an open ARID", arid_reuses));
    arid_check_on = 1'b0;
  endtask

endclass

`SPH_TB_TEST("victim_set_overflow", SetTests::test_victim_set_overflow())
`SPH_TB_TEST("hot_sets_mix", SetTests::test_hot_sets_mix())
