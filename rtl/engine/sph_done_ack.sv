// Done-ack table. Each entry stands in for a tracker between its hand-off and
// the requester's done-ack, so the tracker can free early. An entry is named by
// the message that the requester acknowledges, in the cycle that message starts
// on its link: a fill or atomic-old on the data link, an upgraded completion on
// the response link, or a forward on the snoop link. Once both the hand-off and
// the done-ack are in, the entry gives back its way in the snoop filter and
// then releases its line at the hazard unit.
module sph_done_ack
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Names offered to messages that start in this cycle, one per link, and
    // the binding when such a message starts, with the agent that owes the
    // done-ack
    output logic       dat_name_valid_o,
    output done_ack_t  dat_name_o,
    input  logic       dat_bind_i,
    input  tracker_t   dat_tracker_i,
    input  line_addr_t dat_line_i,
    input  agent_t     dat_agent_i,
    output logic       rsp_name_valid_o,
    output done_ack_t  rsp_name_o,
    input  logic       rsp_bind_i,
    input  tracker_t   rsp_tracker_i,
    input  line_addr_t rsp_line_i,
    input  agent_t     rsp_agent_i,
    output logic       snp_name_valid_o,
    output done_ack_t  snp_name_o,
    input  logic       snp_bind_i,
    input  tracker_t   snp_tracker_i,
    input  line_addr_t snp_line_i,
    input  agent_t     snp_agent_i,

    // Hand-off from the tracker and done-ack from the requester
    input logic      handoff_valid_i,
    input done_ack_t handoff_entry_i,
    input tracker_t  handoff_tracker_i,
    input logic      handoff_way_valid_i,
    input way_t      handoff_way_i,
    input logic      ack_valid_i,
    input logic      ack_unused_i,
    input done_ack_t ack_entry_i,
    input rin_op_e   ack_op_i,
    input agent_t    ack_agent_i,

    // Way give-back to the snoop filter
    output logic       wr_valid_o,
    input  logic       wr_ready_i,
    output done_ack_t  wr_entry_o,
    output line_addr_t wr_line_o,
    output way_t       wr_way_o,
    input  logic       wr_done_i,
    input  done_ack_t  wr_done_entry_i,

    // Line release at the hazard unit
    output logic      release_valid_o,
    input  logic      release_ready_i,
    output done_ack_t release_entry_o,

    output logic       err_valid_o,
    output err_event_t err_o,

    // Entries named in a message or holding a line, for occupancy counts
    output logic [NUM_DONE_ACKS-1:0] busy_o,

    // Line of each entry, zero while the entry is free
    output line_addr_t [NUM_DONE_ACKS-1:0] line_o
);

  `include "sph_assert.svh"

  localparam int unsigned E = NUM_DONE_ACKS;

  typedef enum logic [2:0] {
    DA_FREE    = 3'd0,
    DA_BOUND   = 3'd1,
    DA_HANDED  = 3'd2,
    DA_WRITE   = 3'd3,
    DA_RELEASE = 3'd4
  } da_state_e;

  da_state_e  [E-1:0] state_q;
  da_state_e  [E-1:0] state_d;
  logic       [E-1:0] acked_q;
  logic       [E-1:0] acked_d;
  tracker_t   [E-1:0] tracker_q;
  line_addr_t [E-1:0] line_q;
  agent_t     [E-1:0] agent_q;
  way_t       [E-1:0] way_q;
  logic       [E-1:0] has_way_q;

  // Offers for the next cycle
  typedef struct packed {
    done_ack_t low;
    done_ack_t high;
    done_ack_t middle;
    logic      any;
    logic      two;
    logic      three;
  } offers_t;

  da_state_e  [E-1:0] state_rest;
  logic       [E-1:0] free_rest;
  logic       [E-1:0] dat_offer_bit;
  offers_t            offers_kept;
  offers_t            offers_taken;
  offers_t            offers_next;
  logic               dat_offer_valid_q;
  done_ack_t          dat_offer_q;
  logic               rsp_offer_valid_q;
  done_ack_t          rsp_offer_q;
  logic               snp_offer_valid_q;
  done_ack_t          snp_offer_q;

  logic       [E-1:0] wr_req;
  logic       [E-1:0] wr_accept;
  done_ack_t          wr_index;
  logic       [E-1:0] wr_pick;
  line_addr_t         wr_line;
  way_t               wr_way;
  logic       [E-1:0] release_req;
  logic       [E-1:0] release_accept;
  done_ack_t          release_index;
  // A release names its entry by the index alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [E-1:0] release_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  logic               ack_bad;
  logic               err_valid_q;
  err_event_t         err_q;

  // Offers. Each link is offered its own entry, taken from the entries that
  // are free after this cycle: the data link the lowest, the snoop link the
  // highest and the response link the lowest of the rest. A fill thus gets the
  // last free entry. The offers are registered so that no link's start
  // waits on the search. The data link's bind comes late, and it can only
  // take its offered entry, so the search runs with and without that entry
  // and the bind picks one result.
  function automatic offers_t offers_of(logic [E-1:0] free);
    offers_t offers;
    offers = '0;
    for (int e = E - 1; e >= 0; e--) begin
      if (free[e]) begin
        offers.low = done_ack_t'(e);
      end
    end
    for (int e = 0; e < E; e++) begin
      if (free[e]) begin
        offers.high = done_ack_t'(e);
      end
    end
    for (int e = E - 1; e >= 0; e--) begin
      if (free[e] && done_ack_t'(e) != offers.low && done_ack_t'(e) != offers.high) begin
        offers.middle = done_ack_t'(e);
        offers.three  = 1'b1;
      end
    end
    offers.any = (free != '0);
    offers.two = offers.any && (offers.low != offers.high);
    return offers;
  endfunction

  for (genvar e = 0; e < E; e++) begin : g_free
    assign free_rest[e] = (state_rest[e] == DA_FREE);
    assign dat_offer_bit[e] = (dat_offer_q == done_ack_t'(e));
  end

  assign offers_kept  = offers_of(free_rest);
  assign offers_taken = offers_of(free_rest & ~dat_offer_bit);
  assign offers_next  = dat_bind_i ? offers_taken : offers_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_offer_valid_q <= 1'b0;
      dat_offer_q <= '0;
      rsp_offer_valid_q <= 1'b0;
      rsp_offer_q <= '0;
      snp_offer_valid_q <= 1'b0;
      snp_offer_q <= '0;
    end else begin
      dat_offer_valid_q <= offers_next.any;
      dat_offer_q <= offers_next.low;
      snp_offer_valid_q <= offers_next.two;
      snp_offer_q <= offers_next.high;
      rsp_offer_valid_q <= offers_next.three;
      rsp_offer_q <= offers_next.middle;
    end
  end

  assign dat_name_valid_o = dat_offer_valid_q;
  assign dat_name_o = dat_offer_q;
  assign rsp_name_valid_o = rsp_offer_valid_q;
  assign rsp_name_o = rsp_offer_q;
  assign snp_name_valid_o = snp_offer_valid_q;
  assign snp_name_o = snp_offer_q;

  // Done-acks. Any other answer naming an entry, a done-ack from an agent that
  // does not owe it, a second done-ack, or any answer naming an unused home id
  // is a protocol error and changes nothing.
  assign ack_bad = ack_valid_i && (ack_unused_i || ack_op_i != RIN_DONE_ACK ||
      ack_agent_i != agent_q[ack_entry_i] || acked_q[ack_entry_i] ||
      !(state_q[ack_entry_i] inside {DA_BOUND, DA_HANDED}));

  // Entry lifecycle. An offered entry is free and nothing but its bind
  // changes it, so the data link's bind is applied last.
  always_comb begin
    state_rest = state_q;
    acked_d = acked_q;

    if (rsp_bind_i) begin
      state_rest[rsp_offer_q] = DA_BOUND;
    end
    if (snp_bind_i) begin
      state_rest[snp_offer_q] = DA_BOUND;
    end
    if (handoff_valid_i) begin
      state_rest[handoff_entry_i] = DA_HANDED;
    end
    if (ack_valid_i && !ack_bad) begin
      acked_d[ack_entry_i] = 1'b1;
    end

    for (int e = 0; e < E; e++) begin
      // A line that missed without a way (an atomic) has no way to give back
      if (state_q[e] == DA_HANDED && acked_q[e] && !has_way_q[e]) begin
        state_rest[e] = DA_RELEASE;
      end
      if (wr_accept[e]) begin
        state_rest[e] = DA_WRITE;
      end
      if (wr_done_i && wr_done_entry_i == done_ack_t'(e)) begin
        state_rest[e] = DA_RELEASE;
      end
      if (release_accept[e]) begin
        state_rest[e] = DA_FREE;
        acked_d[e] = 1'b0;
      end
    end

    state_d = state_rest;
    if (dat_bind_i) begin
      state_d[dat_offer_q] = DA_BOUND;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {E{DA_FREE}};
      acked_q <= '0;
    end else begin
      state_q <= state_d;
      acked_q <= acked_d;
    end
  end

  // Line, tracker and owing agent, taken when the entry is named, and the way
  // at the hand-off
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_q <= '0;
      line_q <= '0;
      agent_q <= '0;
      way_q <= '0;
      has_way_q <= '0;
    end else begin
      if (handoff_valid_i) begin
        has_way_q[handoff_entry_i] <= handoff_way_valid_i;
        way_q[handoff_entry_i] <= handoff_way_i;
      end
      if (dat_bind_i) begin
        tracker_q[dat_offer_q] <= dat_tracker_i;
        line_q[dat_offer_q] <= dat_line_i;
        agent_q[dat_offer_q] <= dat_agent_i;
      end
      if (rsp_bind_i) begin
        tracker_q[rsp_offer_q] <= rsp_tracker_i;
        line_q[rsp_offer_q] <= rsp_line_i;
        agent_q[rsp_offer_q] <= rsp_agent_i;
      end
      if (snp_bind_i) begin
        tracker_q[snp_offer_q] <= snp_tracker_i;
        line_q[snp_offer_q] <= snp_line_i;
        agent_q[snp_offer_q] <= snp_agent_i;
      end
    end
  end

  // Way give-back once both the hand-off and the done-ack are in
  for (genvar e = 0; e < E; e++) begin : g_request
    assign wr_req[e] = (state_q[e] == DA_HANDED) && acked_q[e] && has_way_q[e];
    assign release_req[e] = (state_q[e] == DA_RELEASE);
  end

  sph_engine_arb #(
      .N(E)
  ) u_wr_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (wr_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (wr_ready_i),
      .valid_o         (wr_valid_o),
      .index_o         (wr_index),
      .pick_o          (wr_pick),
      .accept_o        (wr_accept)
  );

  always_comb begin
    wr_line = '0;
    wr_way  = '0;
    for (int e = 0; e < E; e++) begin
      wr_line = wr_line | (wr_pick[e] ? line_q[e] : '0);
      wr_way  = wr_way | (wr_pick[e] ? way_q[e] : '0);
    end
  end

  assign wr_entry_o = wr_index;
  assign wr_line_o  = wr_line;
  assign wr_way_o   = wr_way;

  // Line release after the give-back has entered its bank queue
  sph_engine_arb #(
      .N(E)
  ) u_release_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (release_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (release_ready_i),
      .valid_o         (release_valid_o),
      .index_o         (release_index),
      .pick_o          (release_pick),
      .accept_o        (release_accept)
  );

  assign release_entry_o = release_index;

  // Errors
  logic bound;

  assign bound = !ack_unused_i && (state_q[ack_entry_i] != DA_FREE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= ack_bad;
      // An entry that is not bound has no line
      if (ack_bad) begin
        err_q <= '{
            class_: ERR_PROTOCOL,
            set: bound ? line_index(line_q[ack_entry_i]) : '0,
            way: '0,
            line: bound ? line_q[ack_entry_i] : '0,
            agent: ack_agent_i
        };
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  for (genvar e = 0; e < E; e++) begin : g_busy
    assign busy_o[e] = (state_q[e] != DA_FREE);
    assign line_o[e] = busy_o[e] ? line_q[e] : '0;
  end

  // Invariants
  `SPH_ASSERT(dat_bind_offered_a, dat_bind_i |-> dat_offer_valid_q, clk_i, rst_ni)
  `SPH_ASSERT(rsp_bind_offered_a, rsp_bind_i |-> rsp_offer_valid_q, clk_i, rst_ni)
  `SPH_ASSERT(snp_bind_offered_a, snp_bind_i |-> snp_offer_valid_q, clk_i, rst_ni)
  `SPH_ASSERT(dat_offer_free_a, dat_offer_valid_q |-> state_q[dat_offer_q] == DA_FREE, clk_i,
              rst_ni)
  `SPH_ASSERT(rsp_offer_free_a, rsp_offer_valid_q |-> state_q[rsp_offer_q] == DA_FREE, clk_i,
              rst_ni)
  `SPH_ASSERT(snp_offer_free_a, snp_offer_valid_q |-> state_q[snp_offer_q] == DA_FREE, clk_i,
              rst_ni)
  // verilog_format: off
  `SPH_ASSERT(offers_differ_a,
              !((dat_offer_valid_q && snp_offer_valid_q && dat_offer_q == snp_offer_q) ||
                (dat_offer_valid_q && rsp_offer_valid_q && dat_offer_q == rsp_offer_q) ||
                (rsp_offer_valid_q && snp_offer_valid_q && rsp_offer_q == snp_offer_q)), clk_i,
              rst_ni)
  `SPH_ASSERT(handoff_from_binder_a,
              handoff_valid_i |-> (state_q[handoff_entry_i] == DA_BOUND &&
                                   tracker_q[handoff_entry_i] == handoff_tracker_i), clk_i, rst_ni)
  // verilog_format: on
  `SPH_ASSERT(dat_bind_last_a, dat_bind_i |-> state_rest[dat_offer_q] == DA_FREE, clk_i, rst_ni)
  `SPH_ASSERT(write_done_owed_a, wr_done_i |-> state_q[wr_done_entry_i] == DA_WRITE, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(wr_stable_a, wr_valid_o, wr_ready_i, {wr_entry_o, wr_line_o, wr_way_o}, clk_i,
                     rst_ni)
  `SPH_ASSERT_STABLE(release_stable_a, release_valid_o, release_ready_i, release_entry_o, clk_i,
                     rst_ni)
  `SPH_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)

endmodule
