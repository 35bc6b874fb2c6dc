// Hazard unit testbench against a per-line wait-list model
module tb_hazard;

  import sph_cfg_pkg::*;
  import sph_pkg::*;


  localparam int unsigned MAX_CYCLES = 200_000;
  localparam int unsigned RANDOM_CYCLES = 40_000;

  typedef logic [SF_LINE_W-1:0] cam_line_t;

  // One cycle of stimulus: cycle 1 searches and this cycle's release
  typedef struct {
    bit         r_search;
    bit         claim;
    line_addr_t r_line;
    bit         e_search;
    line_addr_t e_line;
    bit         release_line_valid;
    line_addr_t release_line;
  } step_t;

  logic clk;
  logic rst_n;

  logic r_search_valid;
  line_addr_t r_search_line;
  logic r_busy;
  logic r_insert_valid;
  hid_t r_insert_hid;
  logic e_search_valid;
  line_addr_t e_search_line;
  logic e_busy;
  hid_t e_active_hid;
  logic claim_valid;
  logic claim_ready;
  hid_t claim_hid;
  line_addr_t claim_line;
  logic claim_done_valid;
  logic claim_done_busy;
  hid_t claim_done_hid;
  logic release_valid;
  hid_t release_hid;
  logic wake_valid;
  hid_t wake_hid;

  sph_hazard dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .r_search_valid_i  (r_search_valid),
      .r_search_line_i   (r_search_line),
      .r_busy_o          (r_busy),
      .r_insert_valid_i  (r_insert_valid),
      .r_insert_hid_i    (r_insert_hid),
      .e_search_valid_i  (e_search_valid),
      .e_search_line_i   (e_search_line),
      .e_busy_o          (e_busy),
      .e_active_hid_o    (e_active_hid),
      .claim_valid_i     (claim_valid),
      .claim_ready_o     (claim_ready),
      .claim_hid_i       (claim_hid),
      .claim_line_i      (claim_line),
      .claim_done_valid_o(claim_done_valid),
      .claim_done_busy_o (claim_done_busy),
      .claim_done_hid_o  (claim_done_hid),
      .release_valid_i   (release_valid),
      .release_hid_i     (release_hid),
      .wake_valid_o      (wake_valid),
      .wake_hid_o        (wake_hid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model
  hid_t wait_list[cam_line_t][$];
  bit in_use[NUM_HOME_IDS];
  cam_line_t hid_line[NUM_HOME_IDS];

  // Operations between cycle 1 and cycle 2
  bit r2_valid;
  bit r2_claim;
  hid_t r2_hid;
  cam_line_t r2_line;
  bit e2_valid;
  cam_line_t e2_line;

  // Previous cycle's insert, for the bypass cover points
  bit last_insert_valid;
  bit last_insert_active;
  hid_t last_insert_hid;
  cam_line_t last_insert_line;

  int unsigned errors;
  int unsigned cycle;
  int unsigned seed;
  step_t script[$];
  line_addr_t pool[$];

  // Cover counts
  int unsigned n_inserts, n_appends, n_wakes, n_absorbs, n_idle_evicts;
  int unsigned n_r_bypass, n_e_bypass, n_release_meets_insert, n_release_meets_evict;
  int unsigned n_claims_granted, n_claims_busy, n_release_after_insert;

  function automatic cam_line_t cam(line_addr_t line);
    return line[LINE_ADDR_W-1:SLICE_BITS];
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // Free home id in [low, high), or -1
  function automatic int pick_free(int low, int high);
    int candidates[$];
    for (int h = low; h < high; h++) begin
      if (!in_use[h]) candidates.push_back(h);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Line pool: a few sets, tags that differ in a single high bit, slice bits fixed
  function automatic void build_pool(int unsigned size);
    line_addr_t line;
    pool.delete();
    for (int i = 0; i < size; i++) begin
      line = '0;
      line[SLICE_BITS+:SF_INDEX_W] = SF_INDEX_W'($urandom_range(3));
      line[LINE_ADDR_W-1-:SF_TAG_W] = SF_TAG_W'(i);
      if (i % 3 == 2) line[LINE_ADDR_W-1] = 1'b1;
      pool.push_back(line);
    end
  endfunction

  function automatic step_t random_step(int unsigned pct_r, int unsigned pct_e,
                                        int unsigned pct_release, int unsigned pct_claim);
    step_t step;
    cam_line_t busy_lines[$];
    step = '{default: '0};
    if ($urandom_range(99) < pct_r) begin
      step.r_search = 1'b1;
      step.r_line   = pool[$urandom_range(pool.size()-1)];
    end else if ($urandom_range(99) < pct_claim) begin
      step.claim  = 1'b1;
      step.r_line = pool[$urandom_range(pool.size()-1)];
    end
    if ($urandom_range(99) < pct_e) begin
      step.e_search = 1'b1;
      step.e_line   = pool[$urandom_range(pool.size()-1)];
    end
    if ($urandom_range(99) < pct_release) begin
      foreach (wait_list[line]) busy_lines.push_back(line);
      if (busy_lines.size() != 0) begin
        step.release_line_valid = 1'b1;
        step.release_line = {busy_lines[$urandom_range(busy_lines.size()-1)], SLICE_BITS'(0)};
      end
    end
    return step;
  endfunction

  // Directed opening: bypass cases, a release meeting an append, a release
  // meeting an eviction, and a claim on a busy and an idle line
  task automatic build_script();
    step_t s;
    line_addr_t a, b, c;
    a = pool[0];
    b = pool[1];
    c = pool[2];
    s = '{default: '0};
    // back-to-back requests on one line, then an eviction right behind
    s.r_search = 1;
    s.r_line = a;
    script.push_back(s);
    s = '{default: '0};
    s.r_search = 1;
    s.r_line = a;
    s.e_search = 1;
    s.e_line = a;
    script.push_back(s);
    s = '{default: '0};
    s.r_search = 1;
    s.r_line = a;
    s.e_search = 1;
    s.e_line = a;
    script.push_back(s);
    s = '{default: '0};
    s.e_search = 1;
    s.e_line = a;
    script.push_back(s);
    // idle line request then eviction in the next cycle
    s = '{default: '0};
    s.r_search = 1;
    s.r_line = b;
    script.push_back(s);
    s = '{default: '0};
    s.e_search = 1;
    s.e_line = b;
    script.push_back(s);
    s = '{default: '0};
    script.push_back(s);
    // release of b's only entry as a new request for b reaches cycle 2
    s = '{default: '0};
    s.r_search = 1;
    s.r_line = b;
    script.push_back(s);
    s = '{default: '0};
    s.release_line_valid = 1;
    s.release_line = b;
    script.push_back(s);
    // release of a's head while an eviction for a is in cycle 2
    s = '{default: '0};
    s.e_search = 1;
    s.e_line = a;
    script.push_back(s);
    s = '{default: '0};
    s.release_line_valid = 1;
    s.release_line = a;
    script.push_back(s);
    // claims on a busy and an idle line
    s = '{default: '0};
    s.claim = 1;
    s.r_line = a;
    script.push_back(s);
    s = '{default: '0};
    s.claim = 1;
    s.r_line = c;
    script.push_back(s);
    s = '{default: '0};
    s.r_search = 1;
    s.r_line = c;
    s.e_search = 1;
    s.e_line = c;
    script.push_back(s);
    // drain
    repeat (12) begin
      s = '{default: '0};
      s.release_line_valid = 1;
      s.release_line = a;
      script.push_back(s);
      s = '{default: '0};
      s.release_line_valid = 1;
      s.release_line = b;
      script.push_back(s);
      s = '{default: '0};
      s.release_line_valid = 1;
      s.release_line = c;
      script.push_back(s);
    end
  endtask

  // Drive one step after the rising edge
  task automatic drive(step_t step, output bit release_ok, output hid_t release_id,
                       output int r_hid);
    cam_line_t line;
    r_search_valid = 1'b0;
    claim_valid = 1'b0;
    e_search_valid = step.e_search;
    e_search_line = step.e_line;
    r_search_line = step.r_line;
    claim_line = step.r_line;
    r_hid = -1;
    if (step.r_search) begin
      r_hid = pick_free(0, NUM_TRACKERS);
      if (r_hid >= 0) begin
        r_search_valid = 1'b1;
        in_use[r_hid]  = 1'b1;
      end
    end else if (step.claim) begin
      r_hid = pick_free(NUM_TRACKERS, NUM_HOME_IDS);
      if (r_hid >= 0) begin
        claim_valid = 1'b1;
        claim_hid = hid_t'(r_hid);
        in_use[r_hid] = 1'b1;
      end
    end
    r_insert_valid = r2_valid && !r2_claim;
    r_insert_hid = r2_hid;
    release_ok = 1'b0;
    release_id = '0;
    if (step.release_line_valid) begin
      line = cam(step.release_line);
      if (wait_list.exists(line)) begin
        release_ok = 1'b1;
        release_id = wait_list[line][0];
      end
    end
    release_valid = release_ok;
    release_hid   = release_id;
  endtask

  // Compare at the falling edge, then move the model across the next rising edge
  task automatic check_and_update(step_t step, bit release_ok, hid_t release_id, int r_hid);
    cam_line_t line;
    bit expect_wake;
    hid_t expect_wake_hid;
    bit expect_busy;
    bit inserted;

    // release hands the line to its oldest waiter
    expect_wake = 1'b0;
    expect_wake_hid = '0;
    if (release_ok) begin
      line = hid_line[release_id];
      if (wait_list[line].size() > 1) begin
        expect_wake = 1'b1;
        expect_wake_hid = wait_list[line][1];
      end
      if (r2_valid && r2_line == line) n_release_meets_insert++;
      if (e2_valid && e2_line == line) n_release_meets_evict++;
      if (last_insert_valid && release_id == last_insert_hid) n_release_after_insert++;
      void'(wait_list[line].pop_front());
      if (wait_list[line].size() == 0) wait_list.delete(line);
      in_use[release_id] = 1'b0;
    end
    if (wake_valid !== expect_wake || (expect_wake && wake_hid !== expect_wake_hid)) begin
      fail($sformatf(
           "wake %b/%0d, expected %b/%0d", wake_valid, wake_hid, expect_wake, expect_wake_hid));
    end
    if (expect_wake) n_wakes++;

    // eviction sees the line after the release and before this cycle's insert
    if (e2_valid) begin
      expect_busy = wait_list.exists(e2_line);
      if (e_busy !== expect_busy) begin
        fail($sformatf("eviction busy %b, expected %b", e_busy, expect_busy));
      end else if (expect_busy && e_active_hid !== wait_list[e2_line][0]) begin
        fail($sformatf(
             "eviction absorbed by %0d, active entry is %0d", e_active_hid, wait_list[e2_line][0]));
      end
      if (expect_busy) n_absorbs++;
      else n_idle_evicts++;
      if (last_insert_valid && last_insert_active && last_insert_line == e2_line) n_e_bypass++;
    end

    // request or claim in cycle 2
    inserted = 1'b0;
    if (r2_valid) begin
      expect_busy = wait_list.exists(r2_line);
      if (last_insert_valid && last_insert_line == r2_line) n_r_bypass++;
      if (r2_claim) begin
        if (claim_done_valid !== 1'b1 || claim_done_hid !== r2_hid ||
            claim_done_busy !== expect_busy) begin
          fail($sformatf(
               "claim %0d done %b busy %b, expected busy %b",
               r2_hid,
               claim_done_valid,
               claim_done_busy,
               expect_busy
               ));
        end
        if (expect_busy) begin
          n_claims_busy++;
          in_use[r2_hid] = 1'b0;
        end else begin
          n_claims_granted++;
          inserted = 1'b1;
        end
      end else begin
        if (r_busy !== expect_busy) begin
          fail($sformatf("request busy %b, expected %b", r_busy, expect_busy));
        end
        inserted = 1'b1;
      end
    end else if (claim_done_valid !== 1'b0) begin
      fail("claim done without a claim");
    end
    last_insert_valid = inserted;
    last_insert_active = inserted && !expect_busy;
    last_insert_line = r2_line;
    last_insert_hid = r2_hid;
    if (inserted) begin
      n_inserts++;
      if (expect_busy) n_appends++;
      wait_list[r2_line].push_back(r2_hid);
      hid_line[r2_hid] = r2_line;
    end

    // next cycle 2
    r2_valid = (r_search_valid || claim_valid);
    r2_claim = !r_search_valid && claim_valid;
    r2_hid   = hid_t'(r_hid);
    r2_line  = cam(step.r_line);
    e2_valid = step.e_search;
    e2_line  = cam(step.e_line);
  endtask

  // Table state after the edge must match the model
  task automatic check_table();
    bit model_valid [NUM_HOME_IDS];
    bit model_active[NUM_HOME_IDS];
    model_valid  = '{default: 0};
    model_active = '{default: 0};
    foreach (wait_list[line]) begin
      foreach (wait_list[line][i]) begin
        model_valid[wait_list[line][i]] = 1'b1;
        if (i == 0) model_active[wait_list[line][i]] = 1'b1;
      end
    end
    for (int h = 0; h < NUM_HOME_IDS; h++) begin
      if (dut.valid_q[h] !== model_valid[h] || dut.active_q[h] !== model_active[h]) begin
        fail($sformatf(
             "entry %0d valid %b active %b, model %b %b",
             h,
             dut.valid_q[h],
             dut.active_q[h],
             model_valid[h],
             model_active[h]
             ));
      end
    end
  endtask

  task automatic run_step(step_t step);
    bit   release_ok;
    hid_t release_id;
    int   r_hid;
    drive(step, release_ok, release_id, r_hid);
    @(negedge clk);
    check_and_update(step, release_ok, release_id, r_hid);
    @(posedge clk);
    #1;
    check_table();
    cycle++;
  endtask

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    int unsigned pct_r, pct_e, pct_release, pct_claim;
    step_t idle;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_hazard: seed %0d, %0d home ids", seed, NUM_HOME_IDS);

    errors = 0;
    cycle = 0;
    in_use = '{default: 0};
    r2_valid = 0;
    e2_valid = 0;
    last_insert_valid = 0;
    r_search_valid = 0;
    r_insert_valid = 0;
    e_search_valid = 0;
    claim_valid = 0;
    release_valid = 0;
    r_search_line = '0;
    e_search_line = '0;
    claim_line = '0;
    claim_hid = '0;
    r_insert_hid = '0;
    release_hid = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Directed opening
    build_pool(4);
    build_script();
    foreach (script[i]) run_step(script[i]);

    // Random traffic in phases: light, hammering a small pool, and a full table
    for (int phase = 0; phase < 3; phase++) begin
      build_pool(phase == 1 ? 2 : 6);
      pct_r = (phase == 2) ? 70 : 45;
      pct_e = 40;
      pct_release = (phase == 2) ? 25 : 40;
      pct_claim = 15;
      for (int i = 0; i < RANDOM_CYCLES / 3; i++) begin
        run_step(random_step(pct_r, pct_e, pct_release, pct_claim));
        if (errors > 10) $fatal(1, "too many errors");
      end
    end

    // Drain every line
    idle = '{default: '0};
    while (wait_list.num() != 0) begin
      step_t s;
      s = idle;
      foreach (wait_list[line]) begin
        s.release_line_valid = 1'b1;
        s.release_line = {line, SLICE_BITS'(0)};
        break;
      end
      run_step(s);
    end
    run_step(idle);
    run_step(idle);
    if (dut.valid_q != '0) fail("entries left after drain");

    $display("inserts %0d appends %0d wakes %0d absorbs %0d idle evictions %0d", n_inserts,
             n_appends, n_wakes, n_absorbs, n_idle_evicts);
    $display("bypass R %0d E %0d, release meets insert %0d evict %0d, release after insert %0d",
             n_r_bypass, n_e_bypass, n_release_meets_insert, n_release_meets_evict,
             n_release_after_insert);
    $display("claims granted %0d busy %0d", n_claims_granted, n_claims_busy);

    if (n_r_bypass == 0 || n_e_bypass == 0 || n_release_meets_insert == 0 ||
        n_release_meets_evict == 0 || n_claims_busy == 0 || n_claims_granted == 0 ||
        n_appends == 0 || n_wakes == 0) begin
      fail("a cover point was not reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
