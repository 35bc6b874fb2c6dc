// Tracker picks for lane R, refusal counts and resend grants. A free tracker is
// reserved for the next refused requester in round robin as soon as one is
// pending, so a resent request always finds its tracker waiting. Picks are made
// one cycle ahead from the engine's registered free flags, with our own recent
// allocations masked until those flags show them.
module sph_ingress_grant
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter int unsigned RESEND_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NUM_TRACKERS-1:0] trk_free_i,

    // Picks offered to lane R in cycle 1
    output logic     new_avail_o,
    output tracker_t new_tracker_o,
    output logic     res_avail_o,
    output tracker_t res_tracker_o,
    input  logic     take_new_i,
    input  logic     take_res_i,

    // Refusals and reservations
    input  logic       refuse_valid_i,
    input  agent_t     refuse_agent_i,
    input  logic       io_refuse_i,
    output agent_vec_t res_held_o,
    output logic       io_res_held_o,
    input  logic       res_use_valid_i,
    input  agent_t     res_use_agent_i,
    input  logic       io_res_use_i,
    input  logic       io_new_use_i,

    // Resend flits towards the response router
    output logic   resend_valid_o,
    output agent_t resend_agent_o,
    input  logic   resend_pop_i
);

  `include "sph_assert.svh"

  localparam int unsigned COUNT_W = TXN_W + 1;
  localparam int unsigned NUM_REQUESTERS = NUM_AGENTS + 1;
  localparam int unsigned IO_INDEX = NUM_AGENTS;
  localparam int unsigned REQ_IDX_W = $clog2(NUM_REQUESTERS);

  typedef logic [NUM_TRACKERS-1:0] trk_vec_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic trk_vec_t lowest(trk_vec_t vec);
    return vec & (~vec + 1'b1);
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
  trk_vec_t res_pick_q, res_pick_d;
  trk_vec_t reserved_q, reserved_d;
  trk_vec_t recent_q[3];
  trk_vec_t lane_take;
  trk_vec_t grant_take;
  trk_vec_t available;
  trk_vec_t res_kept;

  count_t refused_q[NUM_AGENTS];
  count_t refused_d[NUM_AGENTS];
  count_t held_q[NUM_AGENTS];
  count_t held_d[NUM_AGENTS];
  logic io_refused_q, io_refused_d;
  logic io_held_q, io_held_d;

  logic [NUM_REQUESTERS-1:0] pending;
  logic [NUM_REQUESTERS-1:0] rr_grant;
  // The top index bit only selects the I/O bridge, which grant_to_io covers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REQ_IDX_W-1:0] rr_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rr_valid;
  logic grant_fire;
  logic grant_to_io;
  agent_t grant_agent;

  logic resend_full;
  logic resend_empty;
  // Occupancy is not needed, the full flag gates the grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RESEND_DEPTH+1)-1:0] resend_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Round robin over refused requesters
  always_comb begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      pending[a] = (refused_q[a] != '0);
    end
    pending[IO_INDEX] = io_refused_q;
  end

  sph_rr_arb #(
      .N(NUM_REQUESTERS)
  ) u_grant_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (pending),
      .update_i     (grant_fire),
      .grant_o      (rr_grant),
      .grant_index_o(rr_index),
      .grant_valid_o(rr_valid)
  );

  // A pending refusal takes the free tracker ahead of any new request
  assign grant_fire = rr_valid && (new_pick_q != '0) && !resend_full;
  assign grant_to_io = rr_grant[IO_INDEX];
  assign grant_agent = agent_t'(rr_index);

  assign new_avail_o = (new_pick_q != '0) && !grant_fire;
  assign new_tracker_o = encode(new_pick_q);
  assign res_avail_o = (res_pick_q != '0);
  assign res_tracker_o = encode(res_pick_q);

  // Picks for the next cycle
  assign lane_take = (take_new_i ? new_pick_q : '0) | (take_res_i ? res_pick_q : '0);
  assign grant_take = grant_fire ? new_pick_q : '0;
  assign reserved_d = (reserved_q | grant_take) & ~(take_res_i ? res_pick_q : '0);
  assign available = trk_free_i & ~reserved_d & ~lane_take & ~recent_q[0] & ~recent_q[1] &
      ~recent_q[2];
  assign new_pick_d = lowest(available);

  // Both reserved picks are ready before lane R decides, which only selects one
  assign res_kept = reserved_q | grant_take;
  assign res_pick_d = take_res_i ? lowest(res_kept & ~res_pick_q) : lowest(res_kept);

  // Refusal and reservation counts
  always_comb begin
    refused_d = refused_q;
    held_d = held_q;
    io_refused_d = io_refused_q;
    io_held_d = io_held_q;
    if (refuse_valid_i) begin
      refused_d[refuse_agent_i] = refused_d[refuse_agent_i] + 1'b1;
    end
    if (res_use_valid_i) begin
      held_d[res_use_agent_i] = held_d[res_use_agent_i] - 1'b1;
    end
    if (io_refuse_i) begin
      io_refused_d = 1'b1;
    end
    if (io_res_use_i) begin
      io_held_d = 1'b0;
    end
    // A bridge that found a free tracker after all no longer waits for a grant
    if (io_new_use_i) begin
      io_refused_d = 1'b0;
    end
    if (grant_fire) begin
      if (grant_to_io) begin
        io_refused_d = 1'b0;
        io_held_d = 1'b1;
      end else begin
        for (int a = 0; a < NUM_AGENTS; a++) begin
          if (rr_grant[a]) begin
            refused_d[a] = refused_d[a] - 1'b1;
            held_d[a] = held_d[a] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      res_held_o[a] = (held_q[a] != '0);
    end
  end
  assign io_res_held_o = io_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_pick_q <= '0;
      res_pick_q <= '0;
      reserved_q <= '0;
      recent_q <= '{default: '0};
      refused_q <= '{default: '0};
      held_q <= '{default: '0};
      io_refused_q <= 1'b0;
      io_held_q <= 1'b0;
    end else begin
      new_pick_q <= new_pick_d;
      res_pick_q <= res_pick_d;
      reserved_q <= reserved_d;
      recent_q[0] <= lane_take;
      recent_q[1] <= recent_q[0];
      recent_q[2] <= recent_q[1];
      refused_q <= refused_d;
      held_q <= held_d;
      io_refused_q <= io_refused_d;
      io_held_q <= io_held_d;
    end
  end

  // Resend flits, none for the I/O bridge
  sph_fifo #(
      .WIDTH(AGENT_W),
      .DEPTH(RESEND_DEPTH)
  ) u_resend_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (grant_fire && !grant_to_io),
      .data_i (grant_agent),
      .full_o (resend_full),
      .pop_i  (resend_pop_i),
      .data_o (resend_agent_o),
      .empty_o(resend_empty),
      .count_o(resend_count)
  );

  assign resend_valid_o = !resend_empty;

`ifndef SYNTHESIS
  // Every reservation is backed by exactly one reserved tracker
  int unsigned held_total;
  int unsigned reserved_total;

  always_comb begin
    held_total = io_held_q ? 1 : 0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      held_total += int'(held_q[a]);
    end
    reserved_total = $countones(reserved_q);
  end

  `SPH_ASSERT(reservations_backed_a, held_total == reserved_total, clk_i, rst_ni)
  `SPH_ASSERT(reserved_free_a, (reserved_q & ~trk_free_i) == '0, clk_i, rst_ni)
  `SPH_ASSERT(take_new_valid_a, take_new_i |-> new_avail_o, clk_i, rst_ni)
  `SPH_ASSERT(take_res_valid_a, take_res_i |-> res_avail_o, clk_i, rst_ni)
  `SPH_ASSERT(res_use_held_a, res_use_valid_i |-> res_held_o[res_use_agent_i], clk_i, rst_ni)
  `SPH_ASSERT(io_res_use_held_a, io_res_use_i |-> io_held_q, clk_i, rst_ni)
  `SPH_ASSERT(io_new_use_not_held_a, io_new_use_i |-> !io_held_q, clk_i, rst_ni)
  `SPH_ASSERT(io_grant_while_waiting_a, (grant_fire && grant_to_io) |-> !io_held_q, clk_i, rst_ni)
  `SPH_ASSERT(one_take_a, !(take_new_i && take_res_i), clk_i, rst_ni)
  `SPH_ASSERT(new_pick_free_a, (new_pick_q & ~trk_free_i) == '0, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(new_pick_onehot_a, new_pick_q, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(res_pick_onehot_a, res_pick_q, clk_i, rst_ni)

  always_comb begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      refused_ok_a :
      assert (rst_ni !== 1'b1 || refused_q[a] != '1)
      else $error("%m: refusal count of agent %0d saturated", a);
    end
  end
`endif

endmodule
