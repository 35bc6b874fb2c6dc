// Round-robin choice among slots for one valid/ready port, held until accepted
module sph_bi_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] request_i,
    input  logic             ready_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] index_o,
    output logic [    N-1:0] take_o
);

  `include "sph_assert.svh"

  logic [N-1:0] arb_grant;
  logic [IDX_W-1:0] arb_index;
  logic arb_valid;
  logic [N-1:0] grant;

  logic locked_q, locked_d;
  logic [N-1:0] locked_grant_q;
  logic [IDX_W-1:0] locked_index_q;

  sph_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .update_i     (valid_o && ready_i),
      .grant_o      (arb_grant),
      .grant_index_o(arb_index),
      .grant_valid_o(arb_valid)
  );

  // A refused winner keeps the port, so the payload cannot change under it
  assign grant = locked_q ? locked_grant_q : arb_grant;
  assign index_o = locked_q ? locked_index_q : arb_index;
  assign valid_o = locked_q || arb_valid;
  assign take_o = ready_i ? grant : '0;
  assign locked_d = valid_o && !ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      locked_grant_q <= '0;
      locked_index_q <= '0;
    end else begin
      locked_q <= locked_d;
      locked_grant_q <= grant;
      locked_index_q <= index_o;
    end
  end

  `SPH_ASSERT_ONEHOT0(take_onehot_a, take_o, clk_i, rst_ni)
  `SPH_ASSERT(locked_still_asks_a, locked_q |-> request_i[locked_index_q], clk_i, rst_ni)

endmodule
