// Done-ack table. Each entry stands in for a tracker between its hand-off and
// the requester's done-ack, so the tracker can free early. A completion names
// the lowest free entry and a forward snoop the highest, and the entry is bound
// to its tracker when that message is accepted. Once both the hand-off and the
// done-ack are in, the entry gives back its way in the snoop filter and then
// releases its line at the hazard unit.
module sph_done_ack
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Names offered to a completion and a forward that still need one, and
    // the binding when the message is accepted
    input  logic       comp_want_i,
    output logic       comp_name_valid_o,
    output done_ack_t  comp_name_o,
    input  logic       comp_hold_i,
    input  logic       comp_take_i,
    input  tracker_t   comp_tracker_i,
    input  line_addr_t comp_line_i,
    input  way_t       comp_way_i,
    output logic       job_name_valid_o,
    output done_ack_t  job_name_o,
    input  logic       job_hold_i,
    input  logic       job_take_i,
    input  tracker_t   job_tracker_i,
    input  line_addr_t job_line_i,
    input  way_t       job_way_i,

    // Hand-off from the tracker and done-ack from the requester
    input logic      handoff_valid_i,
    input done_ack_t handoff_entry_i,
    input tracker_t  handoff_tracker_i,
    input logic      handoff_way_valid_i,
    input logic      ack_valid_i,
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

    // Entries bound to a message or holding a line, for occupancy counts
    output logic [NUM_DONE_ACKS-1:0] busy_o
);

  `include "sph_assert.svh"

  localparam int unsigned E = NUM_DONE_ACKS;

  // An entry is held for a stalled message in DA_HELD
  typedef enum logic [2:0] {
    DA_FREE    = 3'd0,
    DA_HELD    = 3'd1,
    DA_BOUND   = 3'd2,
    DA_HANDED  = 3'd3,
    DA_WRITE   = 3'd4,
    DA_RELEASE = 3'd5
  } da_state_e;

  da_state_e  [E-1:0] state_q;
  da_state_e  [E-1:0] state_d;
  logic       [E-1:0] acked_q;
  logic       [E-1:0] acked_d;
  tracker_t   [E-1:0] tracker_q;
  line_addr_t [E-1:0] line_q;
  way_t       [E-1:0] way_q;
  logic       [E-1:0] has_way_q;

  logic                comp_lock_q;
  logic                comp_lock_valid_q;
  done_ack_t           comp_lock_entry_q;
  logic                job_lock_q;
  logic                job_lock_valid_q;
  done_ack_t           job_lock_entry_q;
  logic                comp_name_valid;
  done_ack_t           comp_name;
  logic                job_name_valid;
  done_ack_t           job_name;

  logic       [E-1:0]  free;
  logic                free_any;
  done_ack_t           free_low;
  done_ack_t           free_high;

  logic       [E-1:0]  wr_req;
  logic       [E-1:0]  wr_accept;
  done_ack_t           wr_index;
  logic       [E-1:0]  release_req;
  logic       [E-1:0]  release_accept;
  done_ack_t           release_index;

  logic                ack_bad;
  logic                err_valid_q;
  err_event_t          err_q;

  // Free entries, lowest for the completion stage and highest for the job stage
  always_comb begin
    free_low  = '0;
    free_high = '0;
    for (int e = E - 1; e >= 0; e--) begin
      if (free[e]) begin
        free_low = done_ack_t'(e);
      end
    end
    for (int e = 0; e < E; e++) begin
      if (free[e]) begin
        free_high = done_ack_t'(e);
      end
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_free
    assign free[e] = (state_q[e] == DA_FREE);
  end

  assign free_any = (free != '0);

  // Names. A message that waits for its port keeps the name it was first
  // shown, entry or none, so its payload holds until it is accepted.
  always_comb begin
    if (comp_lock_q) begin
      comp_name_valid = comp_lock_valid_q;
      comp_name = comp_lock_entry_q;
    end else begin
      comp_name_valid = free_any;
      comp_name = free_low;
    end
    if (job_lock_q) begin
      job_name_valid = job_lock_valid_q;
      job_name = job_lock_entry_q;
    end else begin
      job_name_valid = free_any && !(comp_want_i && !comp_lock_q && free_low == free_high);
      job_name = free_high;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_lock_q <= 1'b0;
      comp_lock_valid_q <= 1'b0;
      comp_lock_entry_q <= '0;
      job_lock_q <= 1'b0;
      job_lock_valid_q <= 1'b0;
      job_lock_entry_q <= '0;
    end else begin
      comp_lock_q <= comp_hold_i;
      if (comp_hold_i && !comp_lock_q) begin
        comp_lock_valid_q <= comp_name_valid;
        comp_lock_entry_q <= comp_name;
      end
      job_lock_q <= job_hold_i;
      if (job_hold_i && !job_lock_q) begin
        job_lock_valid_q <= job_name_valid;
        job_lock_entry_q <= job_name;
      end
    end
  end

  assign comp_name_valid_o = comp_name_valid;
  assign comp_name_o = comp_name;
  assign job_name_valid_o = job_name_valid;
  assign job_name_o = job_name;

  // Done-acks. Any other answer naming an entry, or a second done-ack, is a
  // protocol error and changes nothing.
  assign ack_bad = ack_valid_i && (ack_op_i != RIN_DONE_ACK || acked_q[ack_entry_i] ||
      !(state_q[ack_entry_i] inside {DA_BOUND, DA_HANDED}));

  // Entry lifecycle
  always_comb begin
    state_d = state_q;
    acked_d = acked_q;

    if (comp_hold_i && !comp_lock_q && comp_name_valid) begin
      state_d[comp_name] = DA_HELD;
    end
    if (job_hold_i && !job_lock_q && job_name_valid) begin
      state_d[job_name] = DA_HELD;
    end
    if (comp_take_i) begin
      state_d[comp_name] = DA_BOUND;
    end
    if (job_take_i) begin
      state_d[job_name] = DA_BOUND;
    end
    if (handoff_valid_i) begin
      state_d[handoff_entry_i] = DA_HANDED;
    end
    if (ack_valid_i && !ack_bad) begin
      acked_d[ack_entry_i] = 1'b1;
    end

    for (int e = 0; e < E; e++) begin
      // A line that missed without a way (an atomic) has no way to give back
      if (state_q[e] == DA_HANDED && acked_q[e] && !has_way_q[e]) begin
        state_d[e] = DA_RELEASE;
      end
      if (wr_accept[e]) begin
        state_d[e] = DA_WRITE;
      end
      if (wr_done_i && wr_done_entry_i == done_ack_t'(e)) begin
        state_d[e] = DA_RELEASE;
      end
      if (release_accept[e]) begin
        state_d[e] = DA_FREE;
        acked_d[e] = 1'b0;
      end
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

  // Line, way and tracker, taken when the entry is named in a message
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_q <= '0;
      line_q <= '0;
      way_q <= '0;
      has_way_q <= '0;
    end else begin
      if (handoff_valid_i) begin
        has_way_q[handoff_entry_i] <= handoff_way_valid_i;
      end
      if (comp_take_i) begin
        tracker_q[comp_name] <= comp_tracker_i;
        line_q[comp_name] <= comp_line_i;
        way_q[comp_name] <= comp_way_i;
      end
      if (job_take_i) begin
        tracker_q[job_name] <= job_tracker_i;
        line_q[job_name] <= job_line_i;
        way_q[job_name] <= job_way_i;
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
      .accept_o        (wr_accept)
  );

  assign wr_entry_o = wr_index;
  assign wr_line_o = line_q[wr_index];
  assign wr_way_o = way_q[wr_index];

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
      .accept_o        (release_accept)
  );

  assign release_entry_o = release_index;

  // Errors
  logic bound;

  assign bound = !(state_q[ack_entry_i] inside {DA_FREE, DA_HELD});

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
    assign busy_o[e] = !(state_q[e] inside {DA_FREE, DA_HELD});
  end

  // Invariants
  `SPH_ASSERT(comp_take_named_a, comp_take_i |-> (comp_want_i && comp_name_valid), clk_i, rst_ni)
  `SPH_ASSERT(job_take_named_a, job_take_i |-> job_name_valid, clk_i, rst_ni)
  `SPH_ASSERT(names_differ_a,
              (comp_want_i && comp_name_valid && job_name_valid) |-> comp_name != job_name, clk_i,
              rst_ni)
  `SPH_ASSERT(comp_lock_entry_a, (comp_lock_q && comp_lock_valid_q) |-> state_q[comp_lock_entry_q] == DA_HELD,
              clk_i, rst_ni)
  `SPH_ASSERT(job_lock_entry_a, (job_lock_q && job_lock_valid_q) |-> state_q[job_lock_entry_q] == DA_HELD,
              clk_i, rst_ni)
  `SPH_ASSERT(handoff_from_binder_a,
              handoff_valid_i |-> (state_q[handoff_entry_i] == DA_BOUND &&
                                   tracker_q[handoff_entry_i] == handoff_tracker_i), clk_i, rst_ni)
  `SPH_ASSERT(write_done_owed_a, wr_done_i |-> state_q[wr_done_entry_i] == DA_WRITE, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(wr_stable_a, wr_valid_o, wr_ready_i, {wr_entry_o, wr_line_o, wr_way_o}, clk_i,
                     rst_ni)
  `SPH_ASSERT_STABLE(release_stable_a, release_valid_o, release_ready_i, release_entry_o, clk_i,
                     rst_ni)
  `SPH_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)

endmodule
