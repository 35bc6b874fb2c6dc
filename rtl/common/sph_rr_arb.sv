// Round-robin arbiter, whose grant moves past the last winner when update_i is set
module sph_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] request_i,
    input  logic             update_i,
    output logic [    N-1:0] grant_o,
    output logic [IDX_W-1:0] grant_index_o,
    output logic             grant_valid_o
);

  `include "sph_assert.svh"

  logic [N-1:0] mask_q, mask_d;
  logic [  N-1:0] masked_request;
  logic [  N-1:0] masked_at_or_above;
  logic [  N-1:0] request_at_or_above;
  logic [  N-1:0] masked_above;
  logic [  N-1:0] request_above;
  logic           masked_any;
  logic [2*N-1:0] both_request;
  logic [2*N-1:0] both_at_or_above;
  logic [2*N-1:0] both_first;

  // Bit i is set when any request at or below i is set. Doubling shifts keep
  // this at log2(N) levels, where x & (~x + 1) becomes a carry chain.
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

  // Lowest set bit of the masked requests, else of all requests
  assign masked_request = request_i & mask_q;
  assign masked_at_or_above = fill_up(masked_request);
  assign request_at_or_above = fill_up(request_i);
  assign masked_above = masked_at_or_above << 1;
  assign request_above = request_at_or_above << 1;
  assign masked_any = masked_at_or_above[N-1];

  // The masked requests are placed below all requests, so the grant is the
  // lowest bit of the pair and no wide select waits for the masked OR
  assign both_request = {request_i, masked_request};
  assign both_at_or_above = fill_up_both(both_request);
  assign both_first = both_request & ~(both_at_or_above << 1);
  assign grant_o = both_first[N-1:0] | both_first[2*N-1:N];
  assign grant_valid_o = (request_i != '0);

  always_comb begin
    grant_index_o = '0;
    for (int i = 0; i < N; i++) begin
      grant_index_o = grant_index_o | (grant_o[i] ? IDX_W'(i) : '0);
    end
  end

  // Priority to the requesters above the winner
  always_comb begin
    mask_d = mask_q;
    if (update_i && grant_valid_o) begin
      mask_d = masked_any ? masked_above : request_above;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  `SPH_ASSERT_ONEHOT0(grant_onehot_a, grant_o, clk_i, rst_ni)
  `SPH_ASSERT(grant_when_request_a, grant_valid_o == (grant_o != '0), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Fairness. While a requester stays asserted, every other requester wins at
  // most once, so it waits at most N-1 grants.
  logic [N-1:0] served_q[N];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < N; i++) begin
        served_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!request_i[i] || (update_i && grant_o[i])) begin
          served_q[i] <= '0;
        end else if (update_i) begin
          served_q[i] <= served_q[i] | grant_o;
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    `SPH_ASSERT(fair_a, !(request_i[i] && update_i && (grant_o & served_q[i]) != '0), clk_i, rst_ni)
  end
`endif

endmodule
