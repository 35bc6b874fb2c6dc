// Hazard unit testbench against a per-line wait-list model
module tb_hazard;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned MAX_CYCLES = 300_000;
  localparam int unsigned RANDOM_CYCLES = 60_000;
  localparam int unsigned CLAIM_PRIORITY_CYCLES = 8;
  localparam int unsigned WAKE_BOUND = NUM_TRACKERS + 2;

  typedef logic [SF_LINE_W-1:0] cam_line_t;

  // Release and hand-off choice: none, the head of a given line, or any ready line
  typedef enum int {
    PICK_NONE,
    PICK_LINE,
    PICK_ANY
  } pick_e;

  // One cycle of stimulus
  typedef struct {
    bit         r_search;
    line_addr_t r_line;
    bit         claim;
    line_addr_t claim_line;
    bit         e_search;
    line_addr_t e_line;
    pick_e      release_pick;
    line_addr_t release_line;
    pick_e      slot_release_pick;
    line_addr_t slot_release_line;
    pick_e      handoff_pick;
    line_addr_t handoff_line;
  } step_t;

  logic clk;
  logic rst_n;

  logic r_search_valid;
  line_addr_t r_search_line;
  logic r_busy;
  logic r_insert_valid;
  hid_t r_insert_hid;
  logic r_stall;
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
  logic slot_release_valid;
  hid_t slot_release_hid;
  logic handoff_valid;
  hid_t handoff_hid;
  logic [NUM_TRACKERS-1:0] handoff_trackers;
  hid_t handoff_to;
  logic wake_valid;
  hid_t wake_hid;

  // The engine passes the handed-off tracker also one-hot
  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      handoff_trackers[t] = handoff_valid && (handoff_hid == hid_t'(t));
    end
  end

  sph_hazard dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .r_search_valid_i    (r_search_valid),
      .r_search_line_i     (r_search_line),
      .r_busy_o            (r_busy),
      .r_insert_valid_i    (r_insert_valid),
      .r_insert_hid_i      (r_insert_hid),
      .r_stall_o           (r_stall),
      .e_search_valid_i    (e_search_valid),
      .e_search_line_i     (e_search_line),
      .e_busy_o            (e_busy),
      .e_active_hid_o      (e_active_hid),
      .claim_valid_i       (claim_valid),
      .claim_ready_o       (claim_ready),
      .claim_hid_i         (claim_hid),
      .claim_line_i        (claim_line),
      .claim_done_valid_o  (claim_done_valid),
      .claim_done_busy_o   (claim_done_busy),
      .claim_done_hid_o    (claim_done_hid),
      .release_valid_i     (release_valid),
      .release_hid_i       (release_hid),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_hid_i  (slot_release_hid),
      .handoff_valid_i     (handoff_valid),
      .handoff_hid_i       (handoff_hid),
      .handoff_trackers_i  (handoff_trackers),
      .handoff_to_i        (handoff_to),
      .wake_valid_o        (wake_valid),
      .wake_hid_o          (wake_hid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference model
  hid_t wait_list[cam_line_t][$];
  bit in_use[NUM_HOME_IDS];
  cam_line_t hid_line[NUM_HOME_IDS];
  int wake_age[hid_t];

  // Operations between cycle 1 and cycle 2
  bit r2_valid;
  bit r2_claim;
  hid_t r2_hid;
  cam_line_t r2_line;
  bit e2_valid;
  cam_line_t e2_line;

  // Claim in progress and its refusals
  bit claim_pending;
  hid_t claim_pending_hid;
  line_addr_t claim_pending_line;
  int unsigned claim_refusals;
  bit expect_stall;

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
  int unsigned n_inserts, n_appends, n_wakes, n_held_wakes, n_absorbs, n_idle_evicts;
  int unsigned n_r_bypass, n_e_bypass, n_release_meets_insert, n_release_meets_evict;
  int unsigned n_claims_granted, n_claims_busy, n_release_after_insert, n_stalls;
  int unsigned n_double_release, n_handoffs, n_done_ack_evicts, n_handoff_evicts;
  int unsigned n_done_ack_wakes, n_append_done_ack, n_handoff_meets_insert, n_max_claim_wait;
  int unsigned n_claim_meets_request, n_request_behind_claim;

  // One claim and one request for the same idle line, and how each fared
  bit race_on;
  cam_line_t race_line;
  bit race_request_seen, race_request_busy, race_claim_seen, race_claim_busy;

  function automatic cam_line_t cam(line_addr_t line);
    return line[LINE_ADDR_W-1:SLICE_BITS];
  endfunction

  function automatic line_addr_t full_line(cam_line_t line);
    return {line, SLICE_BITS'(0)};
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

  // A line's head may release or hand off once its wake has been delivered,
  // because its lookup follows the wake
  function automatic bit head_ready(cam_line_t line);
    return wait_list.exists(line) && !wake_age.exists(wait_list[line][0]);
  endfunction

  function automatic step_t random_step(int unsigned pct_r, int unsigned pct_e,
                                        int unsigned pct_release, int unsigned pct_claim,
                                        int unsigned pct_handoff);
    step_t step;
    step = empty_step();
    if ($urandom_range(99) < pct_r) begin
      step.r_search = 1'b1;
      step.r_line   = pool[$urandom_range(pool.size()-1)];
    end
    if ($urandom_range(99) < pct_claim) begin
      step.claim = 1'b1;
      step.claim_line = pool[$urandom_range(pool.size()-1)];
    end
    if ($urandom_range(99) < pct_e) begin
      step.e_search = 1'b1;
      step.e_line   = pool[$urandom_range(pool.size()-1)];
    end
    if ($urandom_range(99) < pct_release) step.release_pick = PICK_ANY;
    if ($urandom_range(99) < pct_release) step.slot_release_pick = PICK_ANY;
    if ($urandom_range(99) < pct_handoff) step.handoff_pick = PICK_ANY;
    return step;
  endfunction

  function automatic step_t empty_step();
    step_t step;
    step.r_search = 1'b0;
    step.r_line = '0;
    step.claim = 1'b0;
    step.claim_line = '0;
    step.e_search = 1'b0;
    step.e_line = '0;
    step.release_pick = PICK_NONE;
    step.release_line = '0;
    step.slot_release_pick = PICK_NONE;
    step.slot_release_line = '0;
    step.handoff_pick = PICK_NONE;
    step.handoff_line = '0;
    return step;
  endfunction

  // Directed opening: bypass cases, a release meeting an append, a release
  // meeting an eviction, claims on busy and idle lines, then hand-offs with an
  // eviction and a request in the same cycle, and two releases with waiters
  task automatic build_script();
    step_t s;
    line_addr_t a, b, c, d;
    a = pool[0];
    b = pool[1];
    c = pool[2];
    d = pool[3];
    // back-to-back requests on one line, then an eviction right behind
    s = empty_step();
    s.r_search = 1;
    s.r_line = a;
    script.push_back(s);
    s.e_search = 1;
    s.e_line = a;
    script.push_back(s);
    script.push_back(s);
    s = empty_step();
    s.e_search = 1;
    s.e_line = a;
    script.push_back(s);
    // idle line request then eviction in the next cycle
    s = empty_step();
    s.r_search = 1;
    s.r_line = b;
    script.push_back(s);
    s = empty_step();
    s.e_search = 1;
    s.e_line = b;
    script.push_back(s);
    script.push_back(empty_step());
    // release of b's only entry as a new request for b reaches cycle 2
    s = empty_step();
    s.r_search = 1;
    s.r_line = b;
    script.push_back(s);
    s = empty_step();
    s.release_pick = PICK_LINE;
    s.release_line = b;
    script.push_back(s);
    // release of a's head while an eviction for a is in cycle 2
    s = empty_step();
    s.e_search = 1;
    s.e_line = a;
    script.push_back(s);
    s = empty_step();
    s.release_pick = PICK_LINE;
    s.release_line = a;
    script.push_back(s);
    // claims on a busy and an idle line, and a request behind the slot
    s = empty_step();
    s.claim = 1;
    s.claim_line = a;
    script.push_back(s);
    script.push_back(empty_step());
    s = empty_step();
    s.claim = 1;
    s.claim_line = c;
    script.push_back(s);
    s = empty_step();
    s.r_search = 1;
    s.r_line = c;
    s.e_search = 1;
    s.e_line = c;
    script.push_back(s);
    repeat (4) script.push_back(empty_step());
    // hand-off of b's head while a request and an eviction for b are in cycle 2
    s = empty_step();
    s.r_search = 1;
    s.r_line = b;
    s.e_search = 1;
    s.e_line = b;
    script.push_back(s);
    s = empty_step();
    s.handoff_pick = PICK_LINE;
    s.handoff_line = b;
    script.push_back(s);
    // eviction and request on the done-ack line
    s = empty_step();
    s.e_search = 1;
    s.e_line = b;
    s.r_search = 1;
    s.r_line = b;
    script.push_back(s);
    repeat (2) script.push_back(empty_step());
    // two releases with waiters in one cycle: a's tracker and c's slot
    s = empty_step();
    s.r_search = 1;
    s.r_line = a;
    script.push_back(s);
    repeat (3) script.push_back(empty_step());
    s = empty_step();
    s.release_pick = PICK_LINE;
    s.release_line = a;
    s.slot_release_pick = PICK_LINE;
    s.slot_release_line = c;
    s.e_search = 1;
    s.e_line = d;
    script.push_back(s);
    repeat (3) script.push_back(empty_step());
    // the done-ack entry on b releases and wakes its waiter
    s = empty_step();
    s.release_pick = PICK_LINE;
    s.release_line = b;
    script.push_back(s);
    repeat (3) script.push_back(empty_step());
    // drain
    repeat (12) begin
      foreach (pool[i]) begin
        s = empty_step();
        s.release_pick = PICK_LINE;
        s.release_line = pool[i];
        s.slot_release_pick = PICK_LINE;
        s.slot_release_line = pool[i];
        script.push_back(s);
        script.push_back(empty_step());
      end
    end
  endtask

  function automatic bit listed(cam_line_t line, cam_line_t lines[$]);
    foreach (lines[i]) begin
      if (lines[i] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Release candidates for a port: heads that are ready and of the port's kind
  function automatic int choose_head(pick_e pick, line_addr_t want, bit slot_port,
                                     cam_line_t exclude[$]);
    cam_line_t candidates[$];
    hid_t head;
    if (pick == PICK_NONE) return -1;
    foreach (wait_list[line]) begin
      if (!head_ready(line)) continue;
      if (listed(line, exclude)) continue;
      if (pick == PICK_LINE && line != cam(want)) continue;
      head = wait_list[line][0];
      if (slot_port != hid_is_slot(head)) continue;
      candidates.push_back(line);
    end
    if (candidates.size() == 0) return -1;
    return int'(wait_list[candidates[$urandom_range(candidates.size()-1)]][0]);
  endfunction

  // Drive one step after the rising edge
  task automatic drive(step_t step, output int r_hid, output int handoff_done_ack);
    cam_line_t taken[$];
    int head;
    int done_ack;

    // a claim stays up until taken, and lane R honours the stall
    if (!claim_pending && step.claim) begin
      int slot;
      slot = pick_free(SLOT_HID_BASE, DONE_ACK_HID_BASE);
      if (slot >= 0) begin
        claim_pending = 1'b1;
        claim_pending_hid = hid_t'(slot);
        claim_pending_line = step.claim_line;
        in_use[slot] = 1'b1;
      end
    end
    claim_valid = claim_pending;
    claim_hid = claim_pending_hid;
    claim_line = claim_pending_line;

    r_search_valid = 1'b0;
    r_search_line = step.r_line;
    r_hid = -1;
    if (step.r_search && !r_stall) begin
      r_hid = pick_free(0, NUM_TRACKERS);
      if (r_hid >= 0) begin
        r_search_valid = 1'b1;
        in_use[r_hid]  = 1'b1;
      end
    end
    if (r_stall) n_stalls++;

    e_search_valid = step.e_search;
    e_search_line = step.e_line;
    r_insert_valid = r2_valid && !r2_claim;
    r_insert_hid = r2_hid;

    // releases and hand-off, each on its own line
    release_valid = 1'b0;
    slot_release_valid = 1'b0;
    handoff_valid = 1'b0;
    head = choose_head(step.release_pick, step.release_line, 1'b0, taken);
    if (head >= 0) begin
      release_valid = 1'b1;
      release_hid = hid_t'(head);
      taken.push_back(hid_line[head]);
    end
    head = choose_head(step.slot_release_pick, step.slot_release_line, 1'b1, taken);
    if (head >= 0) begin
      slot_release_valid = 1'b1;
      slot_release_hid = hid_t'(head);
      taken.push_back(hid_line[head]);
    end
    handoff_done_ack = -1;
    head = choose_head(step.handoff_pick, step.handoff_line, 1'b0, taken);
    done_ack = pick_free(DONE_ACK_HID_BASE, NUM_HOME_IDS);
    if (head >= 0 && hid_is_tracker(hid_t'(head)) && done_ack >= 0) begin
      handoff_valid = 1'b1;
      handoff_hid = hid_t'(head);
      handoff_to = hid_t'(done_ack);
      handoff_done_ack = done_ack;
      in_use[done_ack] = 1'b1;
    end
  endtask

  // A released head gives its line to the oldest waiter, which is owed a wake
  function automatic void model_release(hid_t id);
    cam_line_t line;
    line = hid_line[id];
    if (r2_valid && r2_line == line) n_release_meets_insert++;
    if (e2_valid && e2_line == line) n_release_meets_evict++;
    if (last_insert_valid && id == last_insert_hid) n_release_after_insert++;
    void'(wait_list[line].pop_front());
    in_use[id] = 1'b0;
    if (wait_list[line].size() == 0) begin
      wait_list.delete(line);
    end else begin
      wake_age[wait_list[line][0]] = 0;
      if (hid_is_done_ack(id)) n_done_ack_wakes++;
    end
  endfunction

  // Compare at the falling edge, then move the model across the next rising edge
  task automatic check_and_update(step_t step, int r_hid, int handoff_done_ack);
    bit expect_busy;
    bit inserted;
    bit handed_off_line;
    int wakes_before;
    cam_line_t handoff_line;

    // releases and the hand-off come first in the cycle
    wakes_before = wake_age.num();
    if (release_valid) model_release(release_hid);
    if (slot_release_valid) model_release(slot_release_hid);
    if (release_valid && slot_release_valid) n_double_release++;
    if (wake_age.num() > wakes_before + 1) n_held_wakes++;
    handed_off_line = 1'b0;
    if (handoff_valid) begin
      handoff_line = hid_line[handoff_hid];
      wait_list[handoff_line][0] = handoff_to;
      hid_line[handoff_to] = handoff_line;
      in_use[handoff_hid] = 1'b0;
      n_handoffs++;
      handed_off_line = 1'b1;
      if (r2_valid && r2_line == handoff_line) n_handoff_meets_insert++;
    end

    // one wake a cycle while any is owed, each within its bound
    if (wake_age.num() != 0) begin
      if (wake_valid !== 1'b1 || !wake_age.exists(wake_hid)) begin
        fail($sformatf("wake %b/%0d while %0d are owed", wake_valid, wake_hid, wake_age.num()));
      end else begin
        wake_age.delete(wake_hid);
        n_wakes++;
      end
    end else if (wake_valid !== 1'b0) begin
      fail($sformatf("wake %0d that nobody is owed", wake_hid));
    end
    foreach (wake_age[id]) begin
      wake_age[id]++;
      if (wake_age[id] > WAKE_BOUND) fail($sformatf("wake of %0d held too long", id));
    end

    // eviction sees the line after the releases and hand-off and before this
    // cycle's insert, and a done-ack head leaves the line idle for it
    if (e2_valid) begin
      expect_busy = wait_list.exists(e2_line) && !hid_is_done_ack(wait_list[e2_line][0]);
      if (e_busy !== expect_busy) begin
        fail($sformatf("eviction busy %b, expected %b", e_busy, expect_busy));
      end else if (expect_busy && e_active_hid !== wait_list[e2_line][0]) begin
        fail($sformatf(
             "eviction absorbed by %0d, active entry is %0d", e_active_hid, wait_list[e2_line][0]));
      end
      if (expect_busy) n_absorbs++;
      else n_idle_evicts++;
      if (wait_list.exists(e2_line) && !expect_busy) begin
        n_done_ack_evicts++;
        if (handed_off_line && handoff_line == e2_line) n_handoff_evicts++;
      end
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
      if (expect_busy) begin
        n_appends++;
        if (hid_is_done_ack(wait_list[r2_line][$])) n_append_done_ack++;
      end
      wait_list[r2_line].push_back(r2_hid);
      hid_line[r2_hid] = r2_line;
    end

    // the stall follows the eighth refusal in a row
    if (r_stall !== expect_stall) fail($sformatf("lane R stall %b, expected %b", r_stall, expect_stall));
    expect_stall = 1'b0;
    if (claim_valid && !r_search_valid) begin
      claim_pending = 1'b0;
      if (claim_refusals > n_max_claim_wait) n_max_claim_wait = claim_refusals;
      claim_refusals = 0;
    end else if (claim_valid) begin
      claim_refusals++;
      if (claim_refusals > CLAIM_PRIORITY_CYCLES) fail("claim refused past its bound");
      expect_stall = (claim_refusals == CLAIM_PRIORITY_CYCLES);
    end
    if (claim_ready !== !r_search_valid) fail("claim ready");

    // A claim and a request for one line in one cycle, and a request that
    // searches while a granted claim of its line is in cycle 2
    if (claim_valid && r_search_valid && cam(claim_line) == cam(r_search_line)) begin
      n_claim_meets_request++;
    end
    if (r2_valid && r2_claim && !claim_done_busy && r_search_valid &&
        cam(r_search_line) == r2_line) begin
      n_request_behind_claim++;
    end
    if (race_on && r2_valid && r2_line == race_line) begin
      if (r2_claim) begin
        race_claim_seen = 1'b1;
        race_claim_busy = claim_done_busy;
      end else begin
        race_request_seen = 1'b1;
        race_request_busy = r_busy;
      end
    end

    // next cycle 2
    r2_valid = r_search_valid || claim_valid;
    r2_claim = !r_search_valid && claim_valid;
    r2_hid   = r_search_valid ? hid_t'(r_hid) : claim_hid;
    r2_line  = r_search_valid ? cam(r_search_line) : cam(claim_line);
    e2_valid = e_search_valid;
    e2_line  = cam(e_search_line);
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
    int r_hid;
    int handoff_done_ack;
    drive(step, r_hid, handoff_done_ack);
    @(negedge clk);
    check_and_update(step, r_hid, handoff_done_ack);
    @(posedge clk);
    #1;
    check_table();
    cycle++;
  endtask

  // Empty steps that release every ready head
  task automatic drain_steps();
    while (wait_list.num() != 0 || claim_pending || r2_valid) begin
      step_t s;
      s = empty_step();
      s.release_pick = PICK_ANY;
      s.slot_release_pick = PICK_ANY;
      run_step(s);
      if (cycle > MAX_CYCLES - 1000) $fatal(1, "drain did not end");
    end
  endtask

  // A slot claims idle line V while a request for V passes lane R: in the same
  // cycle, one or two cycles before the claim is raised, one or two cycles
  // after the claim is taken, and right after a claim that waited for the
  // stall. One of the two must wait for the other.
  task automatic race_claim_vs_request();
    int unsigned met_before;
    int unsigned behind_before;
    int pairs;
    met_before = n_claim_meets_request;
    behind_before = n_request_behind_claim;
    pairs = 0;
    build_pool(12);
    for (int offset = -2; offset <= 3; offset++) begin
      step_t steps[$];
      step_t s;
      int claim_at;
      int request_at;
      race_line = cam(pool[pairs % 6]);
      race_on = 1'b1;
      race_request_seen = 1'b0;
      race_claim_seen = 1'b0;
      // offset 3: lane R searches other lines until the stall lets the claim in
      claim_at = (offset < 0) ? -offset : 0;
      request_at = (offset < 0) ? 0 : (offset == 3) ? CLAIM_PRIORITY_CYCLES + 1 : offset;
      for (int i = 0; i <= request_at + 4 || i <= claim_at + 4; i++) begin
        s = empty_step();
        if (i == claim_at) begin
          s.claim = 1'b1;
          s.claim_line = full_line(race_line);
        end
        if (i == request_at) begin
          s.r_search = 1'b1;
          s.r_line = full_line(race_line);
        end else if (offset == 3 && i < request_at) begin
          s.r_search = 1'b1;
          s.r_line = pool[6+i%6];
        end
        steps.push_back(s);
      end
      foreach (steps[i]) run_step(steps[i]);
      if (!race_request_seen || !race_claim_seen) begin
        fail($sformatf("race_claim_vs_request offset %0d: request %b claim %b not both seen",
                       offset, race_request_seen, race_claim_seen));
      end else if (race_request_busy == race_claim_busy) begin
        fail($sformatf("race_claim_vs_request offset %0d: request busy %b, claim busy %b", offset,
                       race_request_busy, race_claim_busy));
      end
      race_on = 1'b0;
      pairs++;
      drain_steps();
    end
    $display("race_claim_vs_request: %0d pairs, %0d claims met a request for their line, %s %0d",
             pairs, n_claim_meets_request - met_before, "requests behind a taken claim",
             n_request_behind_claim - behind_before);
    if (n_claim_meets_request == met_before) begin
      fail("race_claim_vs_request: no claim met a request in its cycle");
    end
    if (n_request_behind_claim == behind_before) begin
      fail("race_claim_vs_request: no request searched behind a taken claim");
    end
  endtask

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    int unsigned pct_r, pct_e, pct_release, pct_claim, pct_handoff;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_hazard: seed %0d, %0d home ids", seed, NUM_HOME_IDS);

    errors = 0;
    cycle = 0;
    in_use = '{default: 0};
    r2_valid = 0;
    e2_valid = 0;
    race_on = 0;
    last_insert_valid = 0;
    claim_pending = 0;
    claim_pending_hid = '0;
    claim_pending_line = '0;
    claim_refusals = 0;
    expect_stall = 0;
    r_search_valid = 0;
    r_insert_valid = 0;
    e_search_valid = 0;
    claim_valid = 0;
    release_valid = 0;
    slot_release_valid = 0;
    handoff_valid = 0;
    r_search_line = '0;
    e_search_line = '0;
    claim_line = '0;
    claim_hid = '0;
    r_insert_hid = '0;
    release_hid = '0;
    slot_release_hid = '0;
    handoff_hid = '0;
    handoff_to = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Directed opening
    build_pool(4);
    build_script();
    foreach (script[i]) run_step(script[i]);

    // Random traffic in phases: light, hammering a small pool, a full table,
    // and lane R searching in almost every cycle while slots claim
    for (int phase = 0; phase < 4; phase++) begin
      build_pool(phase == 1 ? 2 : 6);
      pct_r = (phase == 2) ? 70 : (phase == 3) ? 97 : 45;
      pct_e = 40;
      pct_release = (phase == 2) ? 25 : (phase == 3) ? 60 : 40;
      pct_claim = (phase == 3) ? 50 : 15;
      pct_handoff = 20;
      for (int i = 0; i < RANDOM_CYCLES / 4; i++) begin
        run_step(random_step(pct_r, pct_e, pct_release, pct_claim, pct_handoff));
        if (errors > 10) $fatal(1, "too many errors");
      end
    end

    // Drain every line
    drain_steps();
    repeat (2) run_step(empty_step());
    if (dut.valid_q != '0) fail("entries left after drain");

    // Directed claim and request races on idle lines
    race_claim_vs_request();
    repeat (2) run_step(empty_step());
    if (dut.valid_q != '0) fail("entries left after the claim races");

    $display("inserts %0d appends %0d wakes %0d (held %0d) absorbs %0d idle evictions %0d",
             n_inserts, n_appends, n_wakes, n_held_wakes, n_absorbs, n_idle_evicts);
    $display("bypass R %0d E %0d, release meets insert %0d evict %0d, release after insert %0d",
             n_r_bypass, n_e_bypass, n_release_meets_insert, n_release_meets_evict,
             n_release_after_insert);
    $display("claims granted %0d busy %0d, lane R stalls %0d, longest claim wait %0d",
             n_claims_granted, n_claims_busy, n_stalls, n_max_claim_wait);
    $display("two releases %0d, hand-offs %0d (meeting an insert %0d), evictions on done-ack lines %0d (in the hand-off cycle %0d)",
             n_double_release, n_handoffs, n_handoff_meets_insert, n_done_ack_evicts,
             n_handoff_evicts);
    $display("appends behind a done-ack entry %0d, wakes by a done-ack release %0d",
             n_append_done_ack, n_done_ack_wakes);

    if (n_r_bypass == 0 || n_e_bypass == 0 || n_release_meets_insert == 0 ||
        n_release_meets_evict == 0 || n_claims_busy == 0 || n_claims_granted == 0 ||
        n_appends == 0 || n_wakes == 0 || n_held_wakes == 0 || n_stalls == 0 ||
        n_max_claim_wait != CLAIM_PRIORITY_CYCLES || n_double_release == 0 || n_handoffs == 0 ||
        n_done_ack_evicts == 0 || n_handoff_evicts == 0 || n_append_done_ack == 0 ||
        n_done_ack_wakes == 0 || n_handoff_meets_insert == 0) begin
      fail("a cover point was not reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
