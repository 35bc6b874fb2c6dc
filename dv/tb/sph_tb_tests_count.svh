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
    int unsigned reads_before;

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
    reads_before = u_mem.reads_accepted;
    command(late_reader, CMD_START_LOAD, line);
    wait_new_memory_read(line, reads_before);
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

  // A read lists a fifth sharer, so the entry enters count mode at its
  // decision, and a drop after that only lowers the count. The writer after it
  // must wait for the four holders left, by kill-all in the large build.
  static task write_after_drop(longint line, int writer, int owner, string what);
    int holders;
    clear_watch(line);
    agent_op(writer, CMD_STORE, line);
    wait_quiet();
    holders = holders_at(writer);
    if (owner < 0) begin
      check(holders == 4, $sformatf("%s: write completed after %0d holder answers, expected 4", what, holders));
    end else begin
      check(u_monitor.watch_snoops[SNP_RECALL] == 1 && snoops_to(owner) == 1,
            $sformatf("%s: the owner was not recalled", what));
    end
    if (NUM_PORTS > 8) begin
      check(u_monitor.watch_snoops[SNP_KILL_ALL] == NUM_PORTS - (owner < 0 ? 1 : 2) &&
            snoops_total() == NUM_PORTS - 1, $sformatf("%s: the write sent %0d snoops, %0d of them kill-all", what,
                                                       snoops_total(), u_monitor.watch_snoops[SNP_KILL_ALL]));
    end else begin
      check(snoops_total() == (owner < 0 ? 4 : 5), $sformatf("%s: the write sent %0d snoops to the holders", what,
                                                             snoops_total()));
    end
    for (int a = 0; a < NUM_PORTS; a++) begin
      if (a != writer) expect_state(a, line, ST_I);
    end
  endtask

  // The drop is swept over the fifth read's fill from a fixed-latency memory,
  // so that it meets the tracker before its entry is written, in the cycles
  // around the write and after the fill. In the second part the forward snoop
  // to an owner is held in the fabric while a sharer drops. The small build
  // runs the same steps on its presence vector.
  static task test_count_mode_drop_after_decision();
    int owner = 0;
    int readers[5] = '{1, 2, 3, 4, 5};
    int writer = 6;
    mem_knobs_t slow = mem_default_knobs();
    longint line;
    int unsigned reads_before;
    slow.fixed = 1'b1;
    slow.fixed_latency = 200;

    for (int offset = 0; offset < 32; offset++) begin
      line = line_of(24, offset);
      for (int r = 0; r < 4; r++) agent_op(readers[r], CMD_LOAD, line);
      wait_quiet();
      u_mem.configure(slow);
      reads_before = u_mem.reads_accepted;
      command(readers[4], CMD_START_LOAD, line);
      wait_new_memory_read(line, reads_before);
      repeat (176 + offset) @(posedge clk);
      command(readers[0], CMD_EVICT, line);
      command(readers[4], CMD_WAIT_IDLE);
      wait_agent(readers[0]);
      wait_agent(readers[4]);
      u_mem.configure(mem_default_knobs());
      wait_quiet();
      expect_state(readers[0], line, ST_I);
      expect_held(readers[4], line);
      write_after_drop(line, writer, -1, $sformatf("drop %0d cycles after the memory read", 176 + offset));
    end

    line = line_of(25, 0);
    agent_op(owner, CMD_STORE, line);
    for (int r = 0; r < 4; r++) agent_op(readers[r], CMD_LOAD, line);
    wait_quiet();
    u_fabric.hold(CH_SNP, owner);
    clear_watch(line);
    command(readers[4], CMD_START_LOAD, line);
    wait_pending(CH_SNP, owner, line, -1, "forward snoop in the fabric");
    agent_op(readers[0], CMD_EVICT, line);
    repeat (20) @(posedge clk);
    check(completions_to(readers[4]) == 0, "the read completed before the drop");
    u_fabric.release_hold(CH_SNP, owner);
    command(readers[4], CMD_WAIT_IDLE);
    wait_agent(readers[4]);
    wait_quiet();
    expect_state(readers[0], line, ST_I);
    expect_state(owner, line, ST_O);
    write_after_drop(line, writer, owner, "drop while the forward snoop was held");
  endtask

endclass

`SPH_TB_TEST("count_mode_five_readers", CountTests::test_count_mode_five_readers())
`SPH_TB_TEST("count_mode_drop_after_decision", CountTests::test_count_mode_drop_after_decision())
