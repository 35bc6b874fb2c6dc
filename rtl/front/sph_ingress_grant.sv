// Tracker picks for lane R, refusal counts and resend grants. A grant keeps a
// park entry, never a tracker, and goes out whenever a refusal is owed one and
// an entry is neither parked nor kept. Picks are made one cycle ahead from the
// engine's registered free flags, with our own recent takes masked until those
// flags show them.
module sph_ingress_grant
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter  int unsigned RESEND_DEPTH = 4,
    parameter  int unsigned ENTRIES      = PARK_ENTRIES,
    localparam int unsigned PARK_COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_TRACKERS-1:0] trk_free_i,

    // Tracker pick offered to lane R in cycle 1
    output logic     new_avail_o,
    output tracker_t new_tracker_o,
    input  logic     take_new_i,

    // Park occupancy and admission room for new requests
    input  logic [PARK_COUNT_W-1:0] park_used_i,
    output logic [PARK_COUNT_W-1:0] park_kept_o,
    output logic                    park_room_o,

    // Refusals and kept entries
    input  logic       refuse_valid_i,
    input  agent_t     refuse_agent_i,
    output agent_vec_t held_o,
    input  logic       kept_use_valid_i,
    input  agent_t     kept_use_agent_i,

    // Resend flits towards the response router
    output logic   resend_valid_o,
    output agent_t resend_agent_o,
    input  logic   resend_pop_i
);

  `include "sph_assert.svh"

  localparam int unsigned COUNT_W = TXN_W + 1;
  localparam int unsigned OWED_W = COUNT_W + AGENT_W;

  typedef logic [NUM_TRACKERS-1:0] trk_vec_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [PARK_COUNT_W-1:0] park_count_t;

  // Lowest set bit, by a prefix fill rather than the carry chain of x & -x
  function automatic trk_vec_t lowest(trk_vec_t vec);
    trk_vec_t at_or_above;
    at_or_above = vec;
    for (int distance = 1; distance < NUM_TRACKERS; distance = distance * 2) begin
      at_or_above = at_or_above | (at_or_above << distance);
    end
    return vec & ~(at_or_above << 1);
  endfunction

  function automatic tracker_t encode(trk_vec_t vec);
    tracker_t index;
    index = '0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (vec[i]) begin
        index = index | tracker_t'(i);
      end
    end
    return index;
  endfunction

  trk_vec_t new_pick_q, new_pick_d;
  trk_vec_t recent_q[3];
  trk_vec_t lane_take;
  trk_vec_t available;
  trk_vec_t pick_kept;
  trk_vec_t pick_past_take;

  count_t refused_q[NUM_AGENTS];
  count_t refused_d[NUM_AGENTS];
  count_t held_q[NUM_AGENTS];
  count_t held_d[NUM_AGENTS];
  owed_t owed_q, owed_d;
  owed_t owed_above, owed_below;
  park_count_t kept_q, kept_d;
  park_count_t kept_above, kept_below;
  park_count_t park_free;

  logic [NUM_AGENTS-1:0] pending_q, pending_d;
  logic [NUM_AGENTS-1:0] refused_single;
  logic [NUM_AGENTS-1:0] rr_grant;
  agent_t rr_index;
  logic rr_valid;
  logic grant_fire;
  logic [NUM_AGENTS-1:0] grant_one;
  logic [NUM_AGENTS-1:0] refuse_one;
  logic [NUM_AGENTS-1:0] kept_use_one;

  logic resend_full;
  // Occupancy is not needed, the full flag gates the grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic resend_empty;
  logic [$clog2(RESEND_DEPTH+1)-1:0] resend_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tracker pick for the next cycle. The picks with and without this cycle's
  // take are both formed, and the lane's take only chooses between them.
  assign new_avail_o = (new_pick_q != '0);
  assign new_tracker_o = encode(new_pick_q);
  assign lane_take = take_new_i ? new_pick_q : '0;
  assign available = trk_free_i & ~recent_q[0] & ~recent_q[1] & ~recent_q[2];
  assign pick_kept = lowest(available);
  assign pick_past_take = lowest(available & ~new_pick_q);
  assign new_pick_d = take_new_i ? pick_past_take : pick_kept;

  // Round robin over agents owed a grant, from flags kept beside the counts.
  // A count leaves zero on a refusal and returns to it on the grant of its
  // last refusal.
  always_comb begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      refused_single[a] = (refused_q[a] == count_t'(1));
      pending_d[a] = refuse_one[a] || (pending_q[a] && !(grant_one[a] && refused_single[a]));
    end
  end

  sph_rr_arb #(
      .N(NUM_AGENTS)
  ) u_grant_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pending_q),
      .update_i     (grant_fire),
      .grant_o      (rr_grant),
      .grant_index_o(rr_index),
      .grant_valid_o(rr_valid)
  );

  // Entries neither parked nor kept. Owed grants come before new requests, so
  // a new request parks only when more entries are free than grants are owed.
  // The owed total stands for the round robin's valid, which it equals, to
  // keep the arbiter off the counts' selects.
  assign park_free   = park_count_t'(ENTRIES) - park_used_i - kept_q;
  assign grant_fire  = (owed_q != '0) && (park_free != '0) && !resend_full;
  assign park_room_o = OWED_W'(park_free) > owed_q;

  // Refusal and kept counts. Each agent's counts step on their own one-hot
  // enables, and both neighbours are formed from the flops, so the arbiter's
  // grant only picks one of them. Indexing the counts by the winner put a
  // 32-way mux and an adder behind the arbiter.
  function automatic count_t step(count_t count, logic up, logic down);
    count_t above;
    count_t below;
    count_t result;
    above = count + 1'b1;
    below = count - 1'b1;
    unique case ({
      up, down
    })
      2'b10:   result = above;
      2'b01:   result = below;
      default: result = count;
    endcase
    return result;
  endfunction

  assign grant_one = grant_fire ? rr_grant : '0;

  always_comb begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      refuse_one[a] = refuse_valid_i && (refuse_agent_i == agent_t'(a));
      kept_use_one[a] = kept_use_valid_i && (kept_use_agent_i == agent_t'(a));
      refused_d[a] = step(refused_q[a], refuse_one[a], grant_one[a]);
      held_d[a] = step(held_q[a], grant_one[a], kept_use_one[a]);
    end
  end

  // Totals, with both neighbours formed from the flops as well
  assign owed_above = owed_q + 1'b1;
  assign owed_below = owed_q - 1'b1;
  assign kept_above = kept_q + 1'b1;
  assign kept_below = kept_q - 1'b1;

  always_comb begin
    unique case ({
      refuse_valid_i, grant_fire
    })
      2'b10:   owed_d = owed_above;
      2'b01:   owed_d = owed_below;
      default: owed_d = owed_q;
    endcase
    unique case ({
      grant_fire, kept_use_valid_i
    })
      2'b10:   kept_d = kept_above;
      2'b01:   kept_d = kept_below;
      default: kept_d = kept_q;
    endcase
  end

  always_comb begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      held_o[a] = (held_q[a] != '0);
    end
  end

  assign park_kept_o = kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_pick_q <= '0;
      pending_q <= '0;
      recent_q <= '{default: '0};
      refused_q <= '{default: '0};
      held_q <= '{default: '0};
      owed_q <= '0;
      kept_q <= '0;
    end else begin
      new_pick_q <= new_pick_d;
      pending_q <= pending_d;
      recent_q[0] <= lane_take;
      recent_q[1] <= recent_q[0];
      recent_q[2] <= recent_q[1];
      refused_q <= refused_d;
      held_q <= held_d;
      owed_q <= owed_d;
      kept_q <= kept_d;
    end
  end

  // Resend flits
  sph_fifo #(
      .WIDTH(AGENT_W),
      .DEPTH(RESEND_DEPTH)
  ) u_resend_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (grant_fire),
      .data_i (rr_index),
      .full_o (resend_full),
      .pop_i  (resend_pop_i),
      .data_o (resend_agent_o),
      .empty_o(resend_empty),
      .count_o(resend_count)
  );

  assign resend_valid_o = !resend_empty;

  `SPH_ASSERT(take_new_valid_a, take_new_i |-> new_avail_o, clk_i, rst_ni)
  `SPH_ASSERT(new_pick_free_a, (new_pick_q & ~trk_free_i) == '0, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(new_pick_onehot_a, new_pick_q, clk_i, rst_ni)
  `SPH_ASSERT(kept_use_held_a, kept_use_valid_i |-> held_o[kept_use_agent_i], clk_i, rst_ni)
  `SPH_ASSERT(park_within_entries_a, 32'(park_used_i) + 32'(kept_q) <= ENTRIES, clk_i, rst_ni)
  `SPH_ASSERT(grant_only_when_owed_a, rr_valid == (owed_q != '0), clk_i, rst_ni)

`ifndef SYNTHESIS
  // The totals and flags match the per-agent counts
  int unsigned held_total;
  int unsigned refused_total;
  logic [NUM_AGENTS-1:0] refused_any;

  always_comb begin
    held_total = 0;
    refused_total = 0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      held_total += int'(held_q[a]);
      refused_total += int'(refused_q[a]);
      refused_any[a] = (refused_q[a] != '0);
    end
  end

  `SPH_ASSERT(kept_matches_held_a, held_total == int'(kept_q), clk_i, rst_ni)
  `SPH_ASSERT(owed_matches_refused_a, refused_total == int'(owed_q), clk_i, rst_ni)
  `SPH_ASSERT(pending_matches_refused_a, pending_q == refused_any, clk_i, rst_ni)

  always_comb begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      refused_ok_a :
      assert (rst_ni !== 1'b1 || refused_q[a] != '1)
      else $error("%m: refusal count of agent %0d saturated", a);
    end
  end
`endif

endmodule
