// The home id that a tracker's requester acknowledges: a done-ack entry named by
// the first message that carries a name as it starts on its link, or the tracker
module sph_tracker_name
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter int unsigned ID = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    // I/O accesses get no done-ack, so they never name one
    input logic no_ack_i,

    // A message that will carry the name was taken by its port, and the
    // cycle it starts on its link, with the entry if one was free
    input logic      comp_accept_i,
    input logic      job_accept_i,
    input logic      job_forward_i,
    input logic      name_send_i,
    input logic      bind_valid_i,
    input done_ack_t bind_entry_i,

    input logic done_ack_i,

    output logic      named_o,
    output logic      entry_valid_o,
    output done_ack_t entry_o,
    output hid_t      ack_hid_o,
    output logic      self_ack_owed_o,
    output logic      done_ack_now_o,
    output logic      done_ack_seen_o
);

  `include "sph_assert.svh"

  logic due_q, due_d;
  logic ack_named_q, ack_named_d;
  logic entry_valid_q, entry_valid_d;
  done_ack_t entry_q, entry_d;
  logic done_ack_seen_q, done_ack_seen_d;
  logic self_named;

  assign self_named = ack_named_q && !entry_valid_q;

  // Until the message has started we do not know which name it carries, so
  // the tracker waits as if it owed its own done-ack. This keeps the snoop
  // filter write and the hand-off behind the start of every kind of completion.
  assign self_ack_owed_o = self_named || (due_q && !ack_named_q);
  assign done_ack_now_o = done_ack_i && self_named && !done_ack_seen_q;

  always_comb begin
    due_d = due_q || (!no_ack_i && (comp_accept_i || (job_accept_i && job_forward_i)));
    ack_named_d = ack_named_q || name_send_i;
    entry_valid_d = entry_valid_q || bind_valid_i;
    entry_d = bind_valid_i ? bind_entry_i : entry_q;
    done_ack_seen_d = done_ack_seen_q || done_ack_now_o;
    if (clear_i) begin
      due_d = 1'b0;
      ack_named_d = 1'b0;
      entry_valid_d = 1'b0;
      done_ack_seen_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
      ack_named_q <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_q <= '0;
      done_ack_seen_q <= 1'b0;
    end else begin
      due_q <= due_d;
      ack_named_q <= ack_named_d;
      entry_valid_q <= entry_valid_d;
      entry_q <= entry_d;
      done_ack_seen_q <= done_ack_seen_d;
    end
  end

  assign named_o = ack_named_q || no_ack_i;
  assign entry_valid_o = entry_valid_q;
  assign entry_o = entry_q;
  assign ack_hid_o = entry_valid_q ? hid_t'(DONE_ACK_HID_BASE + int'(entry_q)) : hid_t'(ID);
  assign done_ack_seen_o = done_ack_seen_q;

  `SPH_ASSERT(bind_with_name_a, bind_valid_i |-> name_send_i, clk_i, rst_ni)
  `SPH_ASSERT(name_once_a, name_send_i |-> (due_q && !ack_named_q && !no_ack_i), clk_i, rst_ni)
  `SPH_ASSERT(no_name_without_ack_a, no_ack_i |-> !ack_named_q, clk_i, rst_ni)

endmodule
