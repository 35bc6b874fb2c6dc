// Proof top for the park and resend grants: lane R, the park and the grant
// logic, with the request link reduced to its head flit and the control
// stream to free pops. PARK_RAM selects the park's RAM form.
module sph_resend_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    send_valid_i,
    input req_op_e send_op_i,
    input agent_t  send_src_i,
    input logic    send_resend_i,

    input logic                    spec_enable_i,
    input logic                    lane_ready_i,
    input logic                    stall_i,
    input logic                    err_hold_i,
    input logic                    hz_busy_i,
    input logic                    spec_ready_i,
    input logic [NUM_TRACKERS-1:0] trk_release_i,
    input logic                    io_valid_i,
    input logic                    io_write_i,
    input logic                    retry_pop_i,
    input logic                    resend_pop_i
);

  `include "sph_assert.svh"
  `include "sph_formal.svh"

  localparam int unsigned OPEN_W = 4;
  localparam int unsigned MAX_OPEN_REFUSALS = 2;
  localparam int unsigned RESEND_DEPTH = 4;

`ifdef PARK_RAM
  localparam bit PARK_USE_RAM = 1'b1;
`else
  localparam bit PARK_USE_RAM = 1'b0;
`endif
  localparam int unsigned PARK_COUNT_W = $clog2(PARK_ENTRIES + 1);

  typedef logic [OPEN_W-1:0] open_t;

  `SPH_FORMAL_RESET_ONCE(clk_i, rst_ni)

  // Head of the request link. The link buffer only delays flits, so one flit
  // waiting at the head shows lane R every order the buffer can.
  logic head_valid_q;
  req_flit_t head_q;
  logic head_pop;

  req_flit_t send_flit;
  trk_req_t io_request;

  always_comb begin
    send_flit = '0;
    send_flit.op = send_op_i;
    send_flit.src = send_src_i;
    send_flit.resend = send_resend_i;
    send_flit.txn = txn_t'(send_resend_i);
    io_request = '0;
    io_request.op = io_write_i ? HOP_IO_WRITE : HOP_IO_READ;
  end

  logic [NUM_TRACKERS-1:0] trk_free;
  logic new_avail, take_new;
  tracker_t new_tracker;
  logic park_push, park_pop, park_valid, park_room;
  park_req_t park_push_req, park_head;
  logic [PARK_COUNT_W-1:0] park_used, park_kept;
  agent_vec_t held;
  logic kept_use_valid;
  agent_t kept_use_agent;
  logic io_ready;
  logic alloc_valid;
  tracker_t alloc_tracker;
  logic retry_valid;
  rsp_out_flit_t retry_flit;
  logic resend_valid;
  agent_t resend_agent;
  logic retry_out;
  logic resend_out;

  assign retry_out = retry_pop_i && retry_valid;
  assign resend_out = resend_pop_i && resend_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  sph_ingress_lane_r u_lane_r (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .spec_enable_i        (spec_enable_i),
      .lane_ready_i         (lane_ready_i),
      .stall_i              (stall_i),
      .head_valid_i         (head_valid_q),
      .head_i               (head_q),
      .head_pop_o           (head_pop),
      .err_hold_i           (err_hold_i),
      .io_valid_i           (io_valid_i),
      .io_ready_o           (io_ready),
      .io_i                 (io_request),
      .wake_valid_i         (1'b0),
      .wake_hid_i           ('0),
      .new_avail_i          (new_avail),
      .new_tracker_i        (new_tracker),
      .take_new_o           (take_new),
      .park_push_o          (park_push),
      .park_push_req_o      (park_push_req),
      .park_valid_i         (park_valid),
      .park_head_i          (park_head),
      .park_pop_o           (park_pop),
      .park_room_i          (park_room),
      .held_i               (held),
      .kept_use_valid_o     (kept_use_valid),
      .kept_use_agent_o     (kept_use_agent),
      .hz_search_valid_o    (),
      .hz_search_line_o     (),
      .hz_busy_i            (hz_busy_i),
      .hz_insert_valid_o    (),
      .hz_insert_hid_o      (),
      .alloc_valid_o        (alloc_valid),
      .alloc_tracker_o      (alloc_tracker),
      .alloc_req_o          (),
      .alloc_args_o         (),
      .alloc_active_o       (),
      .spec_issued_valid_o  (),
      .spec_issued_tracker_o(),
      .lane_lk_valid_o      (),
      .lane_lk_o            (),
      .spec_valid_o         (),
      .spec_o               (),
      .spec_ready_i         (spec_ready_i),
      .retry_valid_o        (retry_valid),
      .retry_o              (retry_flit),
      .retry_pop_i          (retry_pop_i && retry_valid),
      .err_valid_o          (),
      .err_o                ()
  );

  sph_ingress_park #(
      .USE_RAM(PARK_USE_RAM)
  ) u_park (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (park_push),
      .push_req_i  (park_push_req),
      .pop_i       (park_pop),
      .head_valid_o(park_valid),
      .head_o      (park_head),
      .used_o      (park_used)
  );

  sph_ingress_grant #(
      .RESEND_DEPTH(RESEND_DEPTH)
  ) u_grant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .trk_free_i      (trk_free),
      .new_avail_o     (new_avail),
      .new_tracker_o   (new_tracker),
      .take_new_i      (take_new),
      .park_used_i     (park_used),
      .park_kept_o     (park_kept),
      .park_room_o     (park_room),
      .refuse_valid_i  (retry_out),
      .refuse_agent_i  (retry_flit.dst),
      .held_o          (held),
      .kept_use_valid_i(kept_use_valid),
      .kept_use_agent_i(kept_use_agent),
      .resend_valid_o  (resend_valid),
      .resend_agent_o  (resend_agent),
      .resend_pop_i    (resend_out)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Agents: grants received and not yet used, refusals not yet answered by a
  // resend, and the trackers in use
  open_t [NUM_AGENTS-1:0] grants_q;
  open_t [NUM_AGENTS-1:0] refusals_q;
  logic [NUM_TRACKERS-1:0] busy_q;
  logic io_waiting_q;
  logic io_dropped;

  sph_formal_requesters #(
      .OPEN_W(OPEN_W)
  ) u_requesters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .grant_valid_i  (resend_out),
      .grant_agent_i  (resend_agent),
      .refusal_valid_i(retry_out),
      .refusal_agent_i(retry_flit.dst),
      .resend_valid_i (send_valid_i && send_resend_i),
      .resend_agent_i (send_src_i),
      .alloc_valid_i  (alloc_valid),
      .alloc_tracker_i(alloc_tracker),
      .release_i      (trk_release_i),
      .io_valid_i     (io_valid_i),
      .io_ready_i     (io_ready),
      .io_write_i     (io_write_i),
      .grants_o       (grants_q),
      .refusals_o     (refusals_q),
      .busy_o         (busy_q),
      .io_waiting_o   (io_waiting_q),
      .io_dropped_o   (io_dropped)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= (head_valid_q && !head_pop) || send_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_valid_i) begin
      head_q <= send_flit;
    end
  end

  assign trk_free = ~busy_q;

  // Properties
  logic resend_refused;
  logic grants_unbalanced;
  logic resend_head_stale;

  assign resend_refused = retry_out && retry_flit.txn[0];

  always_comb begin
    grants_unbalanced = 1'b0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      int unsigned outstanding;
      outstanding = int'(grants_q[a]);
      if (head_valid_q && head_q.resend && head_q.src == agent_t'(a)) begin
        outstanding++;
      end
      for (int i = 0; i < RESEND_DEPTH; i++) begin
        if (((i + RESEND_DEPTH - int'(u_grant.u_resend_fifo.read_ptr_q)) % RESEND_DEPTH) <
                int'(u_grant.u_resend_fifo.count_q) &&
            u_grant.u_resend_fifo.mem_q[i] == agent_t'(a)) begin
          outstanding++;
        end
      end
      if (outstanding != int'(u_grant.held_q[a])) begin
        grants_unbalanced = 1'b1;
      end
    end
  end

  // Each agent's refusals: those still counted by the grant logic, plus the
  // grants it holds for them, less a resend waiting at the head. Refusals and
  // new requests that may still be refused stay within the agent's limit.
  logic refusals_unbalanced;
  logic refusals_over;

  always_comb begin
    refusals_unbalanced = 1'b0;
    refusals_over = 1'b0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      int unsigned head_resend;
      int unsigned open_requests;
      head_resend = (head_valid_q && head_q.resend && head_q.src == agent_t'(a)) ? 1 : 0;
      open_requests = int'(refusals_q[a]);
      if (head_valid_q && !head_q.resend && head_q.src == agent_t'(a)) begin
        open_requests++;
      end
      for (int i = 0; i < 4; i++) begin
        rsp_out_flit_t queued_retry;
        queued_retry = rsp_out_flit_t'(u_lane_r.u_retry_fifo.mem_q[i]);
        if (((i + 4 - int'(u_lane_r.u_retry_fifo.read_ptr_q)) % 4) <
                int'(u_lane_r.u_retry_fifo.count_q) && queued_retry.dst == agent_t'(a)) begin
          open_requests++;
        end
      end
      if (int'(refusals_q[a]) + head_resend != int'(u_grant.refused_q[a]) + int'(u_grant.held_q[a])) begin
        refusals_unbalanced = 1'b1;
      end
      if (open_requests > MAX_OPEN_REFUSALS + 5) begin
        refusals_over = 1'b1;
      end
    end
  end

  assign resend_head_stale = u_grant.u_resend_fifo.count_q != '0 &&
      u_grant.u_resend_fifo.head_q != u_grant.u_resend_fifo.mem_q[u_grant.u_resend_fifo.read_ptr_q];

  // Retries queued in lane R answer new requests only, and both queues keep
  // their pointers, counts and heads consistent
  logic retries_stale;
  logic queues_inconsistent;

  function automatic logic ring_wrong(int unsigned read_ptr, int unsigned write_ptr,
                                      int unsigned count, int unsigned depth);
    return count > depth || write_ptr != (read_ptr + count) % depth;
  endfunction

  always_comb begin
    retries_stale = 1'b0;
    for (int i = 0; i < 4; i++) begin
      rsp_out_flit_t queued_retry;
      queued_retry = rsp_out_flit_t'(u_lane_r.u_retry_fifo.mem_q[i]);
      if (((i + 4 - int'(u_lane_r.u_retry_fifo.read_ptr_q)) % 4) <
              int'(u_lane_r.u_retry_fifo.count_q) && queued_retry.txn[0]) begin
        retries_stale = 1'b1;
      end
    end
    if (u_lane_r.u_retry_fifo.count_q != '0 &&
        u_lane_r.u_retry_fifo.head_q != u_lane_r.u_retry_fifo.mem_q[u_lane_r.u_retry_fifo.read_ptr_q]) begin
      retries_stale = 1'b1;
    end
    queues_inconsistent =
        ring_wrong(int'(u_lane_r.u_retry_fifo.read_ptr_q), int'(u_lane_r.u_retry_fifo.write_ptr_q),
                   int'(u_lane_r.u_retry_fifo.count_q), 4) ||
        ring_wrong(int'(u_grant.u_resend_fifo.read_ptr_q), int'(u_grant.u_resend_fifo.write_ptr_q),
                   int'(u_grant.u_resend_fifo.count_q), RESEND_DEPTH);
  end

  // Park and kept entries: a kept entry is spent only by a resend of its own
  // agent, the park never holds more than its entries, no request passes a
  // parked one, and an owed grant goes out while an entry is free and unkept
  logic kept_misused;
  logic kept_unbalanced;
  logic park_overfull;
  logic straight_past_park;
  logic grant_withheld;
  logic park_inconsistent;
  logic [PARK_COUNT_W-1:0] park_free;

  assign park_free = PARK_COUNT_W'(PARK_ENTRIES) - park_used - park_kept;
  assign kept_misused = kept_use_valid &&
      !(head_valid_q && head_q.resend && head_q.src == kept_use_agent);
  assign park_overfull = int'(park_used) + int'(park_kept) > PARK_ENTRIES;
  assign straight_past_park = u_lane_r.link_take && park_valid;
  assign grant_withheld = u_grant.owed_q != '0 && park_free != '0 && !u_grant.resend_full &&
      !u_grant.grant_fire;

  always_comb begin
    int unsigned held_total;
    int unsigned refused_total;
    held_total = 0;
    refused_total = 0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      held_total += int'(u_grant.held_q[a]);
      refused_total += int'(u_grant.refused_q[a]);
    end
    kept_unbalanced = held_total != int'(park_kept) || refused_total != int'(u_grant.owed_q);
  end

  // The arbiter's request flags follow the refusal counts
  logic pending_wrong;

  always_comb begin
    pending_wrong = 1'b0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (u_grant.pending_q[a] != (u_grant.refused_q[a] != '0)) begin
        pending_wrong = 1'b1;
      end
    end
  end

  assign park_inconsistent =
      int'(u_park.used_q) > PARK_ENTRIES ||
      u_park.head_next_q != ((int'(u_park.head_q) == PARK_ENTRIES - 1) ? '0 : u_park.head_q + 1'b1) ||
      int'(u_park.head_q) >= PARK_ENTRIES || int'(u_park.tail_q) >= PARK_ENTRIES ||
      (int'(u_park.head_q) + int'(u_park.used_q)) % PARK_ENTRIES != int'(u_park.tail_q);

  // Grants to others while an agent waits, and trackers taken while busy
  logic [1:0] others_q[NUM_AGENTS];
  logic grant_unfair;
  logic alloc_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q <= '{default: '0};
    end else begin
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (!u_grant.pending_q[a] || (u_grant.grant_fire && u_grant.rr_grant[a])) begin
          others_q[a] <= '0;
        end else if (u_grant.grant_fire && others_q[a] != '1) begin
          others_q[a] <= others_q[a] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    grant_unfair = 1'b0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (u_grant.pending_q[a] && u_grant.grant_fire && !u_grant.rr_grant[a] &&
          others_q[a] >= 2'(NUM_AGENTS - 1)) begin
        grant_unfair = 1'b1;
      end
    end
  end

  // Helper invariants for the fairness proof. The arbiter's mask holds the
  // agents above the last one granted, so it is all ones before the first
  // grant and otherwise fills upwards. Each grant to another agent while one
  // waits moves the last grant on towards the waiting agent, so the waiting
  // agent has seen no more grants to others than that distance.
  logic [NUM_AGENTS-1:0] grant_mask;
  logic grant_mask_broken;
  logic grant_wait_broken;

  assign grant_mask = u_grant.u_grant_arb.mask_q;

  always_comb begin
    int unsigned last_granted;
    int unsigned distance;
    last_granted = NUM_AGENTS - 1;
    for (int i = 0; i < NUM_AGENTS; i++) begin
      if (grant_mask[i]) begin
        last_granted--;
      end
    end
    grant_mask_broken = 1'b0;
    for (int i = 0; i + 1 < NUM_AGENTS; i++) begin
      if (grant_mask[i] && !grant_mask[i+1]) begin
        grant_mask_broken = 1'b1;
      end
    end
    grant_wait_broken = 1'b0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      distance = (last_granted + NUM_AGENTS - a) % NUM_AGENTS;
      if (others_q[a] != '0 &&
          (!u_grant.pending_q[a] || grant_mask == '1 || int'(others_q[a]) > distance)) begin
        grant_wait_broken = 1'b1;
      end
    end
  end

  assign alloc_busy = alloc_valid && busy_q[alloc_tracker];

  // The head holds a flit as the agents send it
  logic head_malformed;

  assign head_malformed = head_valid_q &&
      (head_q.op == REQ_DROP || head_q.txn != txn_t'(head_q.resend));

  // Every resend from an agent holding a grant frees one kept entry of that
  // agent as it leaves the head, whatever its op code
  logic resend_kept_stuck;

  assign resend_kept_stuck = head_valid_q && head_pop && head_q.resend && held[head_q.src] &&
      !(kept_use_valid && kept_use_agent == head_q.src);

  `SPH_ASSERT(head_as_sent_a, !head_malformed, clk_i, rst_ni)
  `SPH_ASSERT(refusals_balanced_a, !refusals_unbalanced, clk_i, rst_ni)
  `SPH_ASSERT(refusals_in_range_a, !refusals_over, clk_i, rst_ni)
  `SPH_ASSERT(retries_for_new_requests_a, !retries_stale, clk_i, rst_ni)
  `SPH_ASSERT(queues_consistent_a, !queues_inconsistent, clk_i, rst_ni)
  `SPH_ASSERT(resend_never_refused_a, !resend_refused, clk_i, rst_ni)
  `SPH_ASSERT(grants_balanced_a, !grants_unbalanced, clk_i, rst_ni)
  `SPH_ASSERT(resend_head_current_a, !resend_head_stale, clk_i, rst_ni)
  `SPH_ASSERT(kept_by_own_resend_a, !kept_misused, clk_i, rst_ni)
  `SPH_ASSERT(kept_freed_by_resend_a, !resend_kept_stuck, clk_i, rst_ni)
  `SPH_ASSERT(kept_balanced_a, !kept_unbalanced, clk_i, rst_ni)
  `SPH_ASSERT(pending_follows_refusals_a, !pending_wrong, clk_i, rst_ni)
  `SPH_ASSERT(park_within_entries_a, !park_overfull, clk_i, rst_ni)
  `SPH_ASSERT(no_request_past_park_a, !straight_past_park, clk_i, rst_ni)
  `SPH_ASSERT(grant_while_entry_free_a, !grant_withheld, clk_i, rst_ni)
  `SPH_ASSERT(park_consistent_a, !park_inconsistent, clk_i, rst_ni)
  `SPH_ASSERT(grant_fair_a, !grant_unfair, clk_i, rst_ni)
  `SPH_ASSERT(grant_mask_filled_a, !grant_mask_broken, clk_i, rst_ni)
  `SPH_ASSERT(grant_wait_bounded_a, !grant_wait_broken, clk_i, rst_ni)
  `SPH_ASSERT(alloc_free_tracker_a, !alloc_busy, clk_i, rst_ni)

  // Environment rules
  logic send_illegal;
  logic release_idle;

  always_comb begin
    send_illegal = 1'b0;
    if (send_valid_i) begin
      send_illegal = (head_valid_q && !head_pop) || send_op_i == REQ_DROP;
      if (send_resend_i) begin
        send_illegal = send_illegal || grants_q[send_src_i] == '0;
      end else begin
        send_illegal = send_illegal || refusals_q[send_src_i] >= open_t'(MAX_OPEN_REFUSALS);
      end
    end
  end

  assign release_idle = (trk_release_i & ~busy_q) != '0;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!send_illegal);
      assume (!io_dropped);
      assume (!release_idle);
      assert (!resend_refused);
      assert (!grants_unbalanced);
      assert (!resend_head_stale);
      assert (!retries_stale);
      assert (!head_malformed);
      assert (!refusals_unbalanced);
      assert (!refusals_over);
      assert (!queues_inconsistent);
      assert (!kept_misused);
      assert (!resend_kept_stuck);
      assert (!kept_unbalanced);
      assert (!pending_wrong);
      assert (!park_overfull);
      assert (!straight_past_park);
      assert (!grant_withheld);
      assert (!park_inconsistent);
      assert (!alloc_busy);
`ifdef CHECK_FAIR
      assert (!grant_unfair);
      assert (!grant_mask_broken);
      assert (!grant_wait_broken);
`endif
    end
  end
`endif

endmodule
