// One-hot round robin over trackers for one engine port, with a priority requester and a
// grant held while the port stalls. A held grant goes out from its register, qualified by
// its own request beside the round robin, so a held requester that stops asking is granted
// nothing and the round robin always sees the live requests. The priority requester asks
// through priority_valid_i alone, and index_o names the round robin's or the held grant
// only, so that neither the pick nor the index waits for the priority request. pick_o is
// that same grant one-hot, for payload selects that skip the encode and decode.
module sph_engine_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [    N-1:0] request_i,
    input logic             priority_valid_i,
    input logic [IDX_W-1:0] priority_index_i,
    input logic             ready_i,

    output logic             valid_o,
    output logic [IDX_W-1:0] index_o,
    output logic [    N-1:0] pick_o,
    output logic [    N-1:0] accept_o
);

  `include "sph_assert.svh"

  logic [N-1:0] grant, priority_grant, held_grant;
  logic [N-1:0] rr_grant, rr_next_mask;
  logic rr_valid, rr_wins, use_priority, held_asks;
  logic locked_q, locked_priority_q;
  logic [N-1:0] locked_grant_q;
  logic [N-1:0] mask_q, mask_d, locked_next_mask;
  logic [N-1:0] masked_request, masked_at_or_above, request_at_or_above;
  logic [2*N-1:0] both_request, both_at_or_above, both_first;
  logic masked_any;

  // Bit i is set when any bit at or below i is set, in log2(N) levels
  function automatic logic [N-1:0] fill_up(logic [N-1:0] vector);
    logic [N-1:0] filled;
    filled = vector;
    for (int distance = 1; distance < N; distance = distance * 2) begin
      filled = filled | (filled << distance);
    end
    return filled;
  endfunction

  function automatic logic [2*N-1:0] fill_up_both(logic [2*N-1:0] vector);
    logic [2*N-1:0] filled;
    filled = vector;
    for (int distance = 1; distance < 2 * N; distance = distance * 2) begin
      filled = filled | (filled << distance);
    end
    return filled;
  endfunction

  // Round robin over the live requests
  assign masked_request = request_i & mask_q;
  assign masked_at_or_above = fill_up(masked_request);
  assign request_at_or_above = fill_up(request_i);
  assign masked_any = masked_at_or_above[N-1];
  assign rr_valid = (request_i != '0);
  assign rr_next_mask = masked_any ? (masked_at_or_above << 1) : (request_at_or_above << 1);

  // The grant is the lowest request of the masked requests placed below all
  // requests, so no wide select waits for the masked requests' OR
  assign both_request = {request_i, masked_request};
  assign both_at_or_above = fill_up_both(both_request);
  assign both_first = both_request & ~(both_at_or_above << 1);
  assign rr_grant = both_first[N-1:0] | both_first[2*N-1:N];

  // A stalled grant goes out from its flops while its requester still asks,
  // and the round robin's pick is only the other leg of the last select
  assign held_grant = request_i & locked_grant_q;
  assign held_asks = held_grant != '0;

  assign priority_grant = N'(1) << priority_index_i;
  assign use_priority = !locked_q && priority_valid_i;
  assign rr_wins = !use_priority && !(locked_q && locked_priority_q);

  assign grant = locked_q ? held_grant : (use_priority ? priority_grant : rr_grant);
  assign valid_o = locked_q ? held_asks : (use_priority || rr_valid);
  assign accept_o = ready_i ? grant : '0;

  assign pick_o = locked_q ? locked_grant_q : rr_grant;

  always_comb begin
    index_o = '0;
    for (int i = 0; i < N; i++) begin
      index_o = index_o | (pick_o[i] ? IDX_W'(i) : '0);
    end
  end

  // The pointer moves past a round robin grant that the port takes, also
  // when it was held, and stays put on a priority grant and on a held grant
  // whose requester withdrew. The mask past a held grant comes from its own
  // flops, and the port's ready, which comes late, makes the last choice.
  assign locked_next_mask = fill_up(locked_grant_q) << 1;

  always_comb begin
    mask_d = mask_q;
    if (ready_i && rr_wins && valid_o) begin
      mask_d = locked_q ? locked_next_mask : rr_next_mask;
    end
  end

  // Pointer and stalled grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
      locked_q <= 1'b0;
      locked_priority_q <= 1'b0;
      locked_grant_q <= '0;
    end else begin
      mask_q <= mask_d;
      locked_q <= valid_o && !ready_i;
      locked_priority_q <= !rr_wins;
      locked_grant_q <= grant;
    end
  end

  // A held grant goes out exactly while its requester still asks, and no
  // grant ever goes to a requester that does not ask
  `SPH_ASSERT(locked_request_held_a, locked_q |-> valid_o == ((request_i & locked_grant_q) != '0),
              clk_i, rst_ni)
  `SPH_ASSERT(locked_grant_kept_a, (locked_q && valid_o) |-> grant == locked_grant_q, clk_i, rst_ni)
  `SPH_ASSERT(
      grant_requested_a,
      (grant & ~(use_priority ? priority_grant : request_i)) == '0 && valid_o == (grant != '0),
      clk_i, rst_ni)
  `SPH_ASSERT(index_names_grant_a, (valid_o && !use_priority) |-> grant == (N'(1) << index_o),
              clk_i, rst_ni)
  `SPH_ASSERT(pick_names_index_a, pick_o == ((rr_valid || locked_q) ? N'(1) << index_o : '0),
              clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(grant_onehot_a, grant, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Fairness. While a requester stays asserted, every other requester is served
  // at most once by the round robin, so it waits at most N-1 of its grants.
  // Priority grants are not counted, and the engine raises one per decision.
  logic [N-1:0] served_q  [N];
  logic [N-1:0] rr_accept;

  assign rr_accept = (rr_wins && ready_i) ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < N; i++) begin
        served_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!request_i[i] || accept_o[i]) begin
          served_q[i] <= '0;
        end else begin
          served_q[i] <= served_q[i] | rr_accept;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    `SPH_ASSERT(fair_a, !(request_i[i] && (rr_accept & served_q[i]) != '0), clk_i, rst_ni)
  end

  // Order. The round robin picks as a pointer moved only by its own accepted
  // grants would, so a priority grant never makes it pass a waiting requester.
  logic [N-1:0] order_mask_q;
  logic [N-1:0] order_pick;
  logic [N-1:0] order_request;

  assign order_request = locked_q ? locked_grant_q : request_i;

  always_comb begin
    order_pick = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (order_request[i]) begin
        order_pick = N'(1) << i;
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (order_request[i] && order_mask_q[i]) begin
        order_pick = N'(1) << i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_mask_q <= '1;
    end else if (rr_accept != '0) begin
      order_mask_q <= ~((rr_accept << 1) - 1'b1);
    end
  end

  `SPH_ASSERT(order_a, locked_q || rr_grant == order_pick, clk_i, rst_ni)
`endif

endmodule
