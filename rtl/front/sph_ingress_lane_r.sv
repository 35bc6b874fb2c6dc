// Request lane. In cycle 1 one operation takes the lane: a woken waiter, then
// the park head or the I/O bridge in turn, then the request link head while
// nothing is parked. Alongside, a link head that does not go straight on is
// parked or, with no park entry for it, refused. In cycle 2 the tracker is
// allocated, and a request on an idle line or a woken waiter issues its lookup
// and, for reads, its speculative memory read.
module sph_ingress_lane_r
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter int unsigned RETRY_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic spec_enable_i,
    input logic lane_ready_i,

    // A claim of the hazard unit's R port has priority this cycle
    input logic stall_i,

    // Request link head, drops excluded
    input  logic      head_valid_i,
    input  req_flit_t head_i,
    output logic      head_pop_o,

    // A request that would log an error waits while this is high
    input logic err_hold_i,

    // I/O bridge
    input  logic     io_valid_i,
    output logic     io_ready_o,
    input  trk_req_t io_i,

    // Woken waiters from the hazard unit
    input logic wake_valid_i,
    input hid_t wake_hid_i,

    // Tracker pick
    input  logic     new_avail_i,
    input  tracker_t new_tracker_i,
    output logic     take_new_o,

    // Park
    output logic      park_push_o,
    output park_req_t park_push_req_o,
    input  logic      park_valid_i,
    input  park_req_t park_head_i,
    output logic      park_pop_o,
    input  logic      park_room_i,

    // Kept entries of resend grants
    input  agent_vec_t held_i,
    output logic       kept_use_valid_o,
    output agent_t     kept_use_agent_o,

    // Hazard unit R port
    output logic       hz_search_valid_o,
    output line_addr_t hz_search_line_o,
    input  logic       hz_busy_i,
    output logic       hz_insert_valid_o,
    output hid_t       hz_insert_hid_o,

    // Protocol engine
    output logic         alloc_valid_o,
    output tracker_t     alloc_tracker_o,
    output trk_req_t     alloc_req_o,
    output atomic_args_t alloc_args_o,
    output logic         alloc_active_o,
    output logic         spec_issued_valid_o,
    output tracker_t     spec_issued_tracker_o,

    // Snoop filter and memory master
    output logic       lane_lk_valid_o,
    output sf_lookup_t lane_lk_o,
    output logic       spec_valid_o,
    output mem_rd_t    spec_o,
    input  logic       spec_ready_i,

    // Retry flits
    output logic          retry_valid_o,
    output rsp_out_flit_t retry_o,
    input  logic          retry_pop_i,

    output logic       err_valid_o,
    output err_event_t err_o
);

  `include "sph_assert.svh"

  localparam int unsigned RETRY_COUNT_W = $clog2(RETRY_DEPTH + 1);
  localparam int unsigned WAKE_COUNT_W = $clog2(NUM_TRACKERS + 1);

  typedef struct packed {
    home_op_e   op;
    line_addr_t line;
    logic       io_full;
    logic       stash;
  } wait_rec_t;

  function automatic logic legal_request(req_op_e op);
    return op inside {REQ_FETCH_SHARED, REQ_FETCH_OWNED, REQ_UPGRADE, REQ_ATOMIC};
  endfunction

  function automatic home_op_e home_op(req_op_e op);
    home_op_e result;
    unique case (op)
      REQ_FETCH_OWNED: result = HOP_FETCH_OWNED;
      REQ_UPGRADE:     result = HOP_UPGRADE;
      REQ_ATOMIC:      result = HOP_ATOMIC;
      default:         result = HOP_FETCH_SHARED;
    endcase
    return result;
  endfunction

  // The resend flag has been dealt with by the time the request is copied
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trk_req_t link_request(req_flit_t flit);
    trk_req_t req;
    req.op = home_op(flit.op);
    req.agent = flit.src;
    req.txn = flit.txn;
    req.line = flit.line;
    req.io_full = 1'b0;
    req.stash = 1'b0;
    req.stash_target = '0;
    return req;
  endfunction

  function automatic atomic_args_t link_args(req_flit_t flit);
    atomic_args_t args;
    args.op = flit.atomic_op;
    args.wide = flit.atomic_wide;
    args.word = flit.atomic_word;
    args.operand = flit.operand;
    args.compare = flit.compare;
    return args;
  endfunction

  function automatic park_req_t park_entry(req_flit_t flit);
    park_req_t entry;
    home_op_e  op;
    op = home_op(flit.op);
    entry.op = op[PARK_OP_W-1:0];
    entry.agent = flit.src;
    entry.txn = flit.txn;
    entry.line = flit.line;
    entry.args = link_args(flit);
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The atomic arguments go their own way
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trk_req_t park_request(park_req_t entry);
    trk_req_t req;
    req.op = home_op_e'({1'b0, entry.op});
    req.agent = entry.agent;
    req.txn = entry.txn;
    req.line = entry.line;
    req.io_full = 1'b0;
    req.stash = 1'b0;
    req.stash_target = '0;
    return req;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Woken waiters and the requests they carry. The tracker already holds its
  // request, so the record keeps only what the lookup and speculative read use.
  logic wake_head_valid_q, wake_head_valid_d;
  tracker_t wake_head_q, wake_head_d;
  logic wake_head_free;
  logic [NUM_TRACKERS-1:0] wake_read_q;
  logic [NUM_TRACKERS-1:0] wake_write_q;
  logic [WAKE_COUNT_W-1:0] wake_queued_q, wake_queued_d;
  logic wake_push;
  logic wake_pop;
  tracker_t wake_next;
  tracker_t wake_queue_q[NUM_TRACKERS];
  wait_rec_t wait_rec_q[NUM_TRACKERS];

  // Cycle 1 decision
  logic take_wake;
  logic search_ready;
  logic tracker_ready;
  logic io_first;
  logic io_turn_q;
  logic take_io;
  logic take_park;
  logic link_straight;
  logic link_go;
  logic link_error;
  logic link_bad;
  logic link_drop;
  logic link_kept;
  logic link_resend_error;
  logic link_take;
  logic link_park;
  logic link_retry;
  logic retry_room;
  logic take_alloc;
  trk_req_t take_req;
  atomic_args_t take_args;
  trk_req_t woken_req;

  // Cycle 2 state
  logic s2_alloc_q;
  logic s2_wake_q;
  tracker_t s2_tracker_q;
  trk_req_t s2_req_q;
  atomic_args_t s2_args_q;
  logic s2_lookup;
  logic s2_stash;
  logic s2_spec_candidate;

  rsp_out_flit_t retry_push;
  logic retry_full;
  logic retry_empty;
  // The full flag alone gates refusals
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RETRY_COUNT_W-1:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic err_valid_d;
  err_event_t err_d;

  // Arbitration. A stall only holds back operations that search the hazard
  // unit, since a woken waiter already holds its entry.
  assign search_ready = lane_ready_i && !stall_i;
  assign take_wake = wake_head_valid_q && lane_ready_i;
  assign tracker_ready = !wake_head_valid_q && new_avail_i && search_ready;

  // Park head and bridge take turns, a take passing the turn to the other
  assign io_first = io_valid_i && (!park_valid_i || io_turn_q);
  assign take_io = tracker_ready && io_first;
  assign take_park = tracker_ready && park_valid_i && !io_first;
  assign link_straight = tracker_ready && !io_valid_i && !park_valid_i;

  // Link head admission. A resend with a grant held spends its kept entry,
  // parked or straight on, and is never refused. A resend without one is
  // logged and handled as a new request. A resend with an unused op code is
  // dropped but still frees its kept entry, or each one would lose an entry
  // until reset.
  assign link_bad = !legal_request(head_i.op);
  assign link_drop = head_valid_i && link_bad && !err_hold_i;
  assign link_kept = head_i.resend && held_i[head_i.src];
  assign link_resend_error = head_i.resend && !held_i[head_i.src];
  assign link_error = link_bad || link_resend_error;
  assign link_go = head_valid_i && !link_bad && !(link_error && err_hold_i);
  assign retry_room = !retry_full;

  assign link_take = link_go && link_straight;
  assign link_park = link_go && !link_straight && (link_kept || park_room_i);
  assign link_retry = link_go && !link_straight && !link_kept && !park_room_i && retry_room;

  assign head_pop_o = link_drop || link_take || link_park || link_retry;
  assign io_ready_o = take_io;

  assign kept_use_valid_o = link_kept && (link_take || link_park || link_drop);
  assign kept_use_agent_o = head_i.src;

  assign park_push_o = link_park;
  assign park_push_req_o = park_entry(head_i);
  assign park_pop_o = take_park;

  // Request for the tracker
  assign take_new_o = take_io || take_park || link_take;
  assign take_alloc = take_new_o;

  always_comb begin
    if (take_io) begin
      take_req  = io_i;
      take_args = '0;
    end else if (take_park) begin
      take_req  = park_request(park_head_i);
      take_args = park_head_i.args;
    end else begin
      take_req  = link_request(head_i);
      take_args = link_args(head_i);
    end
  end

  always_comb begin
    woken_req = '0;
    woken_req.op = wait_rec_q[wake_head_q].op;
    woken_req.line = wait_rec_q[wake_head_q].line;
    woken_req.io_full = wait_rec_q[wake_head_q].io_full;
    woken_req.stash = wait_rec_q[wake_head_q].stash;
  end

  assign hz_search_valid_o = take_alloc;
  assign hz_search_line_o = take_req.line;

  // Wake head and queue. Wakes that find the head busy queue behind it in
  // arrival order, in a ring with one-hot pointers, so the next head is an
  // AND-OR select from flops. A round robin pick over the waiting trackers put
  // a 64-way arbiter and its encoder in front of the head. A wake that finds
  // nothing queued goes straight to the head and costs no cycle.
  assign wake_head_free = !wake_head_valid_q || take_wake;
  assign wake_pop = wake_head_free && (wake_queued_q != '0);
  assign wake_push = wake_valid_i && !(wake_head_free && (wake_queued_q == '0));

  always_comb begin
    wake_next = '0;
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      wake_next = wake_next | (wake_read_q[i] ? wake_queue_q[i] : '0);
    end
  end

  always_comb begin
    wake_queued_d = wake_queued_q;
    unique case ({
      wake_push, wake_pop
    })
      2'b10:   wake_queued_d = wake_queued_q + 1'b1;
      2'b01:   wake_queued_d = wake_queued_q - 1'b1;
      default: wake_queued_d = wake_queued_q;
    endcase
  end

  always_comb begin
    wake_head_valid_d = wake_head_valid_q && !take_wake;
    wake_head_d = wake_head_q;
    if (wake_pop) begin
      wake_head_valid_d = 1'b1;
      wake_head_d = wake_next;
    end else if (wake_head_free && wake_valid_i) begin
      wake_head_valid_d = 1'b1;
      wake_head_d = tracker_t'(wake_hid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_read_q   <= NUM_TRACKERS'(1);
      wake_write_q  <= NUM_TRACKERS'(1);
      wake_queued_q <= '0;
    end else begin
      if (wake_pop) begin
        wake_read_q <= {wake_read_q[NUM_TRACKERS-2:0], wake_read_q[NUM_TRACKERS-1]};
      end
      if (wake_push) begin
        wake_write_q <= {wake_write_q[NUM_TRACKERS-2:0], wake_write_q[NUM_TRACKERS-1]};
      end
      wake_queued_q <= wake_queued_d;
    end
  end

  // Queue storage is not reset, only queued entries are read
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_TRACKERS; i++) begin
      if (wake_push && wake_write_q[i]) begin
        wake_queue_q[i] <= tracker_t'(wake_hid_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_alloc_q) begin
      wait_rec_q[s2_tracker_q] <= '{
          op: s2_req_q.op,
          line: s2_req_q.line,
          io_full: s2_req_q.io_full,
          stash: s2_req_q.stash
      };
    end
  end

  // Cycle 1 to 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_head_valid_q <= 1'b0;
      wake_head_q <= '0;
      s2_alloc_q <= 1'b0;
      s2_wake_q <= 1'b0;
      io_turn_q <= 1'b0;
    end else begin
      wake_head_valid_q <= wake_head_valid_d;
      wake_head_q <= wake_head_d;
      s2_alloc_q <= take_alloc;
      s2_wake_q <= take_wake;
      if (take_park) begin
        io_turn_q <= 1'b1;
      end else if (take_io) begin
        io_turn_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_wake) begin
      s2_tracker_q <= wake_head_q;
      s2_req_q <= woken_req;
    end else if (take_alloc) begin
      s2_tracker_q <= new_tracker_i;
      s2_req_q <= take_req;
    end
    if (take_alloc) begin
      s2_args_q <= take_args;
    end
  end

  // Cycle 2 issue
  assign hz_insert_valid_o = s2_alloc_q;
  assign hz_insert_hid_o = hid_t'(s2_tracker_q);

  assign alloc_valid_o = s2_alloc_q;
  assign alloc_tracker_o = s2_tracker_q;
  assign alloc_req_o = s2_req_q;
  assign alloc_args_o = s2_args_q;
  assign alloc_active_o = !hz_busy_i;

  assign s2_lookup = (s2_alloc_q && !hz_busy_i) || s2_wake_q;
  assign lane_lk_valid_o = s2_lookup;
  assign lane_lk_o.hid = hid_t'(s2_tracker_q);
  assign lane_lk_o.line = s2_req_q.line;
  assign lane_lk_o.alloc = s2_req_q.op inside {HOP_FETCH_SHARED, HOP_FETCH_OWNED, HOP_UPGRADE};
  assign lane_lk_o.stash = s2_stash;

  assign s2_stash = s2_req_q.op == HOP_IO_WRITE && s2_req_q.stash;

  // The speculative read is only offered when the AR slot can take it, so it
  // is never held over to a later cycle. An unstashed I/O write needs no
  // memory data, because without an owner it writes only its own bytes. A
  // stashed partial write fills in the rest of the line, as an atomic does.
  assign s2_spec_candidate = s2_lookup && spec_enable_i &&
      ((s2_req_q.op inside {HOP_FETCH_SHARED, HOP_FETCH_OWNED, HOP_ATOMIC, HOP_IO_READ}) ||
       (s2_stash && !s2_req_q.io_full));
  assign spec_valid_o = s2_spec_candidate && spec_ready_i;
  assign spec_o.tracker = s2_tracker_q;
  assign spec_o.line = s2_req_q.line;
  assign spec_issued_valid_o = spec_valid_o;
  assign spec_issued_tracker_o = s2_tracker_q;

  // Retry flits, queued in the cycle of the refusal
  assign retry_push = '{
          op: ROUT_RETRY,
          dst: head_i.src,
          txn: head_i.txn,
          hid: '0,
          line: head_i.line
      };

  sph_fifo #(
      .WIDTH($bits(rsp_out_flit_t)),
      .DEPTH(RETRY_DEPTH)
  ) u_retry_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (link_retry),
      .data_i (retry_push),
      .full_o (retry_full),
      .pop_i  (retry_pop_i),
      .data_o (retry_o),
      .empty_o(retry_empty),
      .count_o(retry_count)
  );

  assign retry_valid_o = !retry_empty;

  // Protocol errors on the request link
  always_comb begin
    err_valid_d = head_pop_o && link_error;
    err_d = '0;
    err_d.class_ = ERR_PROTOCOL;
    err_d.set = line_index(head_i.line);
    err_d.line = head_i.line;
    err_d.agent = head_i.src;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= err_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    err_o <= err_d;
  end

  `SPH_ASSERT(retry_no_overflow_a, !(link_retry && retry_full), clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(one_operation_a, $onehot0({take_wake, take_io, take_park, link_take}), clk_i,
              rst_ni)
  `SPH_ASSERT(one_link_outcome_a, $onehot0({link_take, link_park, link_retry}), clk_i, rst_ni)
  `SPH_ASSERT(resend_never_refused_a, link_kept |-> !link_retry, clk_i, rst_ni)
  `SPH_ASSERT(straight_only_when_empty_a, link_take |-> !park_valid_i, clk_i, rst_ni)
  `SPH_ASSERT(park_no_idle_a, (tracker_ready && park_valid_i && !io_valid_i) |-> take_park,
              clk_i, rst_ni)
  `SPH_ASSERT(wake_is_tracker_a, wake_valid_i |-> (wake_hid_i < hid_t'(NUM_TRACKERS)), clk_i,
              rst_ni)
  `SPH_ASSERT(wake_queue_room_a,
              !(wake_push && !wake_pop && wake_queued_q == WAKE_COUNT_W'(NUM_TRACKERS)), clk_i,
              rst_ni)
  // verilog_format: on
  `SPH_ASSERT(wake_read_onehot_a, $onehot(wake_read_q), clk_i, rst_ni)
  `SPH_ASSERT(wake_write_onehot_a, $onehot(wake_write_q), clk_i, rst_ni)
  `SPH_ASSERT(lookup_ready_a, (take_wake || take_alloc) |-> lane_ready_i, clk_i, rst_ni)
  `SPH_ASSERT(stall_no_search_a, stall_i |-> !hz_search_valid_o, clk_i, rst_ni)
  `SPH_ASSERT(spec_only_on_lookup_a, spec_valid_o |-> lane_lk_valid_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(io_stable_a, io_valid_i, io_ready_o, io_i, clk_i, rst_ni)
  `SPH_ASSERT(io_request_op_a, !io_valid_i || io_i.op inside {HOP_IO_READ, HOP_IO_WRITE}, clk_i,
              rst_ni)
  `SPH_ASSERT(no_error_while_held_a, !(err_valid_d && err_hold_i), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Trackers at the wake head or queued behind it. A tracker is woken at most
  // once before lane R takes it, which keeps the ring from overflowing.
  logic [NUM_TRACKERS-1:0] wake_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_waiting_q <= '0;
    end else begin
      if (take_wake) begin
        wake_waiting_q[wake_head_q] <= 1'b0;
      end
      if (wake_valid_i) begin
        wake_waiting_q[tracker_t'(wake_hid_i)] <= 1'b1;
      end
    end
  end

  `SPH_ASSERT(wake_not_waiting_a, wake_valid_i |-> !wake_waiting_q[tracker_t'(wake_hid_i)], clk_i,
              rst_ni)
  `SPH_ASSERT(wake_count_matches_a, $countones(wake_waiting_q)
              == int'(wake_queued_q) + int'(wake_head_valid_q), clk_i, rst_ni)
`endif

endmodule
