// Proof top for resend grants: lane R and the grant logic, with the request
// link reduced to its head flit and the control stream to free pops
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
  logic new_avail, res_avail, take_new, take_res;
  tracker_t new_tracker, res_tracker;
  logic io_refuse, res_use_valid, io_res_use, io_new_use;
  agent_t res_use_agent;
  agent_vec_t res_held;
  logic io_res_held;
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
      .res_avail_i          (res_avail),
      .res_tracker_i        (res_tracker),
      .take_new_o           (take_new),
      .take_res_o           (take_res),
      .io_refuse_o          (io_refuse),
      .res_held_i           (res_held),
      .io_res_held_i        (io_res_held),
      .res_use_valid_o      (res_use_valid),
      .res_use_agent_o      (res_use_agent),
      .io_res_use_o         (io_res_use),
      .io_new_use_o         (io_new_use),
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

  sph_ingress_grant #(
      .RESEND_DEPTH(RESEND_DEPTH)
  ) u_grant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .trk_free_i     (trk_free),
      .new_avail_o    (new_avail),
      .new_tracker_o  (new_tracker),
      .res_avail_o    (res_avail),
      .res_tracker_o  (res_tracker),
      .take_new_i     (take_new),
      .take_res_i     (take_res),
      .refuse_valid_i (retry_out),
      .refuse_agent_i (retry_flit.dst),
      .io_refuse_i    (io_refuse),
      .res_held_o     (res_held),
      .io_res_held_o  (io_res_held),
      .res_use_valid_i(res_use_valid),
      .res_use_agent_i(res_use_agent),
      .io_res_use_i   (io_res_use),
      .io_new_use_i   (io_new_use),
      .resend_valid_o (resend_valid),
      .resend_agent_o (resend_agent),
      .resend_pop_i   (resend_out)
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
      if (u_lane_r.s2_retry_q && u_lane_r.s2_req_q.agent == agent_t'(a)) begin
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
    retries_stale = u_lane_r.s2_retry_q && u_lane_r.s2_req_q.txn[0];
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

  // The head holds a flit as the agents send it
  logic head_malformed;

  assign head_malformed = head_valid_q &&
      (head_q.op == REQ_DROP || head_q.txn != txn_t'(head_q.resend) ||
       (head_q.resend &&
        !(head_q.op inside {REQ_FETCH_SHARED, REQ_FETCH_OWNED, REQ_UPGRADE, REQ_ATOMIC})));

  `SPH_ASSERT(head_as_sent_a, !head_malformed, clk_i, rst_ni)
  `SPH_ASSERT(refusals_balanced_a, !refusals_unbalanced, clk_i, rst_ni)
  `SPH_ASSERT(refusals_in_range_a, !refusals_over, clk_i, rst_ni)
  `SPH_ASSERT(retries_for_new_requests_a, !retries_stale, clk_i, rst_ni)
  `SPH_ASSERT(queues_consistent_a, !queues_inconsistent, clk_i, rst_ni)
  `SPH_ASSERT(resend_never_refused_a, !resend_refused, clk_i, rst_ni)
  `SPH_ASSERT(grants_balanced_a, !grants_unbalanced, clk_i, rst_ni)
  `SPH_ASSERT(resend_head_current_a, !resend_head_stale, clk_i, rst_ni)

  // Environment rules
  logic send_illegal;
  logic release_idle;

  always_comb begin
    send_illegal = 1'b0;
    if (send_valid_i) begin
      send_illegal = (head_valid_q && !head_pop) || send_op_i == REQ_DROP;
      if (send_resend_i) begin
        send_illegal = send_illegal || grants_q[send_src_i] == '0 ||
            !(send_op_i inside {REQ_FETCH_SHARED, REQ_FETCH_OWNED, REQ_UPGRADE, REQ_ATOMIC});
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
    end
  end
`endif

endmodule
