// Atomic and I/O tests, included in sph_tb_tests.svh

localparam logic [1:0] IO_FIXED = 2'b00;
localparam logic [1:0] IO_INCR = 2'b01;
localparam logic [1:0] IO_WRAP = 2'b10;
localparam logic [1:0] IO_OKAY = 2'b00;
localparam logic [1:0] IO_SLVERR = 2'b10;

typedef logic [2*AXI_DATA_W-1:0] line_data_t;

bit          io_traffic_on = 1'b0;
bit          io_hammer_on = 1'b0;
int unsigned io_polls = 0;

class IoTests extends ErrorTests;

  // Atomics

  static function atomic_args_t make_args(atomic_op_e op, bit wide, int unsigned unit, longint unsigned operand,
                                          longint unsigned compare = 0);
    atomic_args_t args;
    args.op = op;
    args.wide = wide;
    args.word = 4'(unit);
    args.operand = operand;
    args.compare = compare;
    return args;
  endfunction

  static task run_atomic(int agent_id, longint line, atomic_args_t args, output longint unsigned old);
    command_t entry;
    entry.op = CMD_ATOMIC;
    entry.line = line;
    entry.args = args;
    commands[agent_id].push_back(entry);
    wait_agent(agent_id);
    old = agent_atomic_old[agent_id];
  endtask

  static function line_data_t model_line(longint line, longint version);
    line_data_t data;
    for (int w = 0; w < 8; w++) data[64*w+:64] = sph_model_line_word(line, version, w);
    return data;
  endfunction

  static function line_data_t current_line(longint line);
    return model_line(line, sph_model_current(line));
  endfunction

  static function longint unsigned current_field(longint line, int unsigned unit, bit wide);
    return operand_value(current_line(line), unit, wide);
  endfunction

  static task expect_memory_current(longint line);
    line_data_t memory = u_mem.read_line(line);
    line_data_t expected = current_line(line);
    check(memory === expected, $sformatf("line 0x%0h in memory differs from the model's version %0d", line,
                                         sph_model_current(line)));
  endtask

  static function int snoops_on(longint line, snp_op_e op, int dst = -1);
    int count = 0;
    if (!snoop_log.exists(line)) return 0;
    foreach (snoop_log[line][i]) begin
      if (snoop_log[line][i].op == op && (dst < 0 || snoop_log[line][i].dst == dst)) count++;
    end
    return count;
  endfunction

  static function int snoops_on_line(longint line);
    return snoop_log.exists(line) ? snoop_log[line].size() : 0;
  endfunction

  static task expect_uncached(longint line);
    for (int a = 0; a < NUM_PORTS; a++) expect_state(a, line, ST_I);
  endtask

  // Tests that change data outside the store pattern turn off the write order check of memory
  static task io_setup();
    u_mem.order_check = 1'b0;
    clear_snoop_log();
  endtask

  // One atomic of each kind of holder, against a value read from the holder's own copy
  static task atomic_against_owner(longint line, int owner, int sharer, int requester, state_e owner_state);
    longint unsigned old;
    longint unsigned earlier;
    longint version;
    atomic_args_t args = make_args(ATOMIC_ADD, 1'b1, 6, 64'h1_0000_0001);
    if (owner_state == ST_E) begin
      agent_op(owner, CMD_LOAD, line);
    end else begin
      agent_op(owner, CMD_STORE, line);
      if (owner_state == ST_O) agent_op(sharer, CMD_LOAD, line);
    end
    expect_state(owner, line, owner_state);
    get_version(owner, line, version);
    earlier = operand_value(model_line(line, version), 6, 1'b1);
    clear_snoop_log();
    run_atomic(requester, line, args, old);
    check(old == earlier, $sformatf("atomic-old 0x%0h, the owner held 0x%0h", old, earlier));
    check(snoops_on(line, SNP_RECALL, owner) == 1, $sformatf("owner %0d recalled once", owner));
    if (owner_state == ST_O) check(snoops_on(line, SNP_KILL, sharer) == 1, "sharer killed");
    expect_uncached(line);
    check(current_field(line, 6, 1'b1) == earlier + 64'h1_0000_0001, "sum after the add");
    agent_op(sharer, CMD_LOAD, line);
  endtask

  static task test_atomic_owned_elsewhere();
    io_setup();
    atomic_against_owner(line_of(30, 1), 1, 2, 3 % NUM_PORTS, ST_M);
    atomic_against_owner(line_of(30, 2), 4 % NUM_PORTS, 5 % NUM_PORTS, 6 % NUM_PORTS, ST_O);
    atomic_against_owner(line_of(30, 3), 7 % NUM_PORTS, 0, 1, ST_E);
    u_fabric.configure(random_fabric(12));
    for (int round = 0; round < 4; round++) atomic_against_owner(line_of(30, 4 + round), round, round + 2, round + 1, ST_M);
    drain_caches();
    for (int k = 1; k < 8; k++) expect_memory_current(line_of(30, k));
  endtask

  static task test_atomic_by_holder();
    longint unsigned old;
    longint version;
    longint line;
    int holder = 2;
    int other = 5 % NUM_PORTS;
    io_setup();
    for (int kind = 0; kind < 4; kind++) begin
      state_e held = kind == 0 ? ST_S : kind == 1 ? ST_E : kind == 2 ? ST_M : ST_O;
      line = line_of(31, kind + 1);
      unique case (held)
        ST_S: begin
          agent_op(other, CMD_LOAD, line);
          agent_op(holder, CMD_LOAD, line);
        end
        ST_E: agent_op(holder, CMD_LOAD, line);
        ST_M: agent_op(holder, CMD_STORE, line);
        default: begin
          agent_op(holder, CMD_STORE, line);
          agent_op(other, CMD_LOAD, line);
        end
      endcase
      expect_state(holder, line, held);
      get_version(holder, line, version);
      clear_snoop_log();
      run_atomic(holder, line, make_args(ATOMIC_SWAP, 1'b0, 9, 64'hfeed_f00d), old);
      check(old == operand_value(model_line(line, version), 9, 1'b0),
            $sformatf("atomic-old 0x%0h does not match the requester's own copy", old));
      if (held == ST_S) check(snoops_on(line, SNP_KILL, holder) == 1, "requester killed");
      else check(snoops_on(line, SNP_RECALL, holder) == 1, "requester recalled");
      if (held inside {ST_S, ST_O}) check(snoops_on(line, SNP_KILL, other) == 1, "other sharer killed");
      expect_uncached(line);
      check(current_field(line, 9, 1'b0) == 64'hfeed_f00d, "swapped value");

      // The holder takes the line back and runs a second atomic from M
      agent_op(holder, CMD_STORE, line);
      run_atomic(holder, line, make_args(ATOMIC_ADD, 1'b0, 9, 64'h1), old);
      expect_state(holder, line, ST_I);
    end
    drain_caches();
    for (int kind = 0; kind < 4; kind++) expect_memory_current(line_of(31, kind + 1));
  endtask

  // Compare-swap that matches and that does not, swap and a wrapping add, at 4 and 8 bytes
  static task test_atomic_cas();
    longint line = line_of(32, 1);
    longint unsigned old;
    longint unsigned value;
    longint unsigned mask;
    int requester = 1;
    int reader = 3 % NUM_PORTS;
    int units[4] = '{0, 3, 8, 14};
    io_setup();
    agent_op(reader, CMD_STORE, line);
    foreach (units[i]) begin
      for (int wide = 0; wide < 2; wide++) begin
        int unsigned unit = wide ? units[i] & ~1 : units[i];
        mask = wide ? '1 : 64'hffff_ffff;

        // Match
        agent_op(reader, CMD_LOAD, line);
        value = current_field(line, unit, wide[0]);
        run_atomic(requester, line, make_args(ATOMIC_CAS, wide[0], unit, 64'h0123_4567_89ab_cdef, value), old);
        check(old == value, $sformatf("compare-swap old 0x%0h, expected 0x%0h", old, value));
        check(current_field(line, unit, wide[0]) == (64'h0123_4567_89ab_cdef & mask), "compare-swap stored");

        // Mismatch leaves the value, and the line is still written
        run_atomic(requester, line, make_args(ATOMIC_CAS, wide[0], unit, 64'h5555, ~value), old);
        check(old == (64'h0123_4567_89ab_cdef & mask), "failed compare-swap old value");
        check(current_field(line, unit, wide[0]) == (64'h0123_4567_89ab_cdef & mask), "failed compare-swap kept");

        // Swap, then an add that wraps at the operand size
        run_atomic(requester, line, make_args(ATOMIC_SWAP, wide[0], unit, '1), old);
        check(old == (64'h0123_4567_89ab_cdef & mask), "swap old value");
        run_atomic(reader, line, make_args(ATOMIC_ADD, wide[0], unit, 64'h3), old);
        check(old == mask, "add old value");
        check(current_field(line, unit, wide[0]) == 64'h2, "add wraps at the operand size");
        agent_op(reader, CMD_LOAD, line);
        agent_op(requester, CMD_STORE, line);
      end
    end
    drain_caches();
    expect_memory_current(line);
  endtask

  static task test_atomic_count_mode();
    longint line = line_of(33, 1);
    longint owned_line = line_of(33, 2);
    longint unsigned old;
    int requester = 7;
    io_setup();
    if (NUM_PORTS <= 8) begin
      $display("%s: count mode exists only in the large build", test_name);
      return;
    end

    // Six sharers, the requester not among them, then one of them
    for (int round = 0; round < 2; round++) begin
      for (int a = 0; a < 6; a++) agent_op(a + round * 2, CMD_LOAD, line);
      wait_quiet();
      clear_snoop_log();
      run_atomic(round == 0 ? requester : 4, line, make_args(ATOMIC_ADD, 1'b1, 4, 64'd1000), old);
      wait_quiet();
      for (int a = 0; a < NUM_PORTS; a++) begin
        check(snoops_on(line, SNP_KILL_ALL, a) == 1, $sformatf("agent %0d got %0d kill-all", a,
                                                               snoops_on(line, SNP_KILL_ALL, a)));
      end
      check(snoops_on_line(line) == NUM_PORTS, "nothing but one kill-all per agent");
      expect_uncached(line);
    end

    // An O owner and five sharers, so the owner is recalled and the rest get kill-all
    agent_op(10, CMD_STORE, owned_line);
    for (int a = 11; a < 16; a++) agent_op(a, CMD_LOAD, owned_line);
    expect_state(10, owned_line, ST_O);
    wait_quiet();
    clear_snoop_log();
    run_atomic(12, owned_line, make_args(ATOMIC_CAS, 1'b0, 5, 64'd7, current_field(owned_line, 5, 1'b0)), old);
    wait_quiet();
    check(snoops_on(owned_line, SNP_RECALL, 10) == 1, "owner recalled");
    check(snoops_on(owned_line, SNP_KILL_ALL) == NUM_PORTS - 1, "kill-all to every agent but the owner");
    check(current_field(owned_line, 5, 1'b0) == 64'd7, "compare-swap stored");
    expect_uncached(owned_line);
    drain_caches();
    expect_memory_current(line);
    expect_memory_current(owned_line);
  endtask

  // Shared counters hit by every agent while the lines are also loaded and stored
  // An atomic to a line whose directory field was lost recovers the line first
  static task test_atomic_on_lost_directory();
    atomic_args_t args = make_args(ATOMIC_ADD, 1'b1, 2, 64'h1_0000_0001);
    io_setup();
    for (int round = 0; round < 2; round++) begin
      int set = error_set(10 + round);
      longint line = set_line(set, 1);
      longint beside = set_line(set, 2);
      int holder = 0;
      int sharer = 1;
      int requester = 2;
      longint unsigned old;
      longint unsigned earlier;

      // Round 0: two sharers; round 1: an O owner with a sharer
      agent_op(3, CMD_LOAD, beside);
      agent_op(holder, round == 0 ? CMD_LOAD : CMD_STORE, line);
      settle();
      lose_directory(line, set, sharer, CMD_LOAD, 4, beside);
      earlier = current_field(line, 2, 1'b1);
      clear_snoop_log();
      run_atomic(requester, line, args, old);
      check(old == earlier, $sformatf("atomic-old 0x%0h, the line held 0x%0h", old, earlier));
      check(snoops_on(line, SNP_RECOVER) == NUM_PORTS,
            $sformatf("%0d recover snoops, %0d agents", snoops_on(line, SNP_RECOVER), NUM_PORTS));
      check(sph_home_recovers(line) == 1, "line recovered more than once");
      expect_uncached(line);
      check(current_field(line, 2, 1'b1) == earlier + 64'h1_0000_0001, "sum after the add");
    end
    drain_caches();
  endtask

  static task test_atomic_counter();
    int lines = plusarg_int("LINES", 4);
    int cycles = plusarg_int("CYCLES", NUM_PORTS > 8 ? 3000 : 5000);
    int unsigned narrow_units[4] = '{10, 11, 14, 15};
    int unsigned wide_units[2] = '{8, 12};
    int unsigned total_atomics = 0;
    longint unsigned old;
    io_setup();

    // Stores keep bytes 32 to 63, where the counters live
    for (int k = 0; k < lines; k++) begin
      longint line = line_of(34, k);
      sph_model_protect(line, 64'hffff_ffff_0000_0000);
      foreach (wide_units[u]) run_atomic(k % NUM_PORTS, line, make_args(ATOMIC_SWAP, 1'b1, wide_units[u], 0), old);
      foreach (narrow_units[u]) run_atomic(k % NUM_PORTS, line, make_args(ATOMIC_SWAP, 1'b0, narrow_units[u], 0), old);
    end
    atomic_added.delete();

    u_fabric.configure(random_fabric(plusarg_int("DELAY", 16)));
    u_mem.configure(random_memory());
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(34, lines);
      knobs[a].pct_load = 30;
      knobs[a].pct_store = 20;
      knobs[a].pct_evict = 10;
      knobs[a].pct_atomic = 40;
      knobs[a].atomic_ops = 3'b001;
      knobs[a].atomic_units = 16'hcc00;
      knobs[a].atomic_wide_units = 16'h1100;
      knobs[a].pct_wide = 40;
      knobs[a].operand_max = a % 2 == 0 ? 0 : 1000;
      command(a, CMD_CONFIGURE);
    end
    repeat (cycles) @(posedge clk);
    traffic_off();
    wait_all_idle();

    for (int a = 0; a < NUM_PORTS; a++) total_atomics += agent_atomics[a];
    $display("%s: %0d atomics on %0d lines", test_name, total_atomics, lines);
    // Totals from what every agent added, read through a cache and from memory
    sweep_pool(34, lines);
    drain_caches();
    for (int k = 0; k < lines; k++) begin
      longint line = line_of(34, k);
      line_data_t memory = u_mem.read_line(line);
      for (int unit = 8; unit < 16; unit++) begin
        bit wide = unit == 8 || unit == 12;
        longint unsigned key = counter_key(line, unit);
        longint unsigned expected = atomic_added.exists(key) ? atomic_added[key] : 0;
        if (!(wide || unit inside {10, 11, 14, 15})) continue;
        check(operand_value(memory, unit, wide) == expected,
              $sformatf("line 0x%0h counter at unit %0d holds 0x%0h in memory, the adds total 0x%0h", line, unit,
                        operand_value(memory, unit, wide), expected));
      end
      expect_memory_current(line);
    end
    check(total_atomics > 25 * lines, "too few atomics to mean anything");
  endtask

  // I/O

  static task io_write(int unsigned id, longint unsigned addr, int unsigned len, int unsigned size,
                       logic [1:0] burst, line_data_t image, longint unsigned mask, logic [1:0] expected);
    int handle = u_io.post_write(id, addr, len, size, burst, image, mask);
    u_io.wait_done(handle);
    check(u_io.accesses[handle].done && u_io.accesses[handle].resp == expected,
          $sformatf("I/O write at 0x%0h len %0d size %0d burst %0d answered %0d, expected %0d", addr, len, size, burst,
                    u_io.accesses[handle].resp, expected));
  endtask

  static task io_read(int unsigned id, longint unsigned addr, int unsigned len, int unsigned size,
                      logic [1:0] burst, logic [1:0] expected);
    int handle = u_io.post_read(id, addr, len, size, burst);
    u_io.wait_done(handle);
    check(u_io.accesses[handle].done && u_io.accesses[handle].resp == expected,
          $sformatf("I/O read at 0x%0h len %0d size %0d burst %0d answered %0d, expected %0d", addr, len, size, burst,
                    u_io.accesses[handle].resp, expected));
  endtask

  static function line_data_t random_line();
    return {16{$urandom}};
  endfunction

  static task test_io_read_owned();
    io_setup();
    for (int kind = 0; kind < 4; kind++) begin
      longint line = line_of(35, kind + 1);
      int owner = kind + 1;
      int sharer = (kind + 4) % NUM_PORTS;
      state_e owned = kind == 0 ? ST_M : kind == 1 ? ST_O : kind == 2 ? ST_E : ST_S;
      unique case (owned)
        ST_M: agent_op(owner, CMD_STORE, line);
        ST_O: begin
          agent_op(owner, CMD_STORE, line);
          agent_op(sharer, CMD_LOAD, line);
        end
        ST_E: agent_op(owner, CMD_LOAD, line);
        default: begin
          agent_op(sharer, CMD_LOAD, line);
          agent_op(owner, CMD_LOAD, line);
        end
      endcase
      clear_snoop_log();

      // Whole line, then narrow beats and a single byte
      io_read(kind, line << LINE_OFFSET_W, 1, 5, IO_INCR, IO_OKAY);
      io_read(kind, (line << LINE_OFFSET_W) + 6, 5, 2, IO_INCR, IO_OKAY);
      io_read(kind, (line << LINE_OFFSET_W) + 63, 0, 0, IO_FIXED, IO_OKAY);
      expect_state(owner, line, owned);
      if (owned == ST_O) expect_state(sharer, line, ST_S);
      if (owned != ST_S) check(snoops_on(line, SNP_COPY, owner) == 3, "one copy snoop per read");
      else check(snoops_on_line(line) == 0, "no snoop without an owner");
      check(snoops_on(line, SNP_COPY) == snoops_on_line(line), "reads send nothing but copy");

      // The owner writes again and the next read sees it
      if (owned == ST_M) begin
        agent_op(owner, CMD_STORE, line);
        io_read(kind, line << LINE_OFFSET_W, 3, 4, IO_INCR, IO_OKAY);
      end
    end
    drain_caches();
  endtask

  // Partial, narrow and multi-beat writes, with and without an owner
  static task io_write_case(int case_id, longint line, int owner, state_e held, int unsigned len,
                            int unsigned size, int unsigned offset, longint unsigned mask);
    int sharer = (owner + 3) % NUM_PORTS;
    bit full;
    longint unsigned written;
    int handle;
    unique case (held)
      ST_M: agent_op(owner, CMD_STORE, line);
      ST_O: begin
        agent_op(owner, CMD_STORE, line);
        agent_op(sharer, CMD_LOAD, line);
      end
      ST_E: agent_op(owner, CMD_LOAD, line);
      ST_S: begin
        agent_op(owner, CMD_LOAD, line);
        agent_op(sharer, CMD_LOAD, line);
      end
      default: ;
    endcase
    clear_snoop_log();
    handle = u_io.post_write(case_id % 4, (line << LINE_OFFSET_W) + offset, len, size, IO_INCR, random_line(), mask);
    u_io.wait_done(handle);
    written = u_io.accesses[handle].mask;
    full = written == '1;
    check(u_io.accesses[handle].resp == IO_OKAY, $sformatf("case %0d: write answered SLVERR", case_id));
    if (held inside {ST_M, ST_O, ST_E}) begin
      check(snoops_on(line, full ? SNP_KILL : SNP_RECALL, owner) == 1,
            $sformatf("case %0d: owner in %s got %0d %s", case_id, held.name(),
                      snoops_on(line, full ? SNP_KILL : SNP_RECALL, owner), full ? "kill" : "recall"));
    end
    if (held inside {ST_O, ST_S}) check(snoops_on(line, SNP_KILL, sharer) == 1, $sformatf("case %0d: sharer killed", case_id));
    expect_uncached(line);
    agent_op((owner + 1) % NUM_PORTS, CMD_LOAD, line);
  endtask

  static task write_case_next(inout int case_id, input int owner, input state_e held, input int unsigned len,
                              input int unsigned size, input int unsigned offset, input longint unsigned mask);
    io_write_case(case_id, line_of(36, case_id), owner, held, len, size, offset, mask);
    case_id++;
  endtask

  static task test_io_partial_write();
    int case_id = 0;
    state_e holds[5] = '{ST_I, ST_S, ST_E, ST_M, ST_O};
    io_setup();
    u_fabric.configure(random_fabric(6));
    foreach (holds[h]) begin
      // Single beats, partial strobes
      write_case_next(case_id, h, holds[h], 0, 5, 0, {$urandom, $urandom});
      write_case_next(case_id, h, holds[h], 0, 5, 32, 64'h0000_0f0f_0000_0000);
      // Narrow beats, aligned and not
      write_case_next(case_id, h, holds[h], 5, 0, 17, '1);
      write_case_next(case_id, h, holds[h], 7, 1, 6, '1);
      write_case_next(case_id, h, holds[h], 3, 2, 44, {$urandom, $urandom});
      write_case_next(case_id, h, holds[h], 2, 3, 40, '1);
      // Multi-beat INCR over the whole line, with all strobes and with some
      write_case_next(case_id, h, holds[h], 1, 5, 0, '1);
      write_case_next(case_id, h, holds[h], 3, 4, 0, '1);
      write_case_next(case_id, h, holds[h], 3, 4, 0, 64'hffff_ffff_ffff_7fff);
      write_case_next(case_id, h, holds[h], 1, 5, 0, 64'h8000_0000_0000_0001);
    end
    drain_caches();
    for (int k = 0; k < case_id; k++) expect_memory_current(line_of(36, k));
  endtask

  // I/O accesses to count-mode lines, with and without an owner
  static task test_io_count_mode();
    longint line = line_of(37, 1);
    longint owned_line = line_of(37, 2);
    io_setup();
    if (NUM_PORTS <= 8) begin
      $display("%s: count mode exists only in the large build", test_name);
      return;
    end

    // Six sharers and no owner: the read goes to memory, the write kills every agent
    for (int a = 0; a < 6; a++) agent_op(a, CMD_LOAD, line);
    wait_quiet();
    clear_snoop_log();
    io_read(0, line << LINE_OFFSET_W, 1, 5, IO_INCR, IO_OKAY);
    wait_quiet();
    check(snoops_on_line(line) == 0, "read of a count-mode line with no owner sent a snoop");
    for (int a = 0; a < 6; a++) expect_state(a, line, ST_S);
    io_write(1, (line << LINE_OFFSET_W) + 8, 0, 3, IO_INCR, random_line(), '1, IO_OKAY);
    wait_quiet();
    for (int a = 0; a < NUM_PORTS; a++) begin
      check(snoops_on(line, SNP_KILL_ALL, a) == 1, $sformatf("agent %0d got %0d kill-all", a,
                                                             snoops_on(line, SNP_KILL_ALL, a)));
    end
    check(snoops_on_line(line) == NUM_PORTS, "nothing but one kill-all per agent");
    expect_uncached(line);

    // An O owner and five sharers: the owner alone gives a copy, then a partial write recalls it
    agent_op(10, CMD_STORE, owned_line);
    for (int a = 11; a < 16; a++) agent_op(a, CMD_LOAD, owned_line);
    expect_state(10, owned_line, ST_O);
    wait_quiet();
    clear_snoop_log();
    io_read(2, owned_line << LINE_OFFSET_W, 0, 5, IO_INCR, IO_OKAY);
    wait_quiet();
    check(snoops_on(owned_line, SNP_COPY, 10) == 1 && snoops_on_line(owned_line) == 1, "one copy from the owner");
    expect_state(10, owned_line, ST_O);
    clear_snoop_log();
    io_write(3, (owned_line << LINE_OFFSET_W) + 4, 0, 2, IO_INCR, random_line(), '1, IO_OKAY);
    wait_quiet();
    check(snoops_on(owned_line, SNP_RECALL, 10) == 1, "owner recalled");
    check(snoops_on(owned_line, SNP_KILL_ALL) == NUM_PORTS - 1, "kill-all to every agent but the owner");
    expect_uncached(owned_line);
    drain_caches();
    expect_memory_current(line);
    expect_memory_current(owned_line);
  endtask

  // An I/O access to a line whose directory field was lost recovers the line first
  static task test_io_on_lost_directory();
    io_setup();
    for (int round = 0; round < 2; round++) begin
      int set = error_set(12 + round);
      longint line = set_line(set, 1);
      longint beside = set_line(set, 2);

      // Round 0: two sharers and a read; round 1: an O owner with a sharer and a partial write
      agent_op(3, CMD_LOAD, beside);
      agent_op(0, round == 0 ? CMD_LOAD : CMD_STORE, line);
      settle();
      lose_directory(line, set, 1, CMD_LOAD, 4, beside);
      clear_snoop_log();
      if (round == 0) io_read(0, line << LINE_OFFSET_W, 1, 5, IO_INCR, IO_OKAY);
      else io_write(1, (line << LINE_OFFSET_W) + 16, 0, 3, IO_INCR, random_line(), '1, IO_OKAY);
      wait_quiet();
      check(snoops_on(line, SNP_RECOVER) == NUM_PORTS,
            $sformatf("%0d recover snoops, %0d agents", snoops_on(line, SNP_RECOVER), NUM_PORTS));
      check(sph_home_recovers(line) == 1, "line recovered more than once");
      expect_uncached(line);
      agent_op(2, CMD_LOAD, line);
    end
    drain_caches();
    for (int round = 0; round < 2; round++) expect_memory_current(set_line(error_set(12 + round), 1));
  endtask

  // Every refused shape, read and write, on lines that caches hold, changes nothing
  static task test_io_unsupported();
    longint line = line_of(37, 1);
    longint next_line = line + STRIDE;
    longint dirty_line = line_of(37, 8);
    longint unsigned base = line << LINE_OFFSET_W;
    line_data_t memory_before;
    line_data_t next_before;
    int snoops_before;
    io_setup();
    agent_op(1, CMD_LOAD, line);
    agent_op(2, CMD_LOAD, line);
    agent_op(3, CMD_STORE, next_line);
    agent_op(4, CMD_STORE, dirty_line);
    wait_quiet();
    memory_before = u_mem.read_line(line);
    next_before = u_mem.read_line(next_line);
    snoops_before = snoops_on_line(line) + snoops_on_line(next_line) + snoops_on_line(dirty_line);

    for (int write = 0; write < 2; write++) begin
      logic [1:0] refused = IO_SLVERR;
      // Across the end of the line
      if (write) io_write(1, base + 32, 1, 5, IO_INCR, random_line(), '1, refused);
      else io_read(1, base + 32, 1, 5, IO_INCR, refused);
      if (write) io_write(2, base + 56, 3, 2, IO_INCR, random_line(), '1, refused);
      else io_read(2, base + 56, 3, 2, IO_INCR, refused);
      if (write) io_write(3, base + 63, 1, 0, IO_INCR, random_line(), '1, refused);
      else io_read(3, base + 63, 1, 0, IO_INCR, refused);
      // Beats over 32 bytes
      if (write) io_write(4, base, 0, 6, IO_INCR, random_line(), '1, refused);
      else io_read(4, base, 0, 6, IO_INCR, refused);
      if (write) io_write(5, base, 1, 7, IO_INCR, random_line(), '1, refused);
      else io_read(5, base, 1, 7, IO_INCR, refused);
      // More than one beat, not INCR
      if (write) io_write(6, base, 1, 3, IO_FIXED, random_line(), '1, refused);
      else io_read(6, base, 1, 3, IO_FIXED, refused);
      if (write) io_write(7, base, 3, 4, IO_WRAP, random_line(), '1, refused);
      else io_read(7, base, 3, 4, IO_WRAP, refused);
      if (write) io_write(8, dirty_line << LINE_OFFSET_W, 7, 3, IO_WRAP, random_line(), '1, refused);
      else io_read(8, dirty_line << LINE_OFFSET_W, 7, 3, IO_WRAP, refused);
    end

    // Single beats of any burst type are fine
    io_read(9, base + 8, 0, 3, IO_FIXED, IO_OKAY);
    io_read(9, base + 32, 0, 5, IO_WRAP, IO_OKAY);
    wait_quiet();
    check(snoops_on_line(line) + snoops_on_line(next_line) + snoops_on_line(dirty_line) == snoops_before,
          "a refused access snooped");
    check(u_mem.read_line(line) === memory_before && u_mem.read_line(next_line) === next_before,
          "a refused write changed memory");
    expect_state(1, line, ST_S);
    expect_state(2, line, ST_S);
    expect_state(3, next_line, ST_M);
    expect_state(4, dirty_line, ST_M);
    check(u_io.refused_done == 16, $sformatf("%0d refused accesses answered, expected 16", u_io.refused_done));

    // The bridge still works
    io_write(10, base + 4, 0, 2, IO_INCR, random_line(), '1, IO_OKAY);
    io_read(10, base, 1, 5, IO_INCR, IO_OKAY);
    drain_caches();
    expect_memory_current(line);
  endtask

  // Random accesses over a pool of lines, at most limit open at a time
  static task io_random_traffic(int region, int pool, int ids, int unsigned pct_write, int unsigned pct_refused,
                                int limit);
    while (io_traffic_on) begin
      if (u_io.outstanding() < limit) begin
        longint line = line_of(region, $urandom_range(pool - 1, 0));
        void'(u_io.post_random(line, $urandom_range(ids - 1, 0), pct_write, pct_refused));
      end
      repeat ($urandom_range(6, 1)) @(posedge clk);
    end
  endtask

  static task test_io_backpressure();
    int handles[$];
    io_setup();
    u_io.hold_b = 1'b1;
    u_io.hold_r = 1'b1;
    for (int k = 0; k < 24; k++) begin
      handles.push_back(u_io.post_random(line_of(38, k % 6), k % 3, 50, 10));
    end
    repeat (600) @(posedge clk);
    foreach (handles[i]) check(!u_io.is_done(handles[i]), "a response went out while B and R were held");

    // Release in bursts, with ready low most of the time
    u_io.bready_pct = 20;
    u_io.rready_pct = 20;
    for (int round = 0; round < 6; round++) begin
      u_io.hold_b = round % 2 == 0;
      u_io.hold_r = round % 2 == 1;
      repeat (200) @(posedge clk);
    end
    u_io.hold_b = 1'b0;
    u_io.hold_r = 1'b0;

    // Random traffic with agents on the same lines and stalls on both response channels
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(38, 6);
      command(a, CMD_CONFIGURE);
    end
    io_traffic_on = 1'b1;
    fork
      io_random_traffic(38, 6, 4, 50, 5, 12);
      begin
        for (int round = 0; round < 8; round++) begin
          u_io.hold_b = $urandom_range(1, 0);
          u_io.hold_r = $urandom_range(1, 0);
          repeat ($urandom_range(300, 50)) @(posedge clk);
        end
        u_io.hold_b = 1'b0;
        u_io.hold_r = 1'b0;
        io_traffic_on = 1'b0;
      end
    join
    traffic_off();
    u_io.wait_idle();
    wait_all_idle();
    sweep_pool(38, 6);
    drain_caches();
  endtask

  static task test_io_random_mix();
    int pool = plusarg_int("POOL", 8);
    int cycles = plusarg_int("CYCLES", NUM_PORTS > 8 ? 4000 : 6000);
    longint served_before[] = new[pool];
    longint least_served = -1;
    int unsigned io_before;
    int unsigned io_done;
    longint floor;
    io_setup();
    u_fabric.configure(random_fabric(plusarg_int("DELAY", 12)));
    u_mem.configure(random_memory());
    u_io.bready_pct = 70;
    u_io.rready_pct = 70;
    u_io.gap_pct = 20;
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(39, pool);
      knobs[a].pct_load = 40;
      knobs[a].pct_store = 30;
      knobs[a].pct_evict = 20;
      knobs[a].pct_atomic = 10;
      command(a, CMD_CONFIGURE);
    end
    for (int k = 0; k < pool; k++) served_before[k] = u_monitor.served_on(line_of(39, k));
    io_before = u_io.writes_done + u_io.reads_done;
    io_traffic_on = 1'b1;
    fork
      io_random_traffic(39, pool, 6, 50, 8, 8);
      begin
        repeat (cycles) @(posedge clk);
        io_traffic_on = 1'b0;
      end
    join
    for (int k = 0; k < pool; k++) begin
      longint served = u_monitor.served_on(line_of(39, k)) - served_before[k];
      if (least_served < 0 || served < least_served) least_served = served;
    end
    traffic_off();
    u_io.wait_idle();
    wait_all_idle();
    io_done = u_io.writes_done + u_io.reads_done - io_before;

    // Progress floor. Up to 8 accesses are posted, so the bridge is never
    // without one, and the oldest access it holds has nothing ahead of it in
    // the bridge (one transaction per line, same-ID writes in order). At the
    // slice that access waits behind at most NUM_AGENTS agent transactions on
    // its line. The I/O lines are drawn from the same pool as the agents'
    // lines, so the line of the oldest access serves at least as many
    // transactions as the least busy line of the pool, and for every
    // NUM_AGENTS + 1 of those at least one access ends.
    floor = least_served / (NUM_PORTS + 1);
    $display("%s: %0d I/O writes, %0d I/O reads, %0d refused, %0d served on the least busy line, floor %0d",
             test_name, u_io.writes_done, u_io.reads_done, u_io.refused_done, least_served, floor);
    check(io_done >= floor, $sformatf("%0d I/O accesses ended, the floor is %0d", io_done, floor));
    check(u_io.writes_done > 0 && u_io.reads_done > 0, "no I/O write or no I/O read ended");
    sweep_pool(39, pool);
    drain_caches();
    for (int k = 0; k < pool; k++) expect_memory_current(line_of(39, k));
  endtask

  // A writer streams data lines then a flag with one ID while agents poll the flag
  static function longint unsigned sequence_word(longint line, longint version);
    return sph_model_line_word(line, version, 2);
  endfunction

  static task post_sequence_write(longint line, longint unsigned value, int shape);
    line_data_t image = random_line();
    longint unsigned base = line << LINE_OFFSET_W;
    image[128+:64] = value;
    unique case (shape % 3)
      0: void'(u_io.post_write(5, base, 1, 5, IO_INCR, image, '1));
      1: void'(u_io.post_write(5, base + 16, 0, 3, IO_INCR, image, '1));
      default: void'(u_io.post_write(5, base + 16, 3, 1, IO_INCR, image, 64'h0000_0000_00ff_0000 | {$urandom, $urandom}));
    endcase
  endtask

  static task poll_flag(int agent_id, longint flag, longint data_base, int data_lines, int rounds);
    longint unsigned seen = 0;
    longint version;
    while (seen < rounds) begin
      agent_op(agent_id, CMD_LOAD, flag);
      get_version(agent_id, flag, version);
      if (version < 0) continue;
      check(sequence_word(flag, version) >= seen, $sformatf("agent %0d saw the flag go back from %0d to %0d", agent_id,
                                                            seen, sequence_word(flag, version)));
      seen = sequence_word(flag, version);
      for (int d = 0; d < data_lines; d++) begin
        longint line = data_base + d * STRIDE;
        do begin
          agent_op(agent_id, CMD_LOAD, line);
          get_version(agent_id, line, version);
        end while (version < 0);
        check(sequence_word(line, version) >= seen,
              $sformatf("agent %0d read flag %0d but data line %0d holds %0d", agent_id, seen, d,
                        sequence_word(line, version)));
        if ($urandom_range(1, 0)) agent_op(agent_id, CMD_EVICT, line);
      end
      agent_op(agent_id, CMD_EVICT, flag);
      io_polls++;
    end
  endtask

  static task test_io_ordering();
    int rounds = plusarg_int("ROUNDS", 40);
    int data_lines = 4;
    longint flag = line_of(40, 0);
    longint data_base = line_of(40, 1);
    io_setup();
    u_fabric.configure(random_fabric(8));
    u_io.bready_pct = 60;

    // Start from zero everywhere
    for (int d = 0; d <= data_lines; d++) begin
      line_data_t image = random_line();
      image[128+:64] = 0;
      io_write(5, line_of(40, d) << LINE_OFFSET_W, 1, 5, IO_INCR, image, '1, IO_OKAY);
    end

    fork
      begin
        for (int k = 1; k <= rounds; k++) begin
          for (int d = 0; d < data_lines; d++) begin
            while (u_io.outstanding() >= 10) @(posedge clk);
            post_sequence_write(data_base + d * STRIDE, k, k + d);
          end
          while (u_io.outstanding() >= 10) @(posedge clk);
          post_sequence_write(flag, k, k % 2);
        end
      end
      poll_flag(1, flag, data_base, data_lines, rounds);
      poll_flag(NUM_PORTS - 2, flag, data_base, data_lines, rounds);
    join
    u_io.wait_idle();
    $display("%s: %0d rounds, %0d polls", test_name, rounds, io_polls);
    check(io_polls > rounds / 4, "the agents polled too rarely to mean anything");
    drain_caches();
  endtask

  // Every agent and the I/O port on one line, so each may find NUM_AGENTS
  // others ahead. An I/O access joins the line's order only once the bridge
  // has its address and every write beat, and it leaves at its first response
  // beat, so it is charged with what is served between those two handshakes.
  // Counted from the post to the last beat, a long write or read would also be
  // charged with transactions that were served while its beats moved, some of
  // them behind it.
  static task io_hammer(bit long_bursts);
    int cycles = plusarg_int("CYCLES", NUM_PORTS > 8 ? 6000 : 10000);
    longint line = line_of(4, 0);
    longint worst = 0;
    longint worst_posted = 0;
    int unsigned accesses = 0;
    longint served_before;
    longint served;
    longint floor;
    io_setup();
    u_fabric.configure(random_fabric(8));
    u_mem.configure(random_memory());
    u_monitor.hammer_check = 1'b1;
    u_monitor.hammer_limit = NUM_PORTS;
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(4, 1);
      knobs[a].max_outstanding = 1;
      knobs[a].think_max = 2;
      knobs[a].pct_load = 50;
      knobs[a].pct_store = long_bursts ? 50 : 40;
      knobs[a].pct_evict = long_bursts ? 0 : 10;
      command(a, CMD_CONFIGURE);
    end
    served_before = u_monitor.served_on(line);
    io_hammer_on = 1'b1;
    fork
      begin
        repeat (cycles) @(posedge clk);
        io_hammer_on = 1'b0;
      end
      while (io_hammer_on) begin
        longint posted = u_monitor.served_on(line);
        longint earlier;
        longint ahead;
        int handle;
        longint unsigned addr;
        int unsigned len;
        int unsigned size;

        // Long bursts are 64 one-byte beats, the longest supported. Writes
        // and reads take turns, a read leaves the line with its owner, and
        // agents that never evict keep forwards going while the beats move.
        if (long_bursts && accesses % 2 == 1) begin
          handle = u_io.post_write($urandom_range(3, 0), line << LINE_OFFSET_W, 63, 0, IO_INCR, random_line(), '1);
        end else if (long_bursts) begin
          handle = u_io.post_read($urandom_range(3, 0), line << LINE_OFFSET_W, 63, 0, IO_INCR);
        end else begin
          u_io.random_shape(line, addr, len, size);
          if ($urandom_range(1, 0)) handle = u_io.post_write($urandom_range(3, 0), addr, len, size, IO_INCR, random_line(), '1);
          else handle = u_io.post_read($urandom_range(3, 0), addr, len, size, IO_INCR);
        end
        for (int waited = 0; u_io.accesses[handle].all_in == 0; waited++) begin
          if (waited > 20000) $fatal(1, "%s: I/O access %0d not taken after %0d cycles", test_name, handle, waited);
          @(posedge clk);
        end
        earlier = u_monitor.served_on(line);
        while (u_io.accesses[handle].first_response == 0 && !u_io.is_done(handle)) @(posedge clk);
        ahead = u_monitor.served_on(line) - earlier;
        u_io.wait_done(handle);
        if (ahead > worst) worst = ahead;
        if (u_monitor.served_on(line) - posted > worst_posted) worst_posted = u_monitor.served_on(line) - posted;
        check(ahead <= NUM_PORTS, $sformatf("I/O access served after %0d others", ahead));
        u_monitor.io_served(line);
        accesses++;
      end
    join
    served = u_monitor.served_on(line) - served_before;
    u_io.wait_idle();
    traffic_off();
    wait_all_idle();
    $display("%s: %0d I/O accesses, at most %0d served ahead of one (%0d from its post to its last beat), %0d agent requests, at most %0d ahead, %0d retries",
             test_name, accesses, worst, worst_posted, u_monitor.requests_seen, u_monitor.max_served_ahead,
             u_monitor.max_retries);
    check(u_monitor.max_retries <= 1, "a request was retried twice");

    // Progress floor. The port posts its next access in the cycle the last one
    // ends, so it has exactly one access at the slice for the whole run, and
    // each waits behind at most NUM_AGENTS others on the line (the I/O port is
    // one more requester in the line's wait list). Of every NUM_AGENTS + 1
    // transactions served on the line while the port runs, its own included,
    // at least one is therefore an I/O access. A long burst spends most of its
    // time moving beats rather than waiting at the slice, so it gets no floor.
    floor = (served + NUM_PORTS) / (NUM_PORTS + 1);
    $display("%s: %0d transactions served on the line, floor %0d I/O accesses", test_name, served, floor);
    if (!long_bursts) check(accesses >= floor, $sformatf("%0d I/O accesses, the floor is %0d", accesses, floor));
    for (int a = 0; a < NUM_PORTS; a++) begin
      check(agent_loads[a] + agent_stores[a] > 0, $sformatf("agent %0d made no progress", a));
    end
    drain_caches();
  endtask

  static task test_io_hammer_one_line();
    io_hammer(1'b0);
  endtask

  static task test_io_hammer_long_bursts();
    io_hammer(1'b1);
  endtask

  // Reset with I/O accesses open, a transfer offered in the first cycle after it
  static task test_io_reset_mid_traffic();
    for (int round = 0; round < 3; round++) begin
      int region = 41 + round;
      int unsigned answered;
      io_setup();
      u_fabric.configure(random_fabric(12));
      u_mem.configure(random_memory());
      u_io.bready_pct = 60;
      u_io.rready_pct = 60;
      for (int a = 0; a < NUM_PORTS; a++) begin
        knobs[a] = random_knobs(region, 6);
        command(a, CMD_CONFIGURE);
      end
      io_traffic_on = 1'b1;
      fork
        io_random_traffic(region, 6, 4, 60, 5, 8);
        begin
          repeat (1000 + $urandom % 1500) @(posedge clk);
          while (u_io.outstanding() == 0) @(posedge clk);
          io_traffic_on = 1'b0;
        end
      join
      check(u_io.outstanding() != 0, "no I/O access open at the reset");

      // The probes are offered in the first cycle after reset and held until link-up
      answered = u_io.probes_done;
      u_io.probe_write = 1'b1;
      reset_all(4 + round * 3, 1'b1);
      traffic_off();
      check(u_io.outstanding() == 2, "the probe write and read are offered after reset");
      wait_link_up();
      u_io.wait_idle();
      check(u_io.probes_done == answered + 2, "probes answered after link-up");

      // First accesses after link-up, from the I/O port and from an agent
      io_write(1, line_of(44 + round, 1) << LINE_OFFSET_W, 1, 5, IO_INCR, random_line(), {$urandom, $urandom}, IO_OKAY);
      agent_op(round % NUM_PORTS, CMD_LOAD, line_of(44 + round, 1));
      io_read(1, line_of(44 + round, 1) << LINE_OFFSET_W, 1, 5, IO_INCR, IO_OKAY);
    end
    io_setup();
    for (int a = 0; a < NUM_PORTS; a++) begin
      knobs[a] = random_knobs(47, 6);
      command(a, CMD_CONFIGURE);
    end
    io_traffic_on = 1'b1;
    fork
      io_random_traffic(47, 6, 4, 50, 5, 8);
      begin
        repeat (2000) @(posedge clk);
        io_traffic_on = 1'b0;
      end
    join
    traffic_off();
    u_io.wait_idle();
    wait_all_idle();
    sweep_pool(47, 6);
    drain_caches();
  endtask

  // An I/O read waits behind a read whose done-ack is held, and a sharer
  // drops a few cycles after that done-ack is let go. Over the offsets the
  // drop meets the line before, during and after the I/O read's decision,
  // and the entry must lose the sharer every time.
  static task test_io_read_drop_at_decision();
    int first = 1;
    int sharer = 2;
    int blocker = 3;
    int writer = 4;
    io_setup();
    for (int offset = 0; offset < 24; offset++) begin
      longint line = line_of(48, offset);
      int handle;

      agent_op(first, CMD_LOAD, line);
      agent_op(sharer, CMD_LOAD, line);
      wait_quiet();
      u_fabric.hold(CH_RSP_IN, blocker);
      command(blocker, CMD_START_LOAD, line);
      wait_pending(CH_RSP_IN, blocker, -1, int'(RIN_DONE_ACK), "done-ack in the fabric");
      handle = u_io.post_read(0, line << LINE_OFFSET_W, 1, 5, IO_INCR);
      repeat (40) @(posedge clk);
      check(!u_io.is_done(handle), "the I/O read did not wait for the held done-ack");

      u_fabric.release_hold(CH_RSP_IN, blocker);
      repeat (offset) @(posedge clk);
      command(sharer, CMD_EVICT, line);
      u_io.wait_done(handle);
      check(u_io.accesses[handle].resp == IO_OKAY, "the I/O read was refused");
      command(blocker, CMD_WAIT_IDLE);
      wait_quiet();
      expect_state(sharer, line, ST_I);

      clear_watch(line);
      agent_op(writer, CMD_STORE, line);
      check(snoops_to(sharer) == 0, $sformatf("drop %0d cycles after the release: the write snooped agent %0d",
                                              offset, sharer));
    end
    u_io.forget_done();
  endtask

  // Three reads of one line wait on a held R channel behind a read of
  // another line with the same ID, so no response of theirs shows. In the
  // first round the oldest is served from memory before an agent takes the
  // line in M, and only the two after it need a copy. In the second the owner
  // holds the line throughout, and in the third the IDs differ.
  static task test_io_reads_held_on_r();
    int owner = 2;
    for (int round = 0; round < 3; round++) begin
      longint line = line_of(49, round);
      longint other = line_of(49, 16 + round);
      int ids[4];
      int handles[$];
      int first_copy;
      bit owned_before;
      int waited = 0;
      io_setup();
      if (round == 2) ids = '{2, 3, 2, 3};
      else ids = '{round, round, round, round};
      if (round == 1) agent_op(owner, CMD_STORE, line);
      clear_snoop_log();
      u_io.hold_r = 1'b1;

      handles.push_back(u_io.post_read(ids[0], other << LINE_OFFSET_W, 1, 5, IO_INCR));
      handles.push_back(u_io.post_read(ids[1], (line << LINE_OFFSET_W) + 8, 2, 3, IO_INCR));
      if (round != 1) begin
        while (u_io.accesses[handles[1]].accepted == 0) begin
          @(posedge clk);
          waited++;
          if (waited > 2000) $fatal(1, "%s: the first read of line 0x%0h was not taken", test_name, line);
        end
        repeat (100) @(posedge clk);
        command(owner, CMD_STORE, line);
        for (waited = 0; commands[owner].size() != 0 && waited < 1500; waited++) @(posedge clk);
      end
      owned_before = commands[owner].size() == 0;
      first_copy = snoops_on(line, SNP_COPY, owner);
      handles.push_back(u_io.post_read(ids[2], line << LINE_OFFSET_W, 1, 5, IO_INCR));
      handles.push_back(u_io.post_read(ids[3], (line << LINE_OFFSET_W) + 33, 0, 0, IO_INCR));

      repeat (600) @(posedge clk);
      foreach (handles[i]) check(!u_io.is_done(handles[i]), "a read was answered while R was held");
      $display("%s: round %0d, %0d copy snoops while R was held, store done before the last two reads %0d", test_name,
               round, snoops_on(line, SNP_COPY, owner), owned_before);
      u_io.hold_r = 1'b0;
      foreach (handles[i]) begin
        u_io.wait_done(handles[i]);
        check(u_io.accesses[handles[i]].resp == IO_OKAY, $sformatf("round %0d: read %0d answered %0d", round, i,
                                                                  u_io.accesses[handles[i]].resp));
      end
      wait_agent(owner);

      // The owner keeps its copy, and each read that came after the store took one copy
      expect_state(owner, line, ST_M);
      check(snoops_on(line, SNP_COPY) == snoops_on_line(line), "reads send nothing but copy");
      check(first_copy == 0 || round == 1, $sformatf("round %0d: the read taken before the store got a copy", round));
      if (owned_before) begin
        int expected = round == 1 ? 3 : 2;
        check(snoops_on(line, SNP_COPY, owner) == expected,
              $sformatf("round %0d: %0d copy snoops, expected %0d", round, snoops_on(line, SNP_COPY, owner), expected));
      end
      u_io.forget_done();
    end
    drain_caches();
  endtask

endclass

// Test selection
`SPH_TB_TEST("atomic_counter", begin IoTests::test_atomic_counter(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("atomic_owned_elsewhere", begin IoTests::test_atomic_owned_elsewhere(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("atomic_by_holder", begin IoTests::test_atomic_by_holder(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("atomic_cas", begin IoTests::test_atomic_cas(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("atomic_count_mode", begin IoTests::test_atomic_count_mode(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("atomic_on_lost_directory", begin IoTests::test_atomic_on_lost_directory(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_ordering", begin IoTests::test_io_ordering(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_read_owned", begin IoTests::test_io_read_owned(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_partial_write", begin IoTests::test_io_partial_write(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_unsupported", begin IoTests::test_io_unsupported(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_backpressure", begin IoTests::test_io_backpressure(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_random_mix", begin IoTests::test_io_random_mix(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_hammer_one_line", begin IoTests::test_io_hammer_one_line(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_count_mode", begin IoTests::test_io_count_mode(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_on_lost_directory", begin IoTests::test_io_on_lost_directory(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_hammer_long_bursts", begin IoTests::test_io_hammer_long_bursts(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_reset_mid_traffic", begin IoTests::test_io_reset_mid_traffic(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_read_drop_at_decision", begin IoTests::test_io_read_drop_at_decision(); u_io.wait_idle(); u_io.forget_done(); end)
`SPH_TB_TEST("io_reads_held_on_r", begin IoTests::test_io_reads_held_on_r(); u_io.wait_idle(); u_io.forget_done(); end)
