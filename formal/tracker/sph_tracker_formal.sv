// Proof top for one tracker: every neighbour input is free but for the rules
// of the tracker check, and the tracker frees within its bound
module sph_tracker_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
  import sph_tb_bound_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     alloc_valid_i,
    input trk_req_t                 alloc_req_i,
    input logic                     spec_issued_i,
    input logic                     lookup_valid_i,
    input logic                     lookup_victim_i,
    input decision_t                decision_i,
    input logic      [SF_BANKS-1:0] wake_i,
    input logic                     absorb_valid_i,
    input agent_t                   absorb_agent_i,
    input logic                     absorb_flush_i,
    input logic                     rsp_valid_i,
    input rin_op_e                  rsp_op_i,
    input agent_t                   rsp_agent_i,
    input state_e                   rsp_state_i,
    input logic                     snoop_data_valid_i,
    input agent_t                   snoop_data_agent_i,
    input state_e                   snoop_data_state_i,
    input logic                     rd_done_i,
    input logic                     fill_done_i,
    input logic                     victim_go_i,
    input logic                     victim_refused_i,
    input logic                     victim_done_i,
    input logic                     relk_accept_i,
    input logic                     wr_accept_i,
    input logic                     wr_done_i,
    input logic                     release_accept_i,
    input logic                     name_send_i,
    input logic                     bind_valid_i,
    input done_ack_t                bind_entry_i,
    input logic                     handoff_accept_i,
    input logic                     rd_accept_i,
    input logic                     mw_accept_i,
    input logic                     mw_done_i,
    input wb_t                      mw_done_entry_i,
    input logic                     job_accept_i,
    input logic                     comp_accept_i
);

  `include "sph_assert.svh"
  `include "sph_formal.svh"

  localparam int unsigned AGE_W = 8;

  decide_in_t   decide;
  logic         relk_req;
  logic         wr_req;
  logic         wr_write;
  dir_live_t    live;
  way_t         way;
  logic         wr_handoff;
  logic         way_valid;
  logic         release_req;
  logic         ack_named;
  done_ack_t    entry;
  logic         handoff_req;
  logic         rd_req;
  logic         rd_drop;
  logic         mw_req;
  line_modify_e mw_modify;
  logic         mw_full;
  logic         io_write;
  logic         mw_stash;
  logic         stash_end_req;
  wb_t          stash_end_entry;
  logic         stash_accepted;
  logic         stash_declined;
  logic         job_req;
  snp_job_t     job;
  logic         comp_req;
  comp_req_t    comp;
  trk_err_t     err;
  line_addr_t   line;
  txn_t         txn;
  logic         free;
  logic         spec_dropped;

  sph_tracker #(
      .ID(0)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_req_i       (alloc_req_i),
      .spec_issued_i     (spec_issued_i),
      .decide_o          (decide),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_victim_i   (lookup_victim_i),
      .decision_i        (decision_i),
      .wake_i            (wake_i),
      .absorb_valid_i    (absorb_valid_i),
      .absorb_agent_i    (absorb_agent_i),
      .absorb_flush_i    (absorb_flush_i),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_op_i          (rsp_op_i),
      .rsp_agent_i       (rsp_agent_i),
      .rsp_state_i       (rsp_state_i),
      .snoop_data_valid_i(snoop_data_valid_i),
      .snoop_data_agent_i(snoop_data_agent_i),
      .snoop_data_state_i(snoop_data_state_i),
      .rd_done_i         (rd_done_i),
      .fill_done_i       (fill_done_i),
      .victim_go_i       (victim_go_i),
      .victim_refused_i  (victim_refused_i),
      .victim_done_i     (victim_done_i),
      .relk_req_o        (relk_req),
      .relk_accept_i     (relk_accept_i),
      .wr_req_o          (wr_req),
      .wr_write_o        (wr_write),
      .live_o            (live),
      .way_o             (way),
      .wr_accept_i       (wr_accept_i),
      .wr_done_i         (wr_done_i),
      .wr_handoff_o      (wr_handoff),
      .way_valid_o       (way_valid),
      .release_req_o     (release_req),
      .release_accept_i  (release_accept_i),
      .ack_named_o       (ack_named),
      .name_send_i       (name_send_i),
      .bind_valid_i      (bind_valid_i),
      .bind_entry_i      (bind_entry_i),
      .entry_o           (entry),
      .handoff_req_o     (handoff_req),
      .handoff_accept_i  (handoff_accept_i),
      .rd_req_o          (rd_req),
      .rd_accept_i       (rd_accept_i),
      .rd_drop_o         (rd_drop),
      .mw_req_o          (mw_req),
      .mw_modify_o       (mw_modify),
      .mw_full_o         (mw_full),
      .mw_accept_i       (mw_accept_i),
      .mw_done_i         (mw_done_i),
      .mw_done_entry_i   (mw_done_entry_i),
      .io_write_o        (io_write),
      .mw_stash_o        (mw_stash),
      .stash_end_req_o   (stash_end_req),
      .stash_end_accept_i(1'b0),
      .stash_end_entry_o (stash_end_entry),
      .stash_accepted_o  (stash_accepted),
      .stash_declined_o  (stash_declined),
      .job_req_o         (job_req),
      .job_o             (job),
      .job_accept_i      (job_accept_i),
      .comp_req_o        (comp_req),
      .comp_o            (comp),
      .comp_accept_i     (comp_accept_i),
      .err_o             (err),
      .data_owed_o       (),
      .line_o            (line),
      .txn_o             (txn),
      .free_o            (free),
      .spec_dropped_o    (spec_dropped)
  );

  logic [31:0] broken;
  logic [AGE_W-1:0] age;
  logic [AGE_W-1:0] segment_age;
  logic [AGE_W-1:0] rounds;
  logic late;

  sph_tb_tracker_check #(
      .AGE_W(AGE_W)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .count_i           (1'b1),
      .terms_i           (PROOF_TERMS),
      .stray_agents_i    ('0),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_req_i       (alloc_req_i),
      .spec_issued_i     (spec_issued_i),
      .read_needed_i     (decide.read_needed),
      .lookup_valid_i    (lookup_valid_i),
      .lookup_victim_i   (lookup_victim_i),
      .decision_i        (decision_i),
      .wake_i            (wake_i[line_bank(line)]),
      .absorb_valid_i    (absorb_valid_i),
      .absorb_agent_i    (absorb_agent_i),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_op_i          (rsp_op_i),
      .rsp_agent_i       (rsp_agent_i),
      .snoop_data_valid_i(snoop_data_valid_i),
      .snoop_data_agent_i(snoop_data_agent_i),
      .rd_done_i         (rd_done_i),
      .fill_done_i       (fill_done_i),
      .victim_go_i       (victim_go_i),
      .victim_refused_i  (victim_refused_i),
      .victim_done_i     (victim_done_i),
      .relk_req_i        (relk_req),
      .relk_accept_i     (relk_accept_i),
      .wr_req_i          (wr_req),
      .wr_accept_i       (wr_accept_i),
      .wr_done_i         (wr_done_i),
      .release_req_i     (release_req),
      .release_accept_i  (release_accept_i),
      .name_send_i       (name_send_i),
      .bind_valid_i      (bind_valid_i),
      .handoff_req_i     (handoff_req),
      .handoff_accept_i  (handoff_accept_i),
      .rd_req_i          (rd_req),
      .rd_accept_i       (rd_accept_i),
      .mw_req_i          (mw_req),
      .mw_accept_i       (mw_accept_i),
      .mw_done_i         (mw_done_i),
      .job_req_i         (job_req),
      .job_i             (job),
      .job_accept_i      (job_accept_i),
      .comp_req_i        (comp_req),
      .comp_i            (comp),
      .comp_accept_i     (comp_accept_i),
      .free_i            (free),
      .let_go_i          (u_dut.let_go),
      .broken_o          (broken),
      .age_o             (age),
      .segment_age_o     (segment_age),
      .rounds_o          (rounds),
      .late_o            (late)
  );

  // Agent numbers name one of the three agents
  logic agents_known;

  // The stash is tied off: no request asks for one, no plan has one, and no
  // agent sends a stash accept. The tracker check judges a stash's plan and
  // bound but not its answer and fill, so the proofs cover unstashed
  // transactions only.
  logic unstashed;

  assign unstashed = !alloc_req_i.stash && !decision_i.stash_go && !decision_i.stash_whole &&
      !(rsp_valid_i && rsp_op_i == RIN_STASH_ACCEPT);

  assign agents_known = int'(alloc_req_i.agent) < NUM_AGENTS &&
      int'(absorb_agent_i) < NUM_AGENTS && int'(rsp_agent_i) < NUM_AGENTS &&
      int'(snoop_data_agent_i) < NUM_AGENTS && int'(decision_i.snooped_owner) < NUM_AGENTS &&
      int'(decision_i.live.owner) < NUM_AGENTS;

  // A free tracker's control state is its reset state, and nothing is owed to
  // it. Requests, ways, plans and the error causes are left out, because each
  // is loaded before it is used or does not act on the tracker's progress.
  logic clean;
  logic idle;
  logic stash_clean;

  assign stash_clean = !u_dut.u_plan.u_stash.go_q && !u_dut.u_plan.u_stash.whole_q &&
      !u_dut.u_plan.u_stash.in_plan_q && !u_dut.u_plan.u_stash.pending_q &&
      !u_dut.u_plan.u_stash.sent_q && !u_dut.u_plan.u_stash.owed_q &&
      !u_dut.u_plan.u_stash.accepted_q && !u_dut.u_plan.u_stash.declined_q &&
      !u_dut.u_plan.u_stash.fill_sent_q && !u_dut.u_plan.u_stash.entry_valid_q;

  assign clean = free && int'(u_dut.state_q) == 0 && int'(u_dut.in_state_q) == 1 &&
      !u_dut.comp_pending_q && !u_dut.comp_sent_q && !u_dut.fill_pending_q &&
      !u_dut.wake_latched_q && !u_dut.rewrite_q && !u_dut.written_live_q &&
      u_dut.u_plan.live_q == '0 && !u_dut.u_plan.deferred_q && !u_dut.u_plan.job_a_valid_q &&
      !u_dut.u_plan.job_b_valid_q && !u_dut.u_plan.comp_needed_q &&
      u_dut.u_plan.data_src_q == SRC_NONE && !u_dut.u_plan.owner_snooped_q &&
      !u_dut.u_plan.forward_shared_q && !u_dut.u_plan.owner_keeps_q &&
      !u_dut.u_plan.mw_needed_q && u_dut.u_plan.modify_q == MODIFY_NONE &&
      u_dut.u_plan.u_collect.owed_q == '0 &&
      !u_dut.u_slot.flush_seen_q && u_dut.u_slot.flush_delay_q == '0 &&
      u_dut.u_slot.flush_kept_q == '0 && !u_dut.u_slot.link_data_q &&
      !u_dut.u_slot.read_outstanding_q && !u_dut.u_slot.read_tainted_q &&
      !u_dut.u_slot.mem_valid_q && !u_dut.u_slot.rd_pending_q && !u_dut.u_slot.rd_drop_q &&
      !u_dut.u_slot.taken_q && !u_dut.u_slot.spec_q && !u_dut.u_slot.read_is_spec_q &&
      !u_dut.u_slot.spec_used_q &&
      !u_dut.u_name.due_q && !u_dut.u_name.ack_named_q && !u_dut.u_name.entry_valid_q &&
      !u_dut.u_name.done_ack_seen_q &&
      !u_dut.u_victim.victim_q && !u_dut.u_victim.victim_done_q && !u_dut.u_victim.go_seen_q &&
      !u_dut.u_victim.refused_seen_q &&
      u_dut.u_plan.u_absorb.absorbed_q == '0 && u_dut.u_plan.u_absorb.absorbed_count_q == '0 &&
      u_dut.u_plan.u_absorb.evicted_owed_q == '0 && stash_clean;

  assign idle = u_check.owing_q == '0 && !u_check.read_out_q && !u_check.mw_out_q &&
      !u_check.wr_out_q && !u_check.lookup_wait_q && !u_check.wake_wait_q &&
      !u_check.victim_wait_q && !u_check.victim_read_q && !u_check.ack_due_q &&
      !u_check.fill_due_q && !u_check.first_lookup_q && u_check.relk_age_q == '0 && u_check.job_age_q == '0 &&
      u_check.comp_age_q == '0 && u_check.rd_age_q == '0 && u_check.mw_age_q == '0 &&
      u_check.wr_age_q == '0 && u_check.release_age_q == '0 && u_check.handoff_age_q == '0;

  // The state decode is one-hot, so a relook is asked for only in the relook
  // state. At a relook nothing has been planned, snooped, completed or
  // written that the next lookup could still be waiting for
  logic relook_clean;
  logic relook_idle;

  assign relook_clean = int'(u_dut.state_q) == 5 && int'(u_dut.in_state_q) == 32 && !free &&
      !u_dut.comp_pending_q && !u_dut.comp_sent_q && !u_dut.fill_pending_q &&
      !u_dut.rewrite_q && !u_dut.written_live_q &&
      !u_dut.u_plan.deferred_q && u_dut.u_plan.u_collect.owed_q == '0 &&
      !u_dut.u_slot.taken_q && !u_dut.u_slot.spec_used_q && !u_dut.u_slot.rd_pending_q &&
      !u_dut.u_name.due_q && !u_dut.u_name.ack_named_q && !u_dut.u_name.entry_valid_q &&
      !u_dut.u_name.done_ack_seen_q &&
      !u_dut.u_victim.victim_q && !u_dut.u_victim.victim_done_q && !u_dut.u_victim.go_seen_q &&
      !u_dut.u_victim.refused_seen_q && u_dut.u_plan.u_absorb.evicted_owed_q == '0 && stash_clean;

  assign relook_idle = u_check.owing_q == '0 && !u_check.mw_out_q && !u_check.wr_out_q &&
      !u_check.lookup_wait_q && !u_check.wake_wait_q && !u_check.victim_wait_q &&
      !u_check.victim_read_q && !u_check.ack_due_q && !u_check.fill_due_q &&
      !u_check.name_due_q && !u_check.named_q && !u_check.first_lookup_q && !u_check.let_go_q &&
      u_check.job_age_q == '0 && u_check.comp_age_q == '0 && u_check.rd_age_q == '0 &&
      u_check.mw_age_q == '0 && u_check.wr_age_q == '0 && u_check.release_age_q == '0 &&
      u_check.handoff_age_q == '0;

  // The port model's request and read agree with the tracker's. In the slot,
  // kept flush data is on its way in, a read in flight never meets valid
  // memory data, and until the completion is taken the drop flag follows the
  // slot's link data and the plan's source. The agent that owes the done-ack
  // is the one loaded with the request.
  logic consistent;

  assign consistent = u_check.read_out_q == u_dut.u_slot.read_outstanding_q &&
      (free || u_check.req_q == u_dut.req_q) &&
      (free || u_dut.owing_agent_q == ((u_dut.req_q.op inside {HOP_IO_READ, HOP_IO_WRITE}) ?
                                       u_dut.req_q.stash_target : u_dut.req_q.agent)) &&
      (!u_dut.u_slot.flush_seen_q || u_dut.u_slot.link_data_q ||
       u_dut.u_slot.flush_kept_q != '0) &&
      (u_dut.u_slot.flush_kept_q & ~u_dut.u_slot.flush_delay_q) == '0 &&
      !(u_dut.u_slot.read_outstanding_q && u_dut.u_slot.mem_valid_q) &&
      (u_dut.u_slot.taken_q || u_dut.u_slot.rd_drop_q == (u_dut.u_slot.flush_seen_q ||
       u_dut.u_slot.link_data_q || u_dut.u_plan.data_src_q == SRC_RECALL));

  // Bounds of the proof's latencies
  localparam cycles_t ROUND_BOUND = round_bound(PROOF_TERMS);
  localparam cycles_t RUN_BOUND = run_bound(PROOF_TERMS, NUM_AGENTS);

  logic round_late;
  logic run_late;

  assign round_late = relk_accept_i && cycles_t'(segment_age) > ROUND_BOUND;
  assign run_late = !free && cycles_t'(segment_age) >= RUN_BOUND;

  `SPH_ASSERT(round_bound_a, !round_late, clk_i, rst_ni)
  `SPH_ASSERT(run_bound_a, !run_late, clk_i, rst_ni)

  // Plans seen in the current segment, for the covers: a recover answered by
  // every agent, and a kill-all that waits for counted holders
  logic recover_seen_q;
  logic count_seen_q;
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recover_seen_q <= 1'b0;
      count_seen_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= !free;
      if (alloc_valid_i || relk_accept_i) begin
        recover_seen_q <= 1'b0;
        count_seen_q <= 1'b0;
      end else if (lookup_valid_i && !decision_i.park) begin
        recover_seen_q <= recover_seen_q || (decision_i.job_a_valid &&
            decision_i.job_a_op == SNP_RECOVER && decision_i.job_a_targets == '1);
        count_seen_q <= count_seen_q || (decision_i.job_a_valid &&
            decision_i.job_a_op == SNP_KILL_ALL && decision_i.holders_needed != '0 &&
            $countones(decision_i.job_a_targets) >= 2);
      end
    end
  end

  logic freed;

  assign freed = free && busy_q;

`ifdef FORMAL
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) start_q <= 1'b0;

`ifdef TRACKER_BOUND
  // Each lookup's segment from its start: an allocation of a free tracker or a
  // relook taken, from any state that the invariants allow
  always_comb begin
    assume (rst_ni);
    assume (agents_known);
    assume (unstashed);
    assume (broken == '0);
    if (start_q) begin
      assume ((clean && idle && consistent && alloc_valid_i) ||
              (relook_clean && relook_idle && consistent && relk_accept_i));
    end else begin
`ifdef TRACKER_REACH
      cover (freed && cycles_t'(segment_age) >= RUN_BOUND - 12);
      cover (relk_accept_i && cycles_t'(segment_age) >= ROUND_BOUND - 2);
      cover (freed && recover_seen_q);
      cover (freed && count_seen_q);
      cover (int'(u_dut.state_q) == 10 && u_dut.rewrite_q && wr_done_i);
`else
      assert (!round_late);
      assert (!run_late);
`endif
    end
  end
`else
  `SPH_FORMAL_RESET_ONCE(clk_i, rst_ni)

  always_comb begin
    if (rst_ni) begin
      assume (agents_known);
      assume (unstashed);
      assume (broken == '0);
      assert ($countones(u_dut.in_state_q) == 1 && u_dut.in_state_q[u_dut.state_q]);
      assert (!free || (clean && idle));
      assert (int'(u_dut.state_q) != 5 || (relook_clean && relook_idle));
      assert (consistent);
    end
  end
`endif
`endif

endmodule
