// Random legal traffic on the proof top, so the same properties run as
// concurrent assertions in the simulator
module sph_hazard_sim_tb;
  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       r_search_valid;
  logic [1:0] r_search_sel;
  logic       r_insert_valid;
  hid_t       r_insert_hid;
  logic       e_search_valid;
  logic [1:0] e_search_sel;
  logic       claim_valid;
  hid_t       claim_hid;
  logic [1:0] claim_sel;
  logic       release_valid;
  hid_t       release_hid;
  logic       slot_release_valid;
  hid_t       slot_release_hid;
  logic       handoff_valid;
  hid_t       handoff_hid;
  hid_t       handoff_to;

  always #5 clk = ~clk;

  sph_hazard_formal u_harness (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .r_search_valid_i    (r_search_valid),
      .r_search_sel_i      (r_search_sel),
      .r_insert_valid_i    (r_insert_valid),
      .r_insert_hid_i      (r_insert_hid),
      .e_search_valid_i    (e_search_valid),
      .e_search_sel_i      (e_search_sel),
      .claim_valid_i       (claim_valid),
      .claim_hid_i         (claim_hid),
      .claim_sel_i         (claim_sel),
      .release_valid_i     (release_valid),
      .release_hid_i       (release_hid),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_hid_i  (slot_release_hid),
      .handoff_valid_i     (handoff_valid),
      .handoff_hid_i       (handoff_hid),
      .handoff_to_i        (handoff_to)
  );

  // Events seen, so that a quiet run cannot pass
  int unsigned inserts_waiting = 0;
  int unsigned wakes = 0;
  int unsigned held_wakes = 0;
  int unsigned claims_taken = 0;
  int unsigned claims_refused = 0;
  int unsigned handoffs = 0;
  int unsigned absorbed = 0;
  int unsigned stalls = 0;
  int unsigned claims_at_bound = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (r_insert_valid && u_harness.r_busy) inserts_waiting++;
      if (u_harness.wake_valid) wakes++;
      if (u_harness.wake_valid && wake_pending(int'(u_harness.wake_hid))) held_wakes++;
      if (u_harness.claim_done_valid && !u_harness.claim_done_busy) claims_taken++;
      if (u_harness.claim_done_valid && u_harness.claim_done_busy) claims_refused++;
      if (handoff_valid) handoffs++;
      if (u_harness.e_searched_q && u_harness.e_busy) absorbed++;
      if (u_harness.r_stall) stalls++;
      if (u_harness.claim_bound_reached) claims_at_bound++;
    end
  end

  function automatic int pick(int count);
    return (count <= 1) ? 0 : int'($urandom_range(count - 1));
  endfunction

  function automatic logic [1:0] pick_sel();
    // Two hot lines and two quiet ones
    return ($urandom_range(3) != 0) ? 2'($urandom_range(1)) : 2'(2 + $urandom_range(1));
  endfunction

  function automatic logic held(int entry);
    return u_harness.state_q[entry] == u_harness.ENTRY_HELD;
  endfunction

  function automatic logic wake_pending(int entry);
    return entry < NUM_TRACKERS && u_harness.wake_owed_q[entry];
  endfunction

  // Stimulus is set on the falling edge from the port model's state
  logic claim_waiting = 1'b0;
  logic claim_done_due = 1'b0;
  int   base_pct = 60;
  int   busy_pct = 60;
  int   release_pct = 25;

  task automatic drive(int cycle);
    int candidates[$];
    int free_trackers;
    int released_sel;

    // Short bursts of a search in every cycle, so that claims reach their bound
    if (cycle % 1000 == 500) begin
      busy_pct = 100;
      release_pct = 100;
    end else if (cycle % 1000 == 560) begin
      busy_pct = base_pct;
      release_pct = 25;
    end

    r_search_valid = 1'b0;
    r_insert_valid = 1'b0;
    e_search_valid = 1'b0;
    release_valid = 1'b0;
    slot_release_valid = 1'b0;
    handoff_valid = 1'b0;
    released_sel = -1;

    // Insert for last cycle's search
    if (u_harness.r_searched_q) begin
      candidates.delete();
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (u_harness.state_q[t] == u_harness.ENTRY_FREE) candidates.push_back(t);
      end
      if (candidates.size() == 0) $fatal(1, "no free tracker for the insert");
      r_insert_valid = 1'b1;
      r_insert_hid   = hid_t'(candidates[pick(candidates.size())]);
    end

    // Tracker or done-ack release
    candidates.delete();
    for (int e = 0; e < NUM_HOME_IDS; e++) begin
      if (!hid_is_slot(hid_t'(e)) && held(e) && !wake_pending(e)) candidates.push_back(e);
    end
    if (candidates.size() != 0 && $urandom_range(99) < release_pct) begin
      release_valid = 1'b1;
      release_hid   = hid_t'(candidates[pick(candidates.size())]);
      released_sel  = int'(u_harness.sel_q[release_hid]);
    end

    // Search only with a tracker left for it, counting one released now
    free_trackers = 0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (u_harness.state_q[t] == u_harness.ENTRY_FREE) free_trackers++;
    end
    if (r_insert_valid) free_trackers--;
    if (release_valid && hid_is_tracker(release_hid)) free_trackers++;
    if (!u_harness.r_stall && free_trackers > 0 && $urandom_range(99) < busy_pct) begin
      r_search_valid = 1'b1;
      r_search_sel   = pick_sel();
    end

    if ($urandom_range(99) < 40) begin
      e_search_valid = 1'b1;
      e_search_sel   = pick_sel();
    end

    // Slot release on another line
    candidates.delete();
    for (int e = SLOT_HID_BASE; e < DONE_ACK_HID_BASE; e++) begin
      if (held(e) && int'(u_harness.sel_q[e]) != released_sel) candidates.push_back(e);
    end
    if (candidates.size() != 0 && $urandom_range(99) < 20) begin
      slot_release_valid = 1'b1;
      slot_release_hid   = hid_t'(candidates[pick(candidates.size())]);
    end

    // Hand-off of a held tracker to a free done-ack entry
    candidates.delete();
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (held(t) && !wake_pending(t) && !(release_valid && release_hid == hid_t'(t))) begin
        candidates.push_back(t);
      end
    end
    if (candidates.size() != 0 && $urandom_range(99) < 20) begin
      for (int d = DONE_ACK_HID_BASE; d < NUM_HOME_IDS; d++) begin
        if (u_harness.state_q[d] == u_harness.ENTRY_FREE && !handoff_valid) begin
          handoff_valid = 1'b1;
          handoff_hid = hid_t'(candidates[pick(candidates.size())]);
          handoff_to = hid_t'(d);
        end
      end
    end

    // Claims hold until ready, and a new one waits for the last to be done
    if (claim_waiting && u_harness.claim_ready) begin
      claim_waiting = 1'b0;
    end
    if (!claim_waiting && !claim_done_due && $urandom_range(99) < 15) begin
      candidates.delete();
      for (int e = SLOT_HID_BASE; e < DONE_ACK_HID_BASE; e++) begin
        if (u_harness.state_q[e] == u_harness.ENTRY_FREE) candidates.push_back(e);
      end
      if (candidates.size() != 0) begin
        claim_waiting = 1'b1;
        claim_hid = hid_t'(candidates[pick(candidates.size())]);
        claim_sel = pick_sel();
      end
    end
    claim_valid = claim_waiting;
  endtask

  // A claim accepted in this cycle is done in the next
  always @(posedge clk) begin
    if (!rst_n) begin
      claim_done_due <= 1'b0;
    end else begin
      claim_done_due <= claim_valid && u_harness.claim_ready;
    end
  end

  task automatic quiet_inputs();
    r_search_valid = 1'b0;
    r_insert_valid = 1'b0;
    e_search_valid = 1'b0;
    claim_valid = 1'b0;
    release_valid = 1'b0;
    slot_release_valid = 1'b0;
    handoff_valid = 1'b0;
    r_search_sel = '0;
    r_insert_hid = '0;
    e_search_sel = '0;
    claim_hid = hid_t'(SLOT_HID_BASE);
    claim_sel = '0;
    release_hid = '0;
    slot_release_hid = '0;
    handoff_hid = '0;
    handoff_to = '0;
    claim_waiting = 1'b0;
  endtask

  task automatic lighten();
    base_pct = 30;
    busy_pct = base_pct;
  endtask

  task automatic report();
    $display(
        "hazard sim: %0d cycles, %0d waits, %0d wakes (%0d held), %0d claims taken, %0d refused,",
        CYCLES, inserts_waiting, wakes, held_wakes, claims_taken, claims_refused);
    $display("hazard sim: %0d hand-offs, %0d evictions absorbed, %0d stalls, %0d claims at the bound",
             handoffs, absorbed, stalls, claims_at_bound);
  endtask

  function automatic logic events_seen();
    return inserts_waiting != 0 && wakes != 0 && held_wakes != 0 && claims_taken != 0 &&
        claims_refused != 0 && handoffs != 0 && absorbed != 0 && stalls != 0 &&
        claims_at_bound != 0;
  endfunction

`include "sph_formal_sim_run.svh"

endmodule
