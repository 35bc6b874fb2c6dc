// Address hazard unit. Every home id with a line in flight holds one CAM entry,
// and the entries of one line form a wait list in arrival order with exactly
// one active entry at its head. Searches are compared in cycle 1 and reduced in
// cycle 2, where lane R inserts or appends, and a bypass compare against the
// entry inserted one cycle earlier keeps back-to-back operations ordered. A
// hand-off swaps a tracker at the head for a done-ack entry, which lane E then
// treats as an idle line.
module sph_hazard
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lane R search and insert
    input  logic       r_search_valid_i,
    input  line_addr_t r_search_line_i,
    output logic       r_busy_o,
    input  logic       r_insert_valid_i,
    input  hid_t       r_insert_hid_i,
    output logic       r_stall_o,

    // Lane E search
    input  logic                          e_search_valid_i,
    input  line_addr_t                    e_search_line_i,
    output logic                          e_busy_o,
    output hid_t                          e_active_hid_o,
    // The same home id decoded to the trackers, for the absorb's steering
    output logic       [NUM_TRACKERS-1:0] e_active_trackers_o,

    // Back-invalidation slot claim
    input  logic       claim_valid_i,
    output logic       claim_ready_o,
    input  hid_t       claim_hid_i,
    input  line_addr_t claim_line_i,
    output logic       claim_done_valid_o,
    output logic       claim_done_busy_o,
    output hid_t       claim_done_hid_o,

    // Releases of trackers and done-ack entries, and of slots
    input logic release_valid_i,
    input hid_t release_hid_i,
    input logic slot_release_valid_i,
    input hid_t slot_release_hid_i,

    // Tracker hands its line to a done-ack entry, with the tracker also one-hot
    input logic                    handoff_valid_i,
    input hid_t                    handoff_hid_i,
    input logic [NUM_TRACKERS-1:0] handoff_trackers_i,
    input hid_t                    handoff_to_i,

    output logic wake_valid_o,
    output hid_t wake_hid_o
);

  `include "sph_assert.svh"

  localparam int unsigned NUM_ENTRIES = NUM_HOME_IDS;

  // Counts the refused cycles of a waiting claim
  localparam int unsigned CLAIM_COUNT_W = $clog2(CLAIM_PRIORITY_CYCLES + 1);

  typedef logic [SF_LINE_W-1:0] cam_line_t;
  typedef logic [NUM_ENTRIES-1:0] entry_vec_t;
  typedef logic [NUM_TRACKERS-1:0] tracker_vec_t;

  function automatic entry_vec_t range_mask(int unsigned low, int unsigned high);
    entry_vec_t mask;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      mask[i] = (i >= low) && (i < high);
    end
    return mask;
  endfunction

  localparam entry_vec_t DONE_ACK_MASK = range_mask(DONE_ACK_HID_BASE, NUM_HOME_IDS);

  // Slice-select bits are the same for every line of this slice
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cam_line_t cam_line(line_addr_t line);
    return line[LINE_ADDR_W-1:SLICE_BITS];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ids past the last entry decode to nothing, so no table is indexed past its end
  function automatic entry_vec_t decode(hid_t hid);
    entry_vec_t vec;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      vec[i] = (hid == hid_t'(i));
    end
    return vec;
  endfunction

  function automatic tracker_vec_t decode_tracker(hid_t hid);
    tracker_vec_t vec;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      vec[i] = (hid == hid_t'(i));
    end
    return vec;
  endfunction

  function automatic hid_t encode(entry_vec_t vec);
    hid_t index;
    index = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (vec[i]) begin
        index = index | hid_t'(i);
      end
    end
    return index;
  endfunction

  // Moves a one-hot pointer at the handed-off tracker over to its done-ack entry
  function automatic entry_vec_t rename(entry_vec_t vec, entry_vec_t from, entry_vec_t to);
    return (vec & ~from) | (((vec & from) != '0) ? to : '0);
  endfunction

  // Entry state
  entry_vec_t valid_q, valid_d;
  entry_vec_t active_q, active_d;
  entry_vec_t tail_q, tail_d;
  hid_t next_q[NUM_ENTRIES];
  hid_t next_d[NUM_ENTRIES];
  cam_line_t line_q[NUM_ENTRIES];

  // Claim priority
  logic [CLAIM_COUNT_W-1:0] claim_refused_q, claim_refused_d;
  logic claim_take;
  logic claim_refused;
  logic r_stall_q;

  // Cycle 1 to 2 registers
  entry_vec_t r_match_q, r_match_d;
  entry_vec_t r_compare;
  logic r_valid_q;
  logic r_claim_q;
  hid_t r_claim_hid_q;
  cam_line_t r_line_q;
  logic r_bypass_q, r_bypass_d;
  hid_t last_insert_hid_q;

  entry_vec_t e_match_q, e_match_d;
  entry_vec_t e_compare;
  logic e_bypass_q, e_bypass_d;

  logic r_port_valid;
  logic r_port_claim;
  cam_line_t r_port_line;
  cam_line_t e_port_line;

  // Releases and hand-off
  entry_vec_t release_vec;
  entry_vec_t slot_release_vec;
  entry_vec_t freed_vec;
  hid_t release_next;
  hid_t slot_release_next;
  logic release_has_next;
  logic slot_release_has_next;
  entry_vec_t handoff_from_vec;
  entry_vec_t handoff_to_vec;
  hid_t handoff_next;
  logic handoff_tail;
  cam_line_t handoff_line;

  // Cycle 2 reduce
  entry_vec_t last_insert_vec;
  logic last_freed;
  logic last_handed_off;
  entry_vec_t r_live;
  entry_vec_t r_tail_vec;
  entry_vec_t append_vec;
  logic r_busy;
  logic insert_valid;
  hid_t insert_hid;
  entry_vec_t insert_vec;

  entry_vec_t e_active_vec;
  hid_t e_found_hid;
  hid_t e_found_next;
  logic e_found_has_next;

  // Wakes held back for lane R
  tracker_vec_t wake_pending_q, wake_pending_d;
  logic wake_held_q;
  tracker_vec_t wake_grant;
  logic [TRACKER_W-1:0] wake_grant_index;
  logic wake_grant_valid;

  // Claim port and lane R priority
  assign claim_ready_o = !r_search_valid_i;
  assign claim_take = claim_valid_i && !r_search_valid_i;
  assign claim_refused = claim_valid_i && r_search_valid_i;
  assign r_stall_o = r_stall_q;

  always_comb begin
    claim_refused_d = claim_refused_q;
    if (!claim_valid_i || claim_take) begin
      claim_refused_d = '0;
    end else if (claim_refused_q != '1) begin
      claim_refused_d = claim_refused_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_refused_q <= '0;
      r_stall_q <= 1'b0;
    end else begin
      claim_refused_q <= claim_refused_d;
      r_stall_q <= claim_refused && (claim_refused_q >= CLAIM_COUNT_W'(CLAIM_PRIORITY_CYCLES - 1));
    end
  end

  assign r_port_claim = claim_take;
  assign r_port_valid = r_search_valid_i || claim_valid_i;
  assign r_port_line = r_search_valid_i ? cam_line(r_search_line_i) : cam_line(claim_line_i);
  assign e_port_line = cam_line(e_search_line_i);

  // Release and hand-off decode
  assign release_vec = release_valid_i ? decode(release_hid_i) : '0;
  assign slot_release_vec = slot_release_valid_i ? decode(slot_release_hid_i) : '0;
  assign freed_vec = release_vec | slot_release_vec;
  assign handoff_from_vec = entry_vec_t'(handoff_trackers_i);
  assign handoff_to_vec = handoff_valid_i ? decode(handoff_to_i) : '0;

  assign release_has_next = (release_vec & ~tail_q) != '0;
  assign slot_release_has_next = (slot_release_vec & ~tail_q) != '0;
  assign handoff_tail = (handoff_from_vec & tail_q) != '0;

  // Table reads through one-hot selects
  always_comb begin
    release_next = '0;
    slot_release_next = '0;
    handoff_next = '0;
    handoff_line = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      release_next = release_next | (release_vec[i] ? next_q[i] : '0);
      slot_release_next = slot_release_next | (slot_release_vec[i] ? next_q[i] : '0);
      handoff_next = handoff_next | (handoff_from_vec[i] ? next_q[i] : '0);
      handoff_line = handoff_line | (handoff_from_vec[i] ? line_q[i] : '0);
    end
  end

  // Cycle 1 compare. A hand-off in this cycle moves the match to the done-ack entry.
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      r_compare[i] = r_port_valid && valid_q[i] && (line_q[i] == r_port_line);
      e_compare[i] = e_search_valid_i && valid_q[i] && (line_q[i] == e_port_line);
    end
  end

  assign r_match_d = rename(r_compare, handoff_from_vec, handoff_to_vec);
  assign e_match_d = rename(e_compare, handoff_from_vec, handoff_to_vec);

  // Cycle 2 reduce for lane R. An entry released in this same cycle no longer
  // counts, so a request meeting the release of its line's last entry goes in
  // active instead of appending behind a freed entry.
  assign last_insert_vec = decode(last_insert_hid_q);
  assign last_freed = (last_insert_vec & freed_vec) != '0;
  assign last_handed_off = (last_insert_vec & handoff_from_vec) != '0;
  assign r_live = r_match_q & valid_q & ~freed_vec;
  assign r_tail_vec = r_live & tail_q;
  assign r_busy = r_valid_q && ((r_bypass_q && !last_freed) || (r_live != '0));
  assign r_busy_o = r_busy;

  assign append_vec = rename(
      r_bypass_q ? last_insert_vec : r_tail_vec, handoff_from_vec, handoff_to_vec
  );

  assign insert_valid = r_insert_valid_i || (r_claim_q && !r_busy);
  assign insert_hid = r_insert_valid_i ? r_insert_hid_i : r_claim_hid_q;
  assign insert_vec = insert_valid ? decode(insert_hid) : '0;

  assign claim_done_valid_o = r_claim_q;
  assign claim_done_busy_o = r_busy;
  assign claim_done_hid_o = r_claim_hid_q;

  // Cycle 2 reduce for lane E. A line whose active entry is a done-ack entry,
  // or becomes one now, is idle for evictions. If the active entry is released
  // now, its oldest waiter takes the eviction.
  assign e_active_vec = e_match_q & valid_q & active_q;
  assign e_found_hid = encode(e_active_vec);
  assign e_found_has_next = (e_active_vec & ~tail_q) != '0;

  always_comb begin
    e_found_next = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      e_found_next = e_found_next | (e_active_vec[i] ? next_q[i] : '0);
    end
  end

  // The active entry's tracker bit is taken from the match vectors, so no
  // encode and decode of the home id lie between them and the trackers
  always_comb begin
    e_busy_o = 1'b0;
    e_active_hid_o = e_found_hid;
    e_active_trackers_o = e_active_vec[NUM_TRACKERS-1:0];
    if (e_bypass_q) begin
      e_busy_o = !last_freed && !last_handed_off;
      e_active_hid_o = last_insert_hid_q;
      e_active_trackers_o = last_insert_vec[NUM_TRACKERS-1:0];
    end else if ((e_active_vec & freed_vec) != '0) begin
      e_busy_o = e_found_has_next;
      e_active_hid_o = e_found_next;
      e_active_trackers_o = decode_tracker(e_found_next);
    end else if (e_active_vec != '0) begin
      e_busy_o = (e_active_vec & (DONE_ACK_MASK | handoff_from_vec)) == '0;
    end
  end

  // Bypass compares against this cycle's insert
  assign r_bypass_d = r_port_valid && insert_valid && (r_port_line == r_line_q);
  assign e_bypass_d = e_search_valid_i && insert_valid && !r_busy && (e_port_line == r_line_q);

  // Entry updates
  always_comb begin
    entry_vec_t woken;
    woken = (release_has_next ? decode(release_next) : '0) |
        (slot_release_has_next ? decode(slot_release_next) : '0);

    valid_d = (valid_q & ~freed_vec & ~handoff_from_vec) | handoff_to_vec | insert_vec;
    active_d = (active_q & ~freed_vec & ~handoff_from_vec) | handoff_to_vec | woken |
        (r_busy ? '0 : insert_vec);
    tail_d = (tail_q & ~freed_vec & ~handoff_from_vec) | (handoff_tail ? handoff_to_vec : '0) |
        insert_vec;
    if (insert_valid && r_busy) begin
      tail_d = tail_d & ~append_vec;
    end

    for (int i = 0; i < NUM_ENTRIES; i++) begin
      next_d[i] = next_q[i];
      if (handoff_to_vec[i]) begin
        next_d[i] = handoff_next;
      end
      if (insert_valid && r_busy && append_vec[i]) begin
        next_d[i] = insert_hid;
      end
    end
  end

  // Wakes. Two releases can wake two waiters in one cycle, but lane R takes one
  // wake a cycle, so the extra one waits here. Held wakes go first, round robin,
  // and only trackers ever wait on a line.
  sph_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_wake_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (wake_pending_q),
      .update_i     (1'b1),
      .grant_o      (wake_grant),
      .grant_index_o(wake_grant_index),
      .grant_valid_o(wake_grant_valid)
  );

  always_comb begin
    wake_valid_o = 1'b0;
    wake_hid_o = '0;
    wake_pending_d = wake_pending_q;
    if (wake_held_q) begin
      wake_valid_o = 1'b1;
      wake_hid_o = hid_t'(wake_grant_index);
      wake_pending_d = wake_pending_q & ~wake_grant;
      if (release_has_next) begin
        wake_pending_d = wake_pending_d | decode_tracker(release_next);
      end
      if (slot_release_has_next) begin
        wake_pending_d = wake_pending_d | decode_tracker(slot_release_next);
      end
    end else if (release_has_next) begin
      wake_valid_o = 1'b1;
      wake_hid_o   = release_next;
      if (slot_release_has_next) begin
        wake_pending_d = decode_tracker(slot_release_next);
      end
    end else if (slot_release_has_next) begin
      wake_valid_o = 1'b1;
      wake_hid_o   = slot_release_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      active_q <= '0;
      tail_q <= '0;
      r_match_q <= '0;
      r_valid_q <= 1'b0;
      r_claim_q <= 1'b0;
      r_bypass_q <= 1'b0;
      e_match_q <= '0;
      e_bypass_q <= 1'b0;
      wake_pending_q <= '0;
      wake_held_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      active_q <= active_d;
      tail_q <= tail_d;
      r_match_q <= r_match_d;
      r_valid_q <= r_port_valid;
      r_claim_q <= r_port_claim;
      r_bypass_q <= r_bypass_d;
      e_match_q <= e_match_d;
      e_bypass_q <= e_bypass_d;
      wake_pending_q <= wake_pending_d;
      wake_held_q <= wake_pending_d != '0;
    end
  end

  // Payload registers, qualified by the valid flags above
  always_ff @(posedge clk_i) begin
    next_q <= next_d;
    r_line_q <= r_port_line;
    r_claim_hid_q <= claim_hid_i;
    last_insert_hid_q <= insert_hid;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (insert_vec[i]) begin
        line_q[i] <= r_line_q;
      end else if (handoff_to_vec[i]) begin
        line_q[i] <= handoff_line;
      end
    end
  end

  // The table-wide checks run in simulation and in the proof, which reads the
  // source with SYNTHESIS defined.
`ifdef FORMAL
  `define SPH_HAZARD_CHECKS
`elsif SYNTHESIS
`else
  `define SPH_HAZARD_CHECKS
`endif

`ifdef SPH_HAZARD_CHECKS
  // A free entry that is still flagged or linked. The testbench also calls this
  // on a hand-built table, to show that the check can fire.
  function automatic logic links_to_free(entry_vec_t valid, entry_vec_t active, entry_vec_t tail,
                                         hid_t next[NUM_ENTRIES]);
    logic free_linked;
    free_linked = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (!valid[i] && (active[i] || tail[i])) begin
        free_linked = 1'b1;
      end
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (valid[j] && !tail[j] && next[j] == hid_t'(i) && !valid[i]) begin
          free_linked = 1'b1;
        end
      end
    end
    return free_linked;
  endfunction

  // Invariant checks over the whole table
  logic two_active;
  logic free_linked;
  logic two_tails;
  logic done_ack_waiting;

  assign free_linked = links_to_free(valid_q, active_q, tail_q, next_q);

  always_comb begin
    two_active = 1'b0;
    two_tails  = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (i != j && valid_q[i] && valid_q[j] && line_q[i] == line_q[j]) begin
          if (active_q[i] && active_q[j]) begin
            two_active = 1'b1;
          end
          if (tail_q[i] && tail_q[j]) begin
            two_tails = 1'b1;
          end
        end
      end
    end
  end

  assign done_ack_waiting = (valid_q & ~active_q & DONE_ACK_MASK) != '0;

  // Every entry's line has an active entry, so a release never leaves waiters behind
  logic orphan;

  always_comb begin
    orphan = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic has_head;
      has_head = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        has_head = has_head || (valid_q[j] && active_q[j] && line_q[j] == line_q[i]);
      end
      orphan = orphan || (valid_q[i] && !has_head);
    end
  end

  // List shape: every waiter is linked from an entry of its line, every line
  // has a tail, and slots never wait. Together they rule out a line without a
  // head, and the proof needs them to get there.
  logic waiter_unlinked;
  logic line_without_tail;
  logic slot_waiting;

  always_comb begin
    waiter_unlinked   = 1'b0;
    line_without_tail = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic linked;
      logic has_tail;
      linked   = 1'b0;
      has_tail = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        linked = linked || (valid_q[j] && !tail_q[j] && next_q[j] == hid_t'(i) &&
                            line_q[j] == line_q[i]);
        has_tail = has_tail || (valid_q[j] && tail_q[j] && line_q[j] == line_q[i]);
      end
      waiter_unlinked   = waiter_unlinked || (valid_q[i] && !active_q[i] && !linked);
      line_without_tail = line_without_tail || (valid_q[i] && !has_tail);
    end
  end

  assign slot_waiting = (valid_q & ~active_q & range_mask(SLOT_HID_BASE, DONE_ACK_HID_BASE)) != '0;

  // Done-ack entries becoming active in this cycle
  entry_vec_t done_ack_raised;

  assign done_ack_raised = (active_d & ~active_q & DONE_ACK_MASK);

  `SPH_ASSERT(handoff_trackers_a, handoff_trackers_i == (handoff_valid_i ? decode_tracker(
              handoff_hid_i) : '0), clk_i, rst_ni)
  `SPH_ASSERT(active_trackers_a,
              e_busy_o |-> e_active_trackers_o == decode_tracker(e_active_hid_o), clk_i, rst_ni)
  `SPH_ASSERT(one_active_per_line_a, !two_active, clk_i, rst_ni)
  `SPH_ASSERT(no_orphan_a, !orphan, clk_i, rst_ni)
  `SPH_ASSERT(one_tail_per_line_a, !two_tails, clk_i, rst_ni)
  `SPH_ASSERT(free_not_linked_a, !free_linked, clk_i, rst_ni)
  `SPH_ASSERT(done_ack_never_waits_a, !done_ack_waiting, clk_i, rst_ni)
  `SPH_ASSERT(waiter_linked_a, !waiter_unlinked, clk_i, rst_ni)
  `SPH_ASSERT(line_has_tail_a, !line_without_tail, clk_i, rst_ni)
  `SPH_ASSERT(slot_never_waits_a, !slot_waiting, clk_i, rst_ni)
  `SPH_ASSERT(done_ack_only_by_handoff_a, done_ack_raised == handoff_to_vec, clk_i, rst_ni)
  `SPH_ASSERT(release_active_a, (freed_vec & ~(valid_q & active_q)) == '0, clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(release_kind_a,
              (release_vec & ~range_mask(0, NUM_TRACKERS) & ~DONE_ACK_MASK) == '0 &&
              (slot_release_vec & ~range_mask(SLOT_HID_BASE, DONE_ACK_HID_BASE)) == '0 &&
              (!release_valid_i || release_vec != '0) &&
              (!slot_release_valid_i || slot_release_vec != '0), clk_i, rst_ni)
  `SPH_ASSERT(handoff_from_active_tracker_a,
              handoff_valid_i |-> ((handoff_from_vec & valid_q & active_q) != '0 &&
                                   hid_is_tracker(handoff_hid_i) &&
                                   (handoff_from_vec & freed_vec) == '0), clk_i, rst_ni)
  `SPH_ASSERT(handoff_to_free_done_ack_a,
              handoff_valid_i |-> ((handoff_to_vec & ~valid_q & DONE_ACK_MASK) != '0),
              clk_i, rst_ni)
  `SPH_ASSERT(wake_active_tracker_a,
              wake_valid_o |-> ((decode(wake_hid_o) & valid_q & active_d) != '0 &&
                                hid_is_tracker(wake_hid_o)), clk_i, rst_ni)
  // verilog_format: on
  `SPH_ASSERT(insert_free_a, (insert_vec & valid_q) == '0 && (!insert_valid || insert_vec != '0),
              clk_i, rst_ni)
  `SPH_ASSERT(insert_not_released_a, (insert_vec & freed_vec) == '0, clk_i, rst_ni)
  `SPH_ASSERT(insert_after_search_a, r_insert_valid_i |-> (r_valid_q && !r_claim_q), clk_i, rst_ni)
  `SPH_ASSERT(insert_is_tracker_a, r_insert_valid_i |-> hid_is_tracker(r_insert_hid_i), clk_i,
              rst_ni)
  `SPH_ASSERT(claim_is_slot_a, claim_valid_i |-> hid_is_slot(claim_hid_i), clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(r_tail_onehot_a, r_tail_vec, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(e_active_onehot_a, e_active_vec, clk_i, rst_ni)
  `SPH_ASSERT(e_bypass_alone_a, e_bypass_q |-> (e_active_vec == '0), clk_i, rst_ni)
  `SPH_ASSERT(wake_held_matches_a, wake_held_q == wake_grant_valid, clk_i, rst_ni)

  // The claim waits at most CLAIM_PRIORITY_CYCLES refused cycles, is taken in
  // the next, and is done one cycle later: CLAIM_PRIORITY_CYCLES + 2 cycles in all.
  `SPH_ASSERT_STABLE(claim_stable_a, claim_valid_i, claim_ready_o, {claim_hid_i, claim_line_i},
                     clk_i, rst_ni)
  `SPH_ASSERT(r_stall_honoured_a, r_stall_o |-> !r_search_valid_i, clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(claim_bound_a,
              (claim_valid_i && !claim_ready_o) [* CLAIM_PRIORITY_CYCLES] |=> claim_ready_o,
              clk_i, rst_ni)
  // verilog_format: on
  `SPH_ASSERT(claim_done_next_a, (claim_valid_i && claim_ready_o) |=> claim_done_valid_o, clk_i,
              rst_ni)

`ifdef FORMAL
  // Legal use of the ports, then the properties in immediate form
  logic past_wake_valid;
  hid_t past_wake_hid;
  logic [CLAIM_COUNT_W:0] claim_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_wake_valid <= 1'b0;
      claim_wait_q <= '0;
    end else begin
      past_wake_valid <= wake_valid_o;
      if (!claim_valid_i || claim_ready_o) begin
        claim_wait_q <= '0;
      end else begin
        claim_wait_q <= claim_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    past_wake_hid <= wake_hid_o;
  end

  // A tracker with a wake still held here has not looked up, so it cannot release
  entry_vec_t wake_held_vec;

  always_comb begin
    wake_held_vec = '0;
    wake_held_vec[NUM_TRACKERS-1:0] = wake_pending_q;
  end

  // verilog_format: off
  always_comb begin
    if (rst_ni) begin
      assume ((release_vec & ~(valid_q & active_q)) == '0);
      assume ((slot_release_vec & ~(valid_q & active_q)) == '0);
      assume (!release_valid_i || (release_vec & ~DONE_ACK_MASK &
                                   ~range_mask(0, NUM_TRACKERS)) == '0);
      assume (!release_valid_i || release_vec != '0);
      assume (!slot_release_valid_i ||
              (slot_release_vec & range_mask(SLOT_HID_BASE, DONE_ACK_HID_BASE)) != '0);
      assume ((freed_vec & wake_held_vec) == '0);
      assume ((release_vec & wake_held_vec) == '0);
      assume (!handoff_valid_i ||
              ((handoff_from_vec & valid_q & active_q & range_mask(0, NUM_TRACKERS)) != '0 &&
               (handoff_to_vec & ~valid_q & DONE_ACK_MASK) != '0 &&
               (handoff_from_vec & (freed_vec | wake_held_vec)) == '0));
      assume (r_insert_valid_i == (r_valid_q && !r_claim_q));
      assume (!r_insert_valid_i || (r_insert_hid_i < hid_t'(NUM_TRACKERS) &&
                                    (decode(r_insert_hid_i) & valid_q) == '0));
      assume (!claim_valid_i ||
              ((decode(claim_hid_i) & ~valid_q &
                range_mask(SLOT_HID_BASE, DONE_ACK_HID_BASE)) != '0 &&
               !(r_claim_q && claim_hid_i == r_claim_hid_q)));
      assume (!r_stall_o || !r_search_valid_i);
      assert (!two_active);
      assert (!waiter_unlinked);
      assert (!line_without_tail);
      assert (!slot_waiting);
      assert (!orphan);
      assert (!done_ack_waiting);
      assert (done_ack_raised == handoff_to_vec);
      assert (claim_wait_q <= (CLAIM_COUNT_W + 1)'(CLAIM_PRIORITY_CYCLES));
      assert (!past_wake_valid || ((decode(past_wake_hid) & valid_q & active_q) != '0));
      assert (wake_held_q == (wake_pending_q != '0));
    end
  end
  // verilog_format: on
`endif
`endif
  `undef SPH_HAZARD_CHECKS

endmodule
