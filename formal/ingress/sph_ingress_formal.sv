// Proof top for the ingress: link credits, refusals, resend grants and the park
module sph_ingress_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic spec_enable_i,

    input logic    req_valid_i,
    input req_op_e req_op_i,
    input agent_t  req_src_i,
    input logic    req_resend_i,

    input logic rsp_in_valid_i,

    input logic    dat_in_valid_i,
    input din_op_e dat_op_i,
    input agent_t  dat_src_i,
    input hid_t    dat_hid_i,
    input state_e  dat_state_i,
    input logic    dat_beat_i,

    input logic [NUM_TRACKERS-1:0] trk_release_i,
    input logic                    lane_ready_i,
    input logic                    spec_ready_i,
    input logic                    wb_free_valid_i,
    input wb_t                     wb_free_entry_i,
    input logic                    hz_r_busy_i,
    input logic                    r_stall_i,
    input logic                    hz_e_busy_i,
    input hid_t                    hz_e_hid_i,

    input logic io_valid_i,
    input logic io_write_i,

    input logic ctl_ready_i
);

  `include "sph_assert.svh"
  `include "sph_formal.svh"

  localparam int unsigned CREDIT_COUNT_W = 5;
  localparam int unsigned OPEN_W = 4;

  // Refusals an agent may leave unanswered before it stops sending new requests
  localparam int unsigned MAX_OPEN_REFUSALS = 2;

  typedef logic [CREDIT_COUNT_W-1:0] credit_count_t;
  typedef logic [OPEN_W-1:0] open_t;

  `SPH_FORMAL_RESET_ONCE(clk_i, rst_ni)

  // Flits built from the free fields. The txn field marks a resent request, so
  // that a retry flit shows which kind of request it refuses.
  req_flit_t req_flit;
  rsp_in_flit_t rsp_in_flit;
  dat_in_flit_t dat_in_flit;
  trk_req_t io_request;

  always_comb begin
    req_flit = '0;
    req_flit.op = req_op_i;
    req_flit.src = req_src_i;
    req_flit.resend = req_resend_i;
    req_flit.txn = txn_t'(req_resend_i);
    rsp_in_flit = '0;
    dat_in_flit = '0;
    dat_in_flit.op = dat_op_i;
    dat_in_flit.src = dat_src_i;
    dat_in_flit.hid = dat_hid_i;
    dat_in_flit.state = dat_state_i;
    dat_in_flit.beat = dat_beat_i;
    io_request = '0;
    io_request.op = io_write_i ? HOP_IO_WRITE : HOP_IO_READ;
  end

  logic req_credit;
  logic rsp_in_credit;
  logic dat_in_credit;
  logic [NUM_TRACKERS-1:0] trk_free;
  logic alloc_valid;
  tracker_t alloc_tracker;
  logic io_ready;
  logic ctl_valid;
  rsp_out_flit_t ctl_flit;

  /* verilator lint_off PINCONNECTEMPTY */
  sph_ingress u_ingress (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .link_up_i            (link_up_i),
      .spec_enable_i        (spec_enable_i),
      .req_valid_i          (req_valid_i),
      .req_flit_i           (req_flit),
      .req_credit_o         (req_credit),
      .rsp_in_valid_i       (rsp_in_valid_i),
      .rsp_in_flit_i        (rsp_in_flit),
      .rsp_in_credit_o      (rsp_in_credit),
      .dat_in_valid_i       (dat_in_valid_i),
      .dat_in_flit_i        (dat_in_flit),
      .dat_in_credit_o      (dat_in_credit),
      .trk_free_i           (trk_free),
      .trk_data_owed_i      ('1),
      .trk_line_i           ('0),
      .done_ack_line_i      ('0),
      .alloc_valid_o        (alloc_valid),
      .alloc_tracker_o      (alloc_tracker),
      .alloc_req_o          (),
      .alloc_args_o         (),
      .alloc_active_o       (),
      .spec_issued_valid_o  (),
      .spec_issued_tracker_o(),
      .absorb_valid_o       (),
      .absorb_o             (),
      .rsp_in_valid_o       (),
      .rsp_in_o             (),
      .snoop_data_valid_o   (),
      .snoop_data_o         (),
      .lane_ready_i         (lane_ready_i),
      .lane_lk_valid_o      (),
      .lane_lk_o            (),
      .lane_rmw_valid_o     (),
      .lane_rmw_o           (),
      .spec_valid_o         (),
      .spec_o               (),
      .spec_ready_i         (spec_ready_i),
      .wb_free_valid_i      (wb_free_valid_i),
      .wb_free_entry_i      (wb_free_entry_i),
      .wb_alloc_valid_o     (),
      .wb_alloc_line_o      (),
      .wb_data_valid_o      (),
      .wb_data_entry_o      (),
      .wb_data_beat_o       (),
      .wb_data_o            (),
      .slot_wb_entry_i      ('0),
      .slot_data_owed_i     ('0),
      .slot_line_i          ('0),
      .link_wr_valid_o      (),
      .link_wr_slot_o       (),
      .link_wr_beat_o       (),
      .link_wr_data_o       (),
      .hz_r_search_valid_o  (),
      .hz_r_search_line_o   (),
      .hz_r_busy_i          (hz_r_busy_i),
      .hz_r_insert_valid_o  (),
      .hz_r_insert_hid_o    (),
      .r_stall_i            (r_stall_i),
      .hz_e_search_valid_o  (),
      .hz_e_search_line_o   (),
      .hz_e_busy_i          (hz_e_busy_i),
      .hz_e_hid_i           (hz_e_hid_i),
      .wake_valid_i         (1'b0),
      .wake_hid_i           ('0),
      .io_valid_i           (io_valid_i),
      .io_ready_o           (io_ready),
      .io_i                 (io_request),
      .ctl_valid_o          (ctl_valid),
      .ctl_ready_i          (ctl_ready_i),
      .ctl_o                (ctl_flit),
      .evict_event_o        (),
      .err_valid_o          (),
      .err_o                (),
      .park_used_o          (),
      .park_kept_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Partner model: credits held on each link, resend grants received and
  // refusals not yet answered by a resend, and the trackers in use
  credit_count_t req_credits_q;
  credit_count_t rsp_credits_q;
  credit_count_t dat_credits_q;
  open_t [NUM_AGENTS-1:0] grants_q;
  open_t [NUM_AGENTS-1:0] refusals_q;
  logic link_up_q;
  logic [NUM_TRACKERS-1:0] busy_q;
  logic io_waiting_q;
  logic io_dropped;

  logic ctl_taken;
  logic retry_out;
  logic resend_out;

  assign ctl_taken = ctl_valid && ctl_ready_i;
  assign retry_out = ctl_taken && ctl_flit.op == ROUT_RETRY;
  assign resend_out = ctl_taken && ctl_flit.op == ROUT_RESEND;

  function automatic credit_count_t next_credits(credit_count_t count, logic credit, logic sent);
    return count + credit_count_t'(credit) - credit_count_t'(sent);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credits_q <= '0;
      rsp_credits_q <= '0;
      dat_credits_q <= '0;
      link_up_q <= 1'b0;
    end else begin
      req_credits_q <= next_credits(req_credits_q, req_credit, req_valid_i);
      rsp_credits_q <= next_credits(rsp_credits_q, rsp_in_credit, rsp_in_valid_i);
      dat_credits_q <= next_credits(dat_credits_q, dat_in_credit, dat_in_valid_i);
      link_up_q <= link_up_i;
    end
  end

  sph_formal_requesters #(
      .OPEN_W(OPEN_W)
  ) u_requesters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .grant_valid_i  (resend_out),
      .grant_agent_i  (ctl_flit.dst),
      .refusal_valid_i(retry_out),
      .refusal_agent_i(ctl_flit.dst),
      .resend_valid_i (req_valid_i && req_resend_i),
      .resend_agent_i (req_src_i),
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

  assign trk_free = ~busy_q;

  // Refusal and grant state inside the unit
  logic [NUM_AGENTS-1:0] pending;
  logic grant_fire;
  logic [NUM_AGENTS-1:0] grant_to;
  logic resend_full;
  int unsigned park_used;
  int unsigned park_kept;

  assign pending = u_ingress.u_grant.pending_q;
  assign grant_fire = u_ingress.u_grant.grant_fire;
  assign grant_to = grant_fire ? u_ingress.u_grant.rr_grant : '0;
  assign resend_full = u_ingress.u_grant.resend_full;
  assign park_used = int'(u_ingress.park_used_o);
  assign park_kept = int'(u_ingress.park_kept_o);

  // Grants to others while an agent waits
  logic [1:0] others_q[NUM_AGENTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q <= '{default: '0};
    end else begin
      for (int r = 0; r < NUM_AGENTS; r++) begin
        if (!pending[r] || grant_to[r]) begin
          others_q[r] <= '0;
        end else if (grant_fire && others_q[r] != '1) begin
          others_q[r] <= others_q[r] + 1'b1;
        end
      end
    end
  end

  // Properties
  logic req_credits_wrong;
  logic rsp_credits_wrong;
  logic dat_credits_wrong;
  logic resend_refused;
  logic grant_unfair;
  logic grant_late;
  logic alloc_busy;
  logic park_overfull;

  function automatic logic credits_wrong(credit_count_t partner, int unsigned buffered,
                                         int unsigned owed, int unsigned depth);
    return int'(partner) + buffered + owed != depth;
  endfunction

  assign req_credits_wrong = credits_wrong(req_credits_q, int'(u_ingress.req_count),
                                           int'(u_ingress.u_req_credit.owed_q), REQ_LINK_DEPTH);
  assign rsp_credits_wrong = credits_wrong(rsp_credits_q, int'(u_ingress.rsp_count),
                                           int'(u_ingress.u_rsp_credit.owed_q), RSP_LINK_DEPTH);
  assign dat_credits_wrong = credits_wrong(dat_credits_q, int'(u_ingress.dat_count),
                                           int'(u_ingress.u_dat_credit.owed_q), DAT_LINK_DEPTH);

  assign resend_refused = ctl_valid && ctl_flit.op == ROUT_RETRY && ctl_flit.txn[0];
  assign alloc_busy = alloc_valid && busy_q[alloc_tracker];

  // An owed grant goes out in every cycle in which an entry is free and
  // unkept and the resend queue has room
  always_comb begin
    grant_unfair = 1'b0;
    for (int r = 0; r < NUM_AGENTS; r++) begin
      if (pending[r] && grant_fire && !grant_to[r] && others_q[r] >= 2'(NUM_AGENTS - 1)) begin
        grant_unfair = 1'b1;
      end
    end
    grant_late = pending != '0 && !resend_full && park_used + park_kept < PARK_ENTRIES &&
        !grant_fire;
    park_overfull = park_used + park_kept > PARK_ENTRIES;
  end

  // Events that the properties need, so that neither run passes vacuously
  logic resend_taken;
  logic io_turn;
  logic park_full;
  logic longest_wait_granted;

  assign resend_taken = u_ingress.kept_use_valid;
  assign io_turn = u_ingress.u_lane_r.take_io && u_ingress.park_valid;
  assign park_full = park_used + park_kept == PARK_ENTRIES && park_kept != 0;

  always_comb begin
    longest_wait_granted = 1'b0;
    for (int r = 0; r < NUM_AGENTS; r++) begin
      if (grant_to[r] && others_q[r] == 2'(NUM_AGENTS - 1)) begin
        longest_wait_granted = 1'b1;
      end
    end
  end

  // Grants of each agent, wherever they are: queued as resend flits, on the
  // control output, held by the agent, or queued as a resent request. The
  // proof of these runs on sph_resend_formal, and here they run in the
  // simulator with the whole link buffer in use.
  logic grants_unbalanced;

  function automatic int unsigned queued(int unsigned slot, int unsigned read_ptr,
                                         int unsigned count, int unsigned depth);
    return ((slot + depth - read_ptr) % depth) < count;
  endfunction

  always_comb begin
    grants_unbalanced = 1'b0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      int unsigned outstanding;
      outstanding = int'(grants_q[a]);
      if (ctl_valid && ctl_flit.op == ROUT_RESEND && ctl_flit.dst == agent_t'(a)) begin
        outstanding++;
      end
      for (int i = 0; i < 4; i++) begin
        if (queued(i, int'(u_ingress.u_grant.u_resend_fifo.read_ptr_q),
                   int'(u_ingress.u_grant.u_resend_fifo.count_q), 4) &&
            u_ingress.u_grant.u_resend_fifo.mem_q[i] == agent_t'(a)) begin
          outstanding++;
        end
      end
      for (int i = 0; i < REQ_LINK_DEPTH; i++) begin
        req_flit_t queued_flit;
        queued_flit = req_flit_t'(u_ingress.u_req_fifo.mem_q[i]);
        if (queued(i, int'(u_ingress.u_req_fifo.read_ptr_q), int'(u_ingress.u_req_fifo.count_q),
                   REQ_LINK_DEPTH) && queued_flit.resend && queued_flit.src == agent_t'(a)) begin
          outstanding++;
        end
      end
      if (outstanding != int'(u_ingress.u_grant.held_q[a])) begin
        grants_unbalanced = 1'b1;
      end
    end
  end

  // The queue heads that the lanes read are copies of the queued entries
  logic heads_stale;

  assign heads_stale =
      (u_ingress.u_req_fifo.count_q != '0 &&
       u_ingress.u_req_fifo.head_q != u_ingress.u_req_fifo.mem_q[u_ingress.u_req_fifo.read_ptr_q]) ||
      (u_ingress.u_grant.u_resend_fifo.count_q != '0 &&
       u_ingress.u_grant.u_resend_fifo.head_q !=
           u_ingress.u_grant.u_resend_fifo.mem_q[u_ingress.u_grant.u_resend_fifo.read_ptr_q]);

  `SPH_COVER(retry_c, retry_out, clk_i, rst_ni)
  `SPH_COVER(resend_taken_c, resend_taken, clk_i, rst_ni)
  `SPH_COVER(io_turn_c, io_turn, clk_i, rst_ni)
  `SPH_COVER(park_full_c, park_full, clk_i, rst_ni)
  `SPH_COVER(longest_wait_granted_c, longest_wait_granted, clk_i, rst_ni)

  `SPH_ASSERT(req_credits_kept_a, !req_credits_wrong, clk_i, rst_ni)
  `SPH_ASSERT(rsp_credits_kept_a, !rsp_credits_wrong, clk_i, rst_ni)
  `SPH_ASSERT(dat_credits_kept_a, !dat_credits_wrong, clk_i, rst_ni)
  `SPH_ASSERT(resend_never_refused_a, !resend_refused, clk_i, rst_ni)
  `SPH_ASSERT(grants_balanced_a, !grants_unbalanced, clk_i, rst_ni)
  `SPH_ASSERT(heads_current_a, !heads_stale, clk_i, rst_ni)
  `SPH_ASSERT(grant_fair_a, !grant_unfair, clk_i, rst_ni)
  `SPH_ASSERT(grant_prompt_a, !grant_late, clk_i, rst_ni)
  `SPH_ASSERT(alloc_free_tracker_a, !alloc_busy, clk_i, rst_ni)
  `SPH_ASSERT(park_within_entries_a, !park_overfull, clk_i, rst_ni)

  // Partner rules
  logic req_illegal;
  logic rsp_illegal;
  logic dat_illegal;
  logic resend_unowed;
  logic refusals_open;
  logic release_idle;

  assign req_illegal = req_valid_i && (!link_up_i || req_credits_q == '0);
  assign rsp_illegal = rsp_in_valid_i && (!link_up_i || rsp_credits_q == '0);
  assign dat_illegal = dat_in_valid_i && (!link_up_i || dat_credits_q == '0);
  assign resend_unowed = req_valid_i && req_resend_i &&
      (grants_q[req_src_i] == '0 || req_op_i == REQ_DROP);
  assign refusals_open = req_valid_i && !req_resend_i && req_op_i != REQ_DROP &&
      refusals_q[req_src_i] >= open_t'(MAX_OPEN_REFUSALS);
  assign release_idle = (trk_release_i & ~busy_q) != '0;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!(link_up_q && !link_up_i));
      assume (!req_illegal);
      assume (!rsp_illegal);
      assume (!dat_illegal);
      assume (!resend_unowed);
      assume (!refusals_open);
      assume (!io_dropped);
      assume (!release_idle);
`ifdef CHECK_CREDITS
      assert (!req_credits_wrong);
      assert (!rsp_credits_wrong);
      assert (!dat_credits_wrong);
`endif
    end
  end
`endif

endmodule
