// Stash phase of a tracker's I/O write. The decision plans it, the stash snoop
// goes to the target once the plan's own jobs are out and the target owes no
// first-phase answer, and the target's accept or decline is taken here rather
// than by the answer collector. Once the merged line is in the write-back
// buffer, an accept sends the fill from the write-back entry and a decline
// ends the entry's stash.
module sph_tracker_stash
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      clear_i,
    input logic      load_i,
    // Only the stash fields and the first job are read
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t decision_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // First-phase answers still owed
    input agent_vec_t owed_i,

    // Snoop jobs: the plan's, and the stash snoop when the plan's are out
    input  logic     plan_job_valid_i,
    input  snp_job_t plan_job_i,
    input  logic     job_accept_i,
    output logic     job_req_o,
    output snp_job_t job_o,

    // Answers. Those taken by the stash phase do not reach the plan.
    input  logic    rsp_valid_i,
    input  rin_op_e rsp_op_i,
    input  agent_t  rsp_agent_i,
    input  state_e  rsp_state_i,
    output logic    rsp_valid_o,
    output logic    rsp_error_o,
    output logic    accepted_o,
    output logic    declined_o,

    // Write-back entry of the merged line
    input logic mw_done_i,
    input wb_t  mw_done_entry_i,

    // Stash phase, after the memory write is done
    input  logic      phase_i,
    input  comp_req_t plan_comp_i,
    input  logic      comp_accept_i,
    output logic      comp_req_o,
    output comp_req_t comp_o,
    input  logic      fill_acked_i,
    output logic      owner_load_o,
    output logic      end_req_o,
    input  logic      end_accept_i,
    output wb_t       end_entry_o,
    output logic      done_o,

    output logic   go_o,
    output logic   whole_o,
    output logic   fill_owed_o,
    output agent_t target_o
);

  `include "sph_assert.svh"

  logic go_q, go_d;
  logic whole_q, whole_d;
  agent_t target_q, target_d;
  agent_vec_t target_bit_q, target_bit_d;
  logic in_plan_q, in_plan_d;
  logic pending_q, pending_d;
  logic sent_q, sent_d;
  logic owed_q, owed_d;
  logic accepted_q, accepted_d;
  logic declined_q, declined_d;
  logic fill_sent_q, fill_sent_d;
  logic entry_valid_q, entry_valid_d;
  wb_t entry_q, entry_d;

  logic sent;
  logic target_owes;
  logic stash_job_next;
  logic take;
  logic accept;
  logic decline;
  snp_job_t stash_job;
  comp_req_t fill;

  // The plan sends the stash snoop itself when it is its only job
  assign sent = sent_q || (in_plan_q && !plan_job_valid_i);

  // The target is also kept one-hot, so that whether it still owes is an AND
  // and an OR from flops rather than a mux on the stash snoop's request path
  assign target_owes = (owed_i & target_bit_q) != '0;

  // An answer from the target is the stash answer only once the target owes
  // no first-phase answer, because the stash snoop never goes before that
  assign take = rsp_valid_i && owed_q && sent && !target_owes && (rsp_agent_i == target_q) &&
      (rsp_op_i inside {RIN_SNOOP_ACK, RIN_STASH_ACCEPT});
  assign accept = take && (rsp_op_i == RIN_STASH_ACCEPT);
  assign decline = take && (rsp_op_i == RIN_SNOOP_ACK);

  assign stash_job_next = pending_q && !plan_job_valid_i;
  assign job_req_o = stash_job_next && !target_owes;
  assign comp_req_o = phase_i && accepted_q && !fill_sent_q;

  always_comb begin
    go_d = go_q;
    whole_d = whole_q;
    target_d = target_q;
    target_bit_d = target_bit_q;
    in_plan_d = in_plan_q;
    pending_d = pending_q && !(job_req_o && job_accept_i);
    sent_d = sent || (job_req_o && job_accept_i);
    owed_d = owed_q && !take;
    accepted_d = accepted_q || accept;
    declined_d = declined_q || decline;
    fill_sent_d = fill_sent_q || (comp_req_o && comp_accept_i);
    entry_valid_d = entry_valid_q || (go_q && mw_done_i);
    entry_d = (go_q && mw_done_i) ? mw_done_entry_i : entry_q;

    // Plan
    if (load_i) begin
      go_d = decision_i.stash_go;
      whole_d = decision_i.stash_whole;
      target_d = decision_i.stash_target;
      target_bit_d = agent_vec_t'(1) << decision_i.stash_target;
      in_plan_d = decision_i.stash_go && decision_i.job_a_valid &&
          (decision_i.job_a_op == SNP_STASH);
      pending_d = decision_i.stash_go && !in_plan_d;
      owed_d = decision_i.stash_go;
    end

    // Free
    if (clear_i) begin
      go_d = 1'b0;
      whole_d = 1'b0;
      in_plan_d = 1'b0;
      pending_d = 1'b0;
      sent_d = 1'b0;
      owed_d = 1'b0;
      accepted_d = 1'b0;
      declined_d = 1'b0;
      fill_sent_d = 1'b0;
      entry_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= 1'b0;
      whole_q <= 1'b0;
      target_q <= '0;
      target_bit_q <= agent_vec_t'(1);
      in_plan_q <= 1'b0;
      pending_q <= 1'b0;
      sent_q <= 1'b0;
      owed_q <= 1'b0;
      accepted_q <= 1'b0;
      declined_q <= 1'b0;
      fill_sent_q <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_q <= '0;
    end else begin
      go_q <= go_d;
      whole_q <= whole_d;
      target_q <= target_d;
      target_bit_q <= target_bit_d;
      in_plan_q <= in_plan_d;
      pending_q <= pending_d;
      sent_q <= sent_d;
      owed_q <= owed_d;
      accepted_q <= accepted_d;
      declined_q <= declined_d;
      fill_sent_q <= fill_sent_d;
      entry_valid_q <= entry_valid_d;
      entry_q <= entry_d;
    end
  end

  // Stash snoop and fill, formed from the plan's job and completion
  always_comb begin
    stash_job = plan_job_i;
    stash_job.op = SNP_STASH;
    stash_job.targets = target_bit_q;

    fill = plan_comp_i;
    fill.kind = COMP_FILL;
    fill.dst = target_q;
    fill.txn = '0;
    fill.state = ST_E;
    fill.from_wb = 1'b1;
    fill.wb_entry = entry_q;
  end

  // The port reads the job only while we ask, so the stash snoop is picked
  // without waiting for the target's last answer
  assign job_o = stash_job_next ? stash_job : plan_job_i;
  assign comp_o = comp_req_o ? fill : plan_comp_i;

  assign rsp_valid_o = rsp_valid_i && !take;
  assign rsp_error_o = decline && (rsp_state_i != ST_I);
  assign accepted_o = accept;
  assign declined_o = decline;

  // The target is listed as owner from the fill on, so that its eviction
  // after the fill is taken out of the entry as any owner's is
  assign owner_load_o = comp_req_o;
  assign end_req_o = phase_i && declined_q;
  assign end_entry_o = entry_q;
  assign done_o = phase_i && ((accepted_q && fill_sent_q && fill_acked_i) ||
                              (declined_q && end_accept_i));

  assign go_o = go_q;
  assign whole_o = whole_q;
  assign fill_owed_o = accepted_q;
  assign target_o = target_q;

  // Handshakes and invariants
  `SPH_ASSERT(load_not_at_clear_a, !(load_i && clear_i), clk_i, rst_ni)
  `SPH_ASSERT(
      first_with_plan_a,
      (load_i && decision_i.stash_go) |-> (decision_i.stash_with_first == !decision_i.owed[decision_i.stash_target]),
      clk_i, rst_ni)
  `SPH_ASSERT(stash_only_with_go_a, (pending_q || owed_q || in_plan_q) |-> go_q, clk_i, rst_ni)
  `SPH_ASSERT(one_stash_snoop_a, (job_req_o && job_accept_i) |-> !sent_q, clk_i, rst_ni)
  `SPH_ASSERT(one_answer_a, take |-> !(accepted_q || declined_q), clk_i, rst_ni)
  `SPH_ASSERT(accept_or_decline_a, !(accepted_q && declined_q), clk_i, rst_ni)
  `SPH_ASSERT(phase_with_go_a, phase_i |-> (go_q && entry_valid_q), clk_i, rst_ni)
  `SPH_ASSERT(fill_after_accept_a, comp_req_o |-> (accepted_q && entry_valid_q && owed_i == '0),
              clk_i, rst_ni)
  `SPH_ASSERT(one_fill_a, (comp_accept_i && comp_req_o) |-> !fill_sent_q, clk_i, rst_ni)
  `SPH_ASSERT(end_after_decline_a, end_req_o |-> (declined_q && entry_valid_q && !accepted_q),
              clk_i, rst_ni)
  `SPH_ASSERT(end_when_asked_a, end_accept_i |-> end_req_o, clk_i, rst_ni)
  `SPH_ASSERT(done_after_answer_a, done_o |-> !owed_q, clk_i, rst_ni)
  `SPH_ASSERT(free_after_stash_a,
              clear_i |-> !(owed_q || pending_q || (accepted_q && !fill_sent_q)), clk_i, rst_ni)
  `SPH_ASSERT(one_entry_a, (go_q && mw_done_i) |-> !entry_valid_q, clk_i, rst_ni)
  `SPH_ASSERT(target_bit_a, target_bit_q == (agent_vec_t'(1) << target_q), clk_i, rst_ni)

endmodule
