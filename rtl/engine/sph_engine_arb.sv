// One-hot round robin over trackers for one engine port, with a priority requester and a
// grant held while the port stalls, during which the round robin is bypassed and keeps its mask.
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
    output logic [    N-1:0] accept_o
);

  `include "sph_assert.svh"

  logic [N-1:0] grant, priority_grant;
  logic [N-1:0] rr_grant, rr_next_mask;
  logic rr_valid, rr_wins, use_priority;
  logic locked_q, locked_priority_q;
  logic [N-1:0] locked_grant_q, locked_next_mask;
  logic [N-1:0] mask_q, mask_d, mask_ready;
  logic [N-1:0] masked_request, masked_at_or_above, request_at_or_above;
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

  // Round robin over the live requests. A stalled grant bypasses it at the
  // output rather than replacing its requests, so the lock flop only drives
  // the last select and the mask update rather than the whole pick.
  assign masked_request = request_i & mask_q;
  assign masked_at_or_above = fill_up(masked_request);
  assign request_at_or_above = fill_up(request_i);
  assign masked_any = masked_at_or_above[N-1];
  assign rr_valid = request_at_or_above[N-1];
  assign rr_next_mask = masked_any ? (masked_at_or_above << 1) : (request_at_or_above << 1);
  assign rr_grant = masked_any ? (masked_request & ~(masked_at_or_above << 1)) :
      (request_i & ~(request_at_or_above << 1));

  assign priority_grant = priority_valid_i ? (request_i & (N'(1) << priority_index_i)) : '0;
  assign use_priority = !locked_q && (priority_grant != '0);
  assign rr_wins = !use_priority && !(locked_q && locked_priority_q);

  assign grant = locked_q ? locked_grant_q : (use_priority ? priority_grant : rr_grant);
  assign valid_o = locked_q || use_priority || rr_valid;
  assign accept_o = ready_i ? grant : '0;

  always_comb begin
    index_o = '0;
    for (int i = 0; i < N; i++) begin
      index_o = index_o | (grant[i] ? IDX_W'(i) : '0);
    end
  end

  // Priority to the requesters above the last round robin winner. The mask
  // after a stalled grant comes from its own flops, and the port's ready,
  // which comes late, makes the last choice.
  assign locked_next_mask = fill_up(locked_grant_q) << 1;

  always_comb begin
    if (locked_q) begin
      mask_ready = locked_priority_q ? mask_q : locked_next_mask;
    end else begin
      mask_ready = (use_priority || !rr_valid) ? mask_q : rr_next_mask;
    end
    mask_d = ready_i ? mask_ready : mask_q;
  end

  // Stalled grant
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

  `SPH_ASSERT(locked_request_held_a, locked_q |-> (request_i & locked_grant_q) != '0, clk_i, rst_ni)
  `SPH_ASSERT(locked_grant_kept_a, locked_q |-> grant == locked_grant_q, clk_i, rst_ni)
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
  logic [N-1:0] rr_request;

  assign rr_request = locked_q ? locked_grant_q : request_i;

  always_comb begin
    order_pick = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (rr_request[i]) begin
        order_pick = N'(1) << i;
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (rr_request[i] && order_mask_q[i]) begin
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
