// Round robin over trackers for one engine port, with a priority requester and
// a grant that holds while the port is stalled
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

  logic [    N-1:0] grant;
  // Only the index form of the round-robin grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    N-1:0] rr_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IDX_W-1:0] rr_index;
  logic             rr_valid;
  logic             rr_wins;
  logic             use_priority;
  logic             locked_q;
  logic [IDX_W-1:0] locked_index_q;

  assign use_priority = priority_valid_i && request_i[priority_index_i];
  assign rr_wins = !locked_q && !use_priority;

  sph_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .update_i     (rr_wins && ready_i),
      .grant_o      (rr_grant),
      .grant_index_o(rr_index),
      .grant_valid_o(rr_valid)
  );

  always_comb begin
    if (locked_q) begin
      index_o = locked_index_q;
    end else if (use_priority) begin
      index_o = priority_index_i;
    end else begin
      index_o = rr_index;
    end
  end

  assign valid_o = locked_q || use_priority || rr_valid;
  assign grant = valid_o ? (N'(1) << index_o) : '0;
  assign accept_o = ready_i ? grant : '0;

  // A stalled grant stays with its requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      locked_index_q <= '0;
    end else begin
      locked_q <= valid_o && !ready_i;
      locked_index_q <= index_o;
    end
  end

  `SPH_ASSERT(locked_request_held_a, locked_q |-> request_i[locked_index_q], clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(grant_onehot_a, grant, clk_i, rst_ni)

endmodule
