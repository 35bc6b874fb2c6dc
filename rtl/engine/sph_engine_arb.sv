// One-hot round robin over trackers for one engine port, with a priority requester and a
// grant held while the port stalls. The round robin is sph_rr_arb, which sees only the held
// request while a grant is held, so a held requester that stops asking is granted nothing.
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
  logic [N-1:0] rr_request, rr_grant;
  logic rr_valid, rr_wins, rr_update, use_priority;
  logic locked_q, locked_priority_q;
  logic [N-1:0] locked_grant_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IDX_W-1:0] rr_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Round robin. A stalled grant is the only request it sees while the grant
  // is held, so that its pointer then moves past exactly the served tracker.
  // The held grant goes out through it, so a requester that withdraws in a
  // held cycle leaves the port without a grant and the hold ends.
  assign rr_request = request_i & (locked_q ? locked_grant_q : '1);

  sph_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (rr_request),
      .update_i     (rr_update),
      .grant_o      (rr_grant),
      .grant_index_o(rr_index),
      .grant_valid_o(rr_valid)
  );

  assign priority_grant = priority_valid_i ? (request_i & (N'(1) << priority_index_i)) : '0;
  assign use_priority = !locked_q && (priority_grant != '0);
  assign rr_wins = !use_priority && !(locked_q && locked_priority_q);

  assign grant = use_priority ? priority_grant : rr_grant;
  assign valid_o = use_priority || rr_valid;
  assign accept_o = ready_i ? grant : '0;

  always_comb begin
    index_o = '0;
    for (int i = 0; i < N; i++) begin
      index_o = index_o | (grant[i] ? IDX_W'(i) : '0);
    end
  end

  // The pointer moves on a round robin grant that the port takes, also when
  // it was held, and stays put on a priority grant
  assign rr_update = ready_i && rr_wins;

  // Stalled grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      locked_priority_q <= 1'b0;
      locked_grant_q <= '0;
    end else begin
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
  `SPH_ASSERT(grant_requested_a, (grant & ~request_i) == '0 && valid_o == (grant != '0), clk_i,
              rst_ni)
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
