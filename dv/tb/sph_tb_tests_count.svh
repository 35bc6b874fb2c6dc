// Count-mode tests, included in sph_tb_tests.svh

class CountTests extends TopTests;

  // Five readers take a line into count mode, two of them drop while a sixth
  // read holds the line, and a writer then waits for the remaining holders.
  static task test_count_mode_five_readers();
    int readers[5] = '{3, 8, 14, 21, 27};
    int droppers[2] = '{8, 21};
    int late_reader = 30;
    int writer = 17;
    int final_reader = 11;
    longint line = line_of(23, 1);
    int holders;

    if (NUM_PORTS <= 8) $fatal(1, "%s needs the large build", test_name);

    // The quiet-point check reads each entry back, so the fourth reader must
    // leave pointers and the fifth a count
    foreach (readers[i]) begin
      agent_op(readers[i], CMD_LOAD, line);
      wait_quiet();
      expect_held(readers[i], line);
    end

    // A slow memory read keeps the sixth reader's tracker on the line, so the
    // drops are absorbed there instead of going to an idle line
    u_mem.slow_line(line, 400);
    clear_watch(line);
    command(late_reader, CMD_START_LOAD, line);
    wait_memory_read(line);
    foreach (droppers[i]) agent_op(droppers[i], CMD_EVICT, line);
    check(completions_to(late_reader) == 0, "the late read completed before the drops");
    command(late_reader, CMD_WAIT_IDLE);
    wait_agent(late_reader);
    u_mem.slow_line(line, 0);
    wait_quiet();
    check(u_monitor.watch_snoops[SNP_KILL_ALL] == 0, "a read in count mode sent kill-all");
    foreach (droppers[i]) expect_state(droppers[i], line, ST_I);
    expect_held(late_reader, line);

    // Three first readers and the late one are left, so the write waits for four
    clear_watch(line);
    agent_op(writer, CMD_STORE, line);
    wait_quiet();
    expect_state(writer, line, ST_M);
    check(u_monitor.watch_completions.size() == 1, "one completion for the write");
    holders = holders_at(writer);
    $display("%s: write completed after %0d holder answers of %0d snoops (kill-all %0d)", test_name,
             holders, snoops_total(), u_monitor.watch_snoops[SNP_KILL_ALL]);
    check(holders == 4, $sformatf("write completed after %0d holder answers, expected 4", holders));
    check(u_monitor.watch_snoops[SNP_KILL_ALL] == snoops_total() && snoops_total() == NUM_PORTS - 1,
          $sformatf("count-mode write sent %0d snoops, expected kill-all to %0d agents", snoops_total(),
                    NUM_PORTS - 1));
    for (int a = 0; a < NUM_PORTS; a++) begin
      if (a != writer) expect_state(a, line, ST_I);
    end

    // Exclusive ownership ends count mode: the next read snoops the owner alone
    clear_watch(line);
    agent_op(final_reader, CMD_LOAD, line);
    check(snoops_total() == 1 && snoops_to(writer) == 1, "read after the write snooped the owner alone");
  endtask

endclass

`SPH_TB_TEST("count_mode_five_readers", CountTests::test_count_mode_five_readers())
