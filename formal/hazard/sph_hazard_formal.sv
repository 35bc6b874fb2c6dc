// Proof top: lines drawn from four addresses so that entries collide often
module sph_hazard_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       r_search_valid_i,
    input logic [1:0] r_search_sel_i,
    input logic       r_insert_valid_i,
    input hid_t       r_insert_hid_i,
    input logic       e_search_valid_i,
    input logic [1:0] e_search_sel_i,
    input logic       claim_valid_i,
    input hid_t       claim_hid_i,
    input logic [1:0] claim_sel_i,
    input logic       release_valid_i,
    input hid_t       release_hid_i,
    input logic       slot_release_valid_i,
    input hid_t       slot_release_hid_i,
    input logic       handoff_valid_i,
    input hid_t       handoff_hid_i,
    input hid_t       handoff_to_i
);

  `include "sph_assert.svh"
  `include "sph_formal.svh"

  // A held wake goes out within this many cycles
  localparam int unsigned WAKE_BOUND = NUM_TRACKERS;
  localparam int unsigned WAKE_AGE_W = $clog2(WAKE_BOUND + 2);
  localparam int unsigned AHEAD_W = $clog2(NUM_HOME_IDS + 1);

  typedef logic [1:0] line_sel_t;
  typedef logic [AHEAD_W-1:0] ahead_t;
  typedef logic [WAKE_AGE_W-1:0] wake_age_t;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_WAITING,
    ENTRY_HELD
  } entry_state_e;

  `SPH_FORMAL_RESET_ONCE(clk_i, rst_ni)

  function automatic line_addr_t pick_line(line_sel_t sel);
    line_addr_t line;
    line = '0;
    line[SLICE_BITS+:2] = sel;
    return line;
  endfunction

  logic r_busy;
  logic r_stall;
  logic e_busy;
  hid_t e_active_hid;
  logic claim_ready;
  logic claim_done_valid;
  logic claim_done_busy;
  hid_t claim_done_hid;
  logic wake_valid;
  hid_t wake_hid;

  // The engine passes the handed-off tracker also one-hot
  logic [NUM_TRACKERS-1:0] handoff_trackers;

  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      handoff_trackers[t] = handoff_valid_i && (handoff_hid_i == hid_t'(t));
    end
  end

  sph_hazard u_hazard (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .r_search_valid_i    (r_search_valid_i),
      .r_search_line_i     (pick_line(r_search_sel_i)),
      .r_busy_o            (r_busy),
      .r_insert_valid_i    (r_insert_valid_i),
      .r_insert_hid_i      (r_insert_hid_i),
      .r_stall_o           (r_stall),
      .e_search_valid_i    (e_search_valid_i),
      .e_search_line_i     (pick_line(e_search_sel_i)),
      .e_busy_o            (e_busy),
      .e_active_hid_o      (e_active_hid),
      .claim_valid_i       (claim_valid_i),
      .claim_ready_o       (claim_ready),
      .claim_hid_i         (claim_hid_i),
      .claim_line_i        (pick_line(claim_sel_i)),
      .claim_done_valid_o  (claim_done_valid),
      .claim_done_busy_o   (claim_done_busy),
      .claim_done_hid_o    (claim_done_hid),
      .release_valid_i     (release_valid_i),
      .release_hid_i       (release_hid_i),
      .slot_release_valid_i(slot_release_valid_i),
      .slot_release_hid_i  (slot_release_hid_i),
      .handoff_valid_i     (handoff_valid_i),
      .handoff_hid_i       (handoff_hid_i),
      .handoff_trackers_i  (handoff_trackers),
      .handoff_to_i        (handoff_to_i),
      .wake_valid_o        (wake_valid),
      .wake_hid_o          (wake_hid)
  );

  // Port model: every entry is free, waiting with a count of entries ahead of
  // it on its line, or holding its line. Only the ports feed it.
  entry_state_e state_q[NUM_HOME_IDS];
  entry_state_e state_d[NUM_HOME_IDS];
  line_sel_t sel_q[NUM_HOME_IDS];
  line_sel_t sel_d[NUM_HOME_IDS];
  ahead_t ahead_q[NUM_HOME_IDS];
  ahead_t ahead_d[NUM_HOME_IDS];
  logic wake_owed_q[NUM_TRACKERS];
  logic wake_owed_d[NUM_TRACKERS];
  wake_age_t wake_age_q[NUM_TRACKERS];
  wake_age_t wake_age_d[NUM_TRACKERS];

  // Searches and claims one cycle back
  logic r_searched_q;
  line_sel_t r_sel_q;
  logic e_searched_q;
  line_sel_t e_sel_q;
  logic claimed_q;
  line_sel_t claim_sel_q;
  hid_t claim_hid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_searched_q <= 1'b0;
      e_searched_q <= 1'b0;
      claimed_q <= 1'b0;
      for (int e = 0; e < NUM_HOME_IDS; e++) begin
        state_q[e] <= ENTRY_FREE;
        sel_q[e]   <= '0;
        ahead_q[e] <= '0;
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        wake_owed_q[t] <= 1'b0;
        wake_age_q[t]  <= '0;
      end
    end else begin
      r_searched_q <= r_search_valid_i;
      e_searched_q <= e_search_valid_i;
      claimed_q <= claim_valid_i && claim_ready;
      state_q <= state_d;
      sel_q <= sel_d;
      ahead_q <= ahead_d;
      wake_owed_q <= wake_owed_d;
      wake_age_q <= wake_age_d;
    end
  end

  always_ff @(posedge clk_i) begin
    r_sel_q <= r_search_sel_i;
    e_sel_q <= e_search_sel_i;
    claim_sel_q <= claim_sel_i;
    claim_hid_q <= claim_hid_i;
  end

  // Entries that give up their line in this cycle
  logic leaving[NUM_HOME_IDS];

  always_comb begin
    for (int e = 0; e < NUM_HOME_IDS; e++) begin
      leaving[e] = (release_valid_i && release_hid_i == hid_t'(e)) ||
                   (slot_release_valid_i && slot_release_hid_i == hid_t'(e));
    end
  end

  // Entries on a line that stay in this cycle, a hand-off counted once
  function automatic ahead_t entries_on(line_sel_t sel);
    ahead_t count;
    count = '0;
    for (int e = 0; e < NUM_HOME_IDS; e++) begin
      if (state_q[e] != ENTRY_FREE && sel_q[e] == sel && !leaving[e]) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Next state
  ahead_t insert_ahead;
  ahead_t claim_ahead;
  logic wake_due[NUM_TRACKERS];

  always_comb begin
    state_d = state_q;
    sel_d = sel_q;
    ahead_d = ahead_q;
    insert_ahead = entries_on(r_sel_q);
    claim_ahead = entries_on(claim_sel_q);

    // Releases move every waiter of the line one place up
    for (int e = 0; e < NUM_HOME_IDS; e++) begin
      if (leaving[e]) begin
        state_d[e] = ENTRY_FREE;
        for (int w = 0; w < NUM_HOME_IDS; w++) begin
          if (state_q[w] == ENTRY_WAITING && sel_q[w] == sel_q[e]) begin
            ahead_d[w] = ahead_d[w] - 1'b1;
          end
        end
      end
    end
    for (int w = 0; w < NUM_HOME_IDS; w++) begin
      if (state_q[w] == ENTRY_WAITING && ahead_d[w] == '0) begin
        state_d[w] = ENTRY_HELD;
      end
    end

    // Hand-off keeps the place in the list
    if (handoff_valid_i) begin
      for (int e = 0; e < NUM_HOME_IDS; e++) begin
        if (handoff_hid_i == hid_t'(e)) begin
          state_d[e] = ENTRY_FREE;
        end
        if (handoff_to_i == hid_t'(e)) begin
          state_d[e] = ENTRY_HELD;
          sel_d[e]   = sel_q[handoff_hid_i];
        end
      end
    end

    // New trackers and claimed slots
    for (int e = 0; e < NUM_HOME_IDS; e++) begin
      if (r_insert_valid_i && r_insert_hid_i == hid_t'(e)) begin
        state_d[e] = (insert_ahead != '0) ? ENTRY_WAITING : ENTRY_HELD;
        sel_d[e]   = r_sel_q;
        ahead_d[e] = insert_ahead;
      end
      if (claim_done_valid && !claim_done_busy && claim_hid_q == hid_t'(e)) begin
        state_d[e] = ENTRY_HELD;
        sel_d[e]   = claim_sel_q;
        ahead_d[e] = '0;
      end
    end

    // Wakes owed to trackers whose turn has come
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      wake_due[t] = wake_owed_q[t] || (state_q[t] == ENTRY_WAITING && state_d[t] == ENTRY_HELD);
      wake_owed_d[t] = wake_due[t] && !(wake_valid && wake_hid == hid_t'(t));
      wake_age_d[t] = wake_owed_d[t] ? wake_age_q[t] + 1'b1 : '0;
    end
  end

  // Properties over the port model
  logic two_holders;
  logic insert_busy_wrong;
  logic claim_answer_wrong;
  logic absorber_wrong;
  logic wake_out_of_turn;
  logic wake_late;

  always_comb begin
    two_holders = 1'b0;
    for (int i = 0; i < NUM_HOME_IDS; i++) begin
      for (int j = i + 1; j < NUM_HOME_IDS; j++) begin
        if (state_q[i] == ENTRY_HELD && state_q[j] == ENTRY_HELD && sel_q[i] == sel_q[j]) begin
          two_holders = 1'b1;
        end
      end
    end
  end

  assign insert_busy_wrong = r_insert_valid_i && (r_busy != (insert_ahead != '0));
  assign claim_answer_wrong = claim_done_valid &&
      (!claimed_q || claim_done_hid != claim_hid_q || claim_done_busy != (claim_ahead != '0));

  // An eviction is absorbed by the tracker or slot that keeps the line through
  // this cycle. One that takes or leaves the line in this cycle may go either way.
  always_comb begin
    logic steady_holder;
    logic may_absorb;
    steady_holder = 1'b0;
    may_absorb = 1'b0;
    for (int e = 0; e < DONE_ACK_HID_BASE; e++) begin
      if (state_q[e] == ENTRY_HELD && state_d[e] == ENTRY_HELD && sel_q[e] == e_sel_q &&
          !(handoff_valid_i && handoff_hid_i == hid_t'(e))) begin
        steady_holder = 1'b1;
      end
      if (e_active_hid == hid_t'(e) && sel_d[e] == e_sel_q &&
          (state_q[e] == ENTRY_HELD || state_d[e] == ENTRY_HELD) &&
          !(handoff_valid_i && handoff_hid_i == hid_t'(e))) begin
        may_absorb = 1'b1;
      end
    end
    absorber_wrong = e_searched_q && (e_busy ? !may_absorb : steady_holder);
  end

  always_comb begin
    wake_out_of_turn = 1'b0;
    wake_late = 1'b0;
    if (wake_valid) begin
      wake_out_of_turn = !hid_is_tracker(wake_hid);
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (wake_hid == hid_t'(t) && !wake_due[t]) begin
          wake_out_of_turn = 1'b1;
        end
      end
    end
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (wake_age_q[t] > wake_age_t'(WAKE_BOUND)) begin
        wake_late = 1'b1;
      end
    end
  end

  // The port model and the unit's table agree. These are the helper
  // invariants of the induction, and they also run in the simulator.
  logic entry_state_wrong;
  logic link_wrong;
  logic tail_count_wrong;
  logic ahead_repeated;
  logic wake_record_wrong;

  logic [NUM_TRACKERS-1:0] wake_turn_mask;

  assign wake_turn_mask = u_hazard.u_wake_arb.mask_q;

  function automatic ahead_t entries_of_line(line_sel_t sel);
    ahead_t count;
    count = '0;
    for (int e = 0; e < NUM_HOME_IDS; e++) begin
      if (state_q[e] != ENTRY_FREE && sel_q[e] == sel) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Place in the line's list, the holder first
  function automatic ahead_t place_of(int e);
    return (state_q[e] == ENTRY_HELD) ? '0 : ahead_q[e];
  endfunction

  always_comb begin
    entry_state_wrong = 1'b0;
    link_wrong = 1'b0;
    tail_count_wrong = 1'b0;
    ahead_repeated = 1'b0;
    wake_record_wrong = 1'b0;

    for (int e = 0; e < NUM_HOME_IDS; e++) begin
      if (!(state_q[e] inside {ENTRY_FREE, ENTRY_WAITING, ENTRY_HELD}) ||
          u_hazard.valid_q[e] != (state_q[e] != ENTRY_FREE) ||
          (state_q[e] == ENTRY_FREE && (u_hazard.active_q[e] || u_hazard.tail_q[e]))) begin
        entry_state_wrong = 1'b1;
      end
      if (state_q[e] != ENTRY_FREE &&
          (u_hazard.active_q[e] != (state_q[e] == ENTRY_HELD) ||
           u_hazard.line_q[e] != SF_LINE_W'(sel_q[e]))) begin
        entry_state_wrong = 1'b1;
      end
      if (state_q[e] == ENTRY_WAITING && ahead_q[e] == '0) begin
        entry_state_wrong = 1'b1;
      end
    end

    // Each link points one place further down its line
    for (int j = 0; j < NUM_HOME_IDS; j++) begin
      if (state_q[j] != ENTRY_FREE && !u_hazard.tail_q[j]) begin
        logic found;
        found = 1'b0;
        for (int i = 0; i < NUM_HOME_IDS; i++) begin
          if (u_hazard.next_q[j] == hid_t'(i)) begin
            found = 1'b1;
            link_wrong = link_wrong || state_q[i] != ENTRY_WAITING || sel_q[i] != sel_q[j];
            link_wrong = link_wrong || ahead_q[i] != place_of(j) + 1'b1;
          end
        end
        if (!found) begin
          link_wrong = 1'b1;
        end
      end
    end

    // The tail is last, and no two waiters share a place
    for (int e = 0; e < NUM_HOME_IDS; e++) begin
      if (state_q[e] != ENTRY_FREE && u_hazard.tail_q[e]) begin
        tail_count_wrong = tail_count_wrong || entries_of_line(sel_q[e]) != place_of(e) + 1'b1;
      end
      for (int w = e + 1; w < NUM_HOME_IDS; w++) begin
        if (state_q[e] == ENTRY_WAITING && state_q[w] == ENTRY_WAITING && sel_q[e] == sel_q[w] &&
            ahead_q[e] == ahead_q[w]) begin
          ahead_repeated = 1'b1;
        end
      end
    end

    // A held wake belongs to a tracker that already holds its line. Its age
    // plus the trackers that the round robin still puts ahead of it stays
    // within the bound, because every cycle wakes one of those.
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      wake_age_t ahead_in_turn;
      ahead_in_turn = '0;
      for (int i = 0; i < NUM_TRACKERS; i++) begin
        if (i != t && (wake_turn_mask[t] ? (wake_turn_mask[i] && i < t) :
                                           (wake_turn_mask[i] || i < t))) begin
          ahead_in_turn = ahead_in_turn + 1'b1;
        end
      end
      if (wake_owed_q[t] != u_hazard.wake_pending_q[t] ||
          (wake_owed_q[t] && state_q[t] != ENTRY_HELD) ||
          (!wake_owed_q[t] && wake_age_q[t] != '0) ||
          (wake_owed_q[t] && 32'(wake_age_q[t]) + 32'(ahead_in_turn) > WAKE_BOUND)) begin
        wake_record_wrong = 1'b1;
      end
    end
  end

  `SPH_ASSERT(entry_state_a, !entry_state_wrong, clk_i, rst_ni)
  `SPH_ASSERT(link_a, !link_wrong, clk_i, rst_ni)
  `SPH_ASSERT(tail_count_a, !tail_count_wrong, clk_i, rst_ni)
  `SPH_ASSERT(ahead_unique_a, !ahead_repeated, clk_i, rst_ni)
  `SPH_ASSERT(wake_record_a, !wake_record_wrong, clk_i, rst_ni)

  // Claim refused in a row, to show that the claim bound and the stall are reached
  logic [3:0] claim_refused_run_q;
  logic claim_bound_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_refused_run_q <= '0;
    end else if (claim_valid_i && !claim_ready && claim_refused_run_q != '1) begin
      claim_refused_run_q <= claim_refused_run_q + 1'b1;
    end else if (!claim_valid_i || claim_ready) begin
      claim_refused_run_q <= '0;
    end
  end

  assign claim_bound_reached = claim_valid_i && claim_ready &&
      claim_refused_run_q == 4'(CLAIM_PRIORITY_CYCLES);

  // Every count of refused claim cycles agrees, and the stall comes exactly at the bound
  logic claim_count_wrong;

  assign claim_count_wrong =
      (32'(u_hazard.claim_refused_q) > CLAIM_PRIORITY_CYCLES) ||
      (4'(u_hazard.claim_refused_q) != claim_refused_run_q) ||
      (u_hazard.r_stall_q != (32'(u_hazard.claim_refused_q) == CLAIM_PRIORITY_CYCLES));

  `SPH_ASSERT(claim_count_a, !claim_count_wrong, clk_i, rst_ni)

  `SPH_COVER(claim_bound_reached_c, claim_bound_reached, clk_i, rst_ni)
  `SPH_COVER(stall_reached_c, r_stall, clk_i, rst_ni)

  `SPH_ASSERT(one_holder_per_line_a, !two_holders, clk_i, rst_ni)
  `SPH_ASSERT(insert_busy_a, !insert_busy_wrong, clk_i, rst_ni)
  `SPH_ASSERT(claim_answer_a, !claim_answer_wrong, clk_i, rst_ni)
  `SPH_ASSERT(evict_absorber_a, !absorber_wrong, clk_i, rst_ni)
  `SPH_ASSERT(wake_in_turn_a, !wake_out_of_turn, clk_i, rst_ni)
  `SPH_ASSERT(wake_bound_a, !wake_late, clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (!two_holders);
      assert (!insert_busy_wrong);
      assert (!claim_answer_wrong);
      assert (!absorber_wrong);
      assert (!wake_out_of_turn);
      assert (!wake_late);
      assert (!entry_state_wrong);
      assert (!link_wrong);
      assert (!tail_count_wrong);
      assert (!ahead_repeated);
      assert (!wake_record_wrong);
      assert (!claim_count_wrong);
      assert (32'(u_hazard.claim_wait_q) == 32'(u_hazard.claim_refused_q));
      cover (claim_bound_reached);
      cover (r_stall);
    end
  end
`endif

endmodule
