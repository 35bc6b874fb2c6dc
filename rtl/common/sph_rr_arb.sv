// Round-robin arbiter; the grant moves past the last winner when update_i is set
module sph_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [N-1:0]     request_i,
    input  logic             update_i,
    output logic [N-1:0]     grant_o,
    output logic [IDX_W-1:0] grant_index_o,
    output logic             grant_valid_o
);

  `include "sph_assert.svh"

  logic [N-1:0] mask_q, mask_d;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // Lowest set bit of the masked requests, else of all requests
  assign masked_request = request_i & mask_q;
  assign masked_grant = masked_request & (~masked_request + 1'b1);
  assign plain_grant = request_i & (~request_i + 1'b1);
  assign grant_o = (masked_request != '0) ? masked_grant : plain_grant;
  assign grant_valid_o = (request_i != '0);

  always_comb begin
    grant_index_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_index_o = IDX_W'(i);
      end
    end
  end

  // Priority to the requesters above the winner
  always_comb begin
    mask_d = mask_q;
    if (update_i && grant_valid_o) begin
      mask_d = ~((grant_o << 1) - 1'b1);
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

endmodule
