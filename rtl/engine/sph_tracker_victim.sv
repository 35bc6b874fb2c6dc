// The back-invalidation slot of a held miss: whether the slot claimed the
// victim's line or refused, and whether the victim read has ended. An outcome
// that arrives before the tracker waits for it is kept until it does.
module sph_tracker_victim (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic load_i,
    input logic victim_i,
    input logic waiting_i,

    input logic go_i,
    input logic refused_i,
    input logic done_i,

    output logic go_o,
    output logic refused_o,
    output logic held_o,
    output logic clear_o
);

  `include "sph_assert.svh"

  logic victim_q, victim_d;
  logic victim_done_q, victim_done_d;
  logic go_seen_q, go_seen_d;
  logic refused_seen_q, refused_seen_d;

  assign go_o = waiting_i && (go_i || go_seen_q);
  assign refused_o = waiting_i && !go_o && (refused_i || refused_seen_q);

  always_comb begin
    victim_d = load_i ? victim_i : victim_q;
    victim_done_d = victim_done_q || done_i;
    go_seen_d = go_seen_q || go_i;
    refused_seen_d = refused_seen_q || refused_i;

    // A refusal gives the way back, and the miss looks up again later
    if (go_o) begin
      go_seen_d = 1'b0;
    end else if (refused_o) begin
      refused_seen_d = 1'b0;
      victim_d = 1'b0;
      victim_done_d = 1'b0;
    end

    if (clear_i) begin
      victim_d = 1'b0;
      victim_done_d = 1'b0;
      go_seen_d = 1'b0;
      refused_seen_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= 1'b0;
      victim_done_q <= 1'b0;
      go_seen_q <= 1'b0;
      refused_seen_q <= 1'b0;
    end else begin
      victim_q <= victim_d;
      victim_done_q <= victim_done_d;
      go_seen_q <= go_seen_d;
      refused_seen_q <= refused_seen_d;
    end
  end

  assign held_o  = victim_q;
  assign clear_o = !victim_q || victim_done_q;

  `SPH_ASSERT(one_outcome_a, !(go_i && refused_i), clk_i, rst_ni)

endmodule
