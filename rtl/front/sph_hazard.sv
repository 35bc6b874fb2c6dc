// Address hazard unit. Every home id with a line in flight holds one CAM entry,
// and the entries of one line form a wait list in arrival order with exactly
// one active entry at its head. Searches are compared in cycle 1 and reduced in
// cycle 2, where lane R inserts or appends. A bypass compare against the entry
// inserted one cycle earlier keeps back-to-back operations on a line ordered.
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

    // Lane E search
    input  logic       e_search_valid_i,
    input  line_addr_t e_search_line_i,
    output logic       e_busy_o,
    output hid_t       e_active_hid_o,

    // Back-invalidation slot claim
    input  logic       claim_valid_i,
    output logic       claim_ready_o,
    input  hid_t       claim_hid_i,
    input  line_addr_t claim_line_i,
    output logic       claim_done_valid_o,
    output logic       claim_done_busy_o,
    output hid_t       claim_done_hid_o,

    // Release and wake
    input  logic release_valid_i,
    input  hid_t release_hid_i,
    output logic wake_valid_o,
    output hid_t wake_hid_o
);

  `include "sph_assert.svh"

  localparam int unsigned NUM_ENTRIES = NUM_HOME_IDS;

  typedef logic [SF_LINE_W-1:0] cam_line_t;
  typedef logic [NUM_ENTRIES-1:0] entry_vec_t;

  // Slice-select bits are the same for every line of this slice
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cam_line_t cam_line(line_addr_t line);
    return line[LINE_ADDR_W-1:SLICE_BITS];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Entry state
  entry_vec_t valid_q, valid_d;
  entry_vec_t active_q, active_d;
  entry_vec_t tail_q, tail_d;
  hid_t next_q[NUM_ENTRIES];
  hid_t next_d[NUM_ENTRIES];
  cam_line_t line_q[NUM_ENTRIES];

  // Cycle 1 to 2 registers
  entry_vec_t r_match_q, r_match_d;
  logic r_valid_q;
  logic r_claim_q;
  hid_t r_claim_hid_q;
  cam_line_t r_line_q;
  logic r_bypass_q, r_bypass_d;
  hid_t last_insert_hid_q;

  entry_vec_t e_match_q, e_match_d;
  logic e_bypass_q, e_bypass_d;
  hid_t e_bypass_hid_q;

  logic r_port_valid;
  logic r_port_claim;
  cam_line_t r_port_line;
  cam_line_t e_port_line;

  entry_vec_t release_vec;
  hid_t release_next;
  logic release_has_next;

  entry_vec_t r_live;
  entry_vec_t r_tail_vec;
  hid_t r_tail_hid;
  logic r_busy;
  logic last_released;

  logic insert_valid;
  hid_t insert_hid;

  entry_vec_t e_active_vec;
  hid_t e_found_hid;

  // Claims borrow the R port when lane R has nothing to search
  assign claim_ready_o = !r_search_valid_i;
  assign r_port_claim  = claim_valid_i && !r_search_valid_i;
  assign r_port_valid  = r_search_valid_i || claim_valid_i;
  assign r_port_line   = r_search_valid_i ? cam_line(r_search_line_i) : cam_line(claim_line_i);
  assign e_port_line   = cam_line(e_search_line_i);

  // Cycle 1 compare
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      r_match_d[i] = r_port_valid && valid_q[i] && (line_q[i] == r_port_line);
      e_match_d[i] = e_search_valid_i && valid_q[i] && (line_q[i] == e_port_line);
    end
  end

  // Release decode
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      release_vec[i] = release_valid_i && (release_hid_i == hid_t'(i));
    end
  end

  // Table reads through the decoded release, which stays inside the array
  always_comb begin
    release_next = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (release_vec[i]) begin
        release_next = release_next | next_q[i];
      end
    end
  end

  assign release_has_next = (release_vec & ~tail_q) != '0;
  assign wake_valid_o = release_has_next;
  assign wake_hid_o = release_next;

  // Cycle 2 reduce for lane R. An entry released in this same cycle no longer
  // counts, so a request meeting the release of its line's last entry goes in
  // active instead of appending behind a freed entry.
  assign r_live = r_match_q & valid_q & ~release_vec;
  assign r_tail_vec = r_live & tail_q;
  assign last_released = release_valid_i && (release_hid_i == last_insert_hid_q);
  assign r_busy = r_valid_q && ((r_bypass_q && !last_released) || (r_live != '0));
  assign r_tail_hid = r_bypass_q ? last_insert_hid_q : encode(r_tail_vec);
  assign r_busy_o = r_busy;

  assign insert_valid = r_insert_valid_i || (r_claim_q && !r_busy);
  assign insert_hid = r_insert_valid_i ? r_insert_hid_i : r_claim_hid_q;

  assign claim_done_valid_o = r_claim_q;
  assign claim_done_busy_o = r_busy;
  assign claim_done_hid_o = r_claim_hid_q;

  // Cycle 2 reduce for lane E. The active entry may be released in this cycle,
  // and then its oldest waiter takes the eviction.
  assign e_active_vec = e_match_q & valid_q & active_q;
  assign e_found_hid = encode(e_active_vec);

  always_comb begin
    e_busy_o = 1'b0;
    e_active_hid_o = e_found_hid;
    if (e_bypass_q) begin
      e_busy_o = !(release_valid_i && release_hid_i == e_bypass_hid_q);
      e_active_hid_o = e_bypass_hid_q;
    end else if (e_active_vec != '0) begin
      if (release_valid_i && release_hid_i == e_found_hid) begin
        e_busy_o = release_has_next;
        e_active_hid_o = release_next;
      end else begin
        e_busy_o = 1'b1;
      end
    end
  end

  // Bypass compares against this cycle's insert
  assign r_bypass_d = r_port_valid && insert_valid && (r_port_line == r_line_q);
  assign e_bypass_d = e_search_valid_i && insert_valid && !r_busy && (e_port_line == r_line_q);

  // Entry updates
  always_comb begin
    valid_d  = valid_q;
    active_d = active_q;
    tail_d   = tail_q;
    next_d   = next_q;

    if (release_valid_i) begin
      valid_d[release_hid_i]  = 1'b0;
      active_d[release_hid_i] = 1'b0;
      tail_d[release_hid_i]   = 1'b0;
      if (release_has_next) begin
        active_d[release_next] = 1'b1;
      end
    end

    if (insert_valid) begin
      valid_d[insert_hid]  = 1'b1;
      tail_d[insert_hid]   = 1'b1;
      active_d[insert_hid] = !r_busy;
      if (r_busy) begin
        tail_d[r_tail_hid] = 1'b0;
        next_d[r_tail_hid] = insert_hid;
      end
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
    end
  end

  // Payload registers, qualified by the valid flags above
  always_ff @(posedge clk_i) begin
    next_q <= next_d;
    r_line_q <= r_port_line;
    r_claim_hid_q <= claim_hid_i;
    last_insert_hid_q <= insert_hid;
    e_bypass_hid_q <= insert_hid;
    if (insert_valid) begin
      line_q[insert_hid] <= r_line_q;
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
  // Invariant checks over the whole table
  logic two_active;
  logic free_linked;
  logic two_tails;

  always_comb begin
    two_active  = 1'b0;
    free_linked = 1'b0;
    two_tails   = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (!valid_q[i] && (active_q[i] || tail_q[i])) begin
        free_linked = 1'b1;
      end
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (i != j && valid_q[i] && valid_q[j] && line_q[i] == line_q[j]) begin
          if (active_q[i] && active_q[j]) begin
            two_active = 1'b1;
          end
          if (tail_q[i] && tail_q[j]) begin
            two_tails = 1'b1;
          end
        end
        if (valid_q[j] && !tail_q[j] && next_q[j] == hid_t'(i) && !valid_q[i]) begin
          free_linked = 1'b1;
        end
      end
    end
  end

  // Every entry's line has an active entry, so a release never leaves waiters behind
  logic orphan;

  always_comb begin
    orphan = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (valid_q[i]) begin
        orphan = 1'b1;
        for (int j = 0; j < NUM_ENTRIES; j++) begin
          if (valid_q[j] && active_q[j] && line_q[j] == line_q[i]) begin
            orphan = 1'b0;
          end
        end
        if (orphan) begin
          break;
        end
      end
    end
  end

  `SPH_ASSERT(one_active_per_line_a, !two_active, clk_i, rst_ni)
  `SPH_ASSERT(no_orphan_a, !orphan, clk_i, rst_ni)
  `SPH_ASSERT(one_tail_per_line_a, !two_tails, clk_i, rst_ni)
  `SPH_ASSERT(free_not_linked_a, !free_linked, clk_i, rst_ni)
  `SPH_ASSERT(release_active_a,
              release_valid_i |-> (valid_q[release_hid_i] && active_q[release_hid_i]), clk_i,
              rst_ni)
  `SPH_ASSERT(wake_next_active_a, release_has_next |=> (valid_q[$past(release_next)
                                  ] && active_q[$past(release_next)]), clk_i, rst_ni)
  `SPH_ASSERT(insert_free_a, insert_valid |-> !valid_q[insert_hid], clk_i, rst_ni)
  `SPH_ASSERT(insert_not_released_a,
              !(insert_valid && release_valid_i && insert_hid == release_hid_i), clk_i, rst_ni)
  `SPH_ASSERT(insert_after_search_a, r_insert_valid_i |-> (r_valid_q && !r_claim_q), clk_i, rst_ni)
  `SPH_ASSERT(
      id_in_range_a,
      (!insert_valid || insert_hid < hid_t'(NUM_ENTRIES)) && (!release_valid_i || release_hid_i < hid_t'(NUM_ENTRIES)),
      clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(r_tail_onehot_a, r_tail_vec, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(e_active_onehot_a, e_active_vec, clk_i, rst_ni)
  `SPH_ASSERT(e_bypass_alone_a, e_bypass_q |-> (e_active_vec == '0), clk_i, rst_ni)

`ifdef FORMAL
  // Legal use of the ports, then the ownership properties in immediate form
  logic past_wake_valid;
  hid_t past_wake_hid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_wake_valid <= 1'b0;
    end else begin
      past_wake_valid <= wake_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    past_wake_hid <= wake_hid_o;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!release_valid_i || (valid_q[release_hid_i] && active_q[release_hid_i]));
      assume (r_insert_valid_i == (r_valid_q && !r_claim_q));
      assume (!r_insert_valid_i ||
              (!valid_q[r_insert_hid_i] && r_insert_hid_i < hid_t'(NUM_TRACKERS)));
      assume (!claim_valid_i || (claim_hid_i >= hid_t'(NUM_TRACKERS) &&
                                 claim_hid_i < hid_t'(NUM_ENTRIES) && !valid_q[claim_hid_i] &&
                                 !(r_claim_q && claim_hid_i == r_claim_hid_q)));
      assert (!two_active);
      assert (!orphan);
      assert (!past_wake_valid || (valid_q[past_wake_hid] && active_q[past_wake_hid]));
    end
  end
`endif
`endif
  `undef SPH_HAZARD_CHECKS

endmodule
