// A tracker's plan and its live copy of the directory entry. Both are loaded
// from the decision, and the snoop answers then change them: an owner that
// forwarded may stay as a sharer, and an owner with no copy left turns the fill
// over to memory. Absorbed evictions are taken out of the live entry last, so
// the entry written back to the snoop filter sees every change of the cycle.
// The stash phase of an I/O write shares the plan's snoop and completion
// requests, and makes the target the owner when its fill goes.
module sph_tracker_plan
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
#(
    parameter int unsigned ID = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Decision, go of a held miss, free
    input logic      decide_i,
    input logic      victim_i,
    input logic      go_i,
    // Parking and the decision's error stay with the tracker
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t decision_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      clear_i,

    // Snoop jobs and the completion
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_req_t  req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hid_t      ack_hid_i,
    input  logic      job_accept_i,
    output logic      job_valid_o,
    output snp_job_t  job_o,
    output logic      job_forward_o,
    output comp_req_t comp_o,

    // Answers
    input  logic    rsp_valid_i,
    input  rin_op_e rsp_op_i,
    input  agent_t  rsp_agent_i,
    input  state_e  rsp_state_i,
    input  logic    snoop_data_valid_i,
    input  agent_t  snoop_data_agent_i,
    input  state_e  snoop_data_state_i,
    input  logic    done_ack_now_i,
    input  logic    recall_empty_i,
    output logic    data_expected_o,
    output logic    rsp_error_o,
    output logic    data_error_o,

    // Absorbed evictions, collected before the plan for the decision and
    // applied to the live entry after it. The live and edit flags are those of
    // a tracker that loads no plan in this cycle.
    input  logic       absorb_valid_i,
    input  agent_t     absorb_agent_i,
    input  logic       waiting_i,
    output agent_vec_t absorbed_o,
    output agent_cnt_t absorbed_count_o,
    output logic       absorb_live_o,
    output logic       absorb_edit_o,
    output logic       absorb_error_o,

    output agent_vec_t owed_o,
    output agent_vec_t owed_now_o,
    output agent_vec_t data_owed_o,
    output logic       needed_in_o,
    output logic       all_in_o,

    output way_t         way_o,
    output logic         way_valid_o,
    output logic         write_entry_o,
    input  logic         written_i,
    output dir_live_t    live_o,
    output logic         comp_needed_o,
    output comp_kind_e   comp_kind_o,
    output data_src_e    data_src_o,
    output data_src_e    data_src_next_o,
    output logic         owner_snooped_o,
    output logic         mem_write_o,
    output line_modify_e modify_o,

    // Stash phase, after the memory write is done
    input  logic mw_done_i,
    input  wb_t  mw_done_entry_i,
    input  logic stash_phase_i,
    input  logic comp_accept_i,
    input  logic fill_acked_i,
    output logic stash_job_req_o,
    output logic stash_comp_req_o,
    output logic stash_end_req_o,
    input  logic stash_end_accept_i,
    output wb_t  stash_end_entry_o,
    output logic stash_done_o,
    output logic stash_go_o,
    output logic stash_whole_o,
    output logic stash_fill_owed_o,
    output logic stash_accepted_o,
    output logic stash_declined_o
);

  `include "sph_assert.svh"

  // Snoop filter way and entry
  way_t way_q, way_d;
  logic way_valid_q, way_valid_d;
  logic write_entry_q, write_entry_d;
  dir_live_t live_q, live_d;
  dir_live_t live;
  dir_live_t answered;
  dir_live_t counted;
  logic wide;
  logic deferred_q;
  // Kind and owner as loaded
  /* verilator lint_off UNUSEDSIGNAL */
  dir_live_t removed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic removed_owner_valid_q;
  agent_vec_t removed_sharers_q;
  agent_cnt_t removed_count_q;
  logic removed_sharer_q;
  logic sharer_dropped;
  agent_cnt_t loaded_count;

  // Plan
  logic job_a_valid_q, job_a_valid_d;
  snp_op_e job_a_op_q, job_a_op_d;
  agent_vec_t job_a_targets_q, job_a_targets_d;
  logic job_b_valid_q, job_b_valid_d;
  snp_op_e job_b_op_q, job_b_op_d;
  agent_vec_t job_b_targets_q, job_b_targets_d;
  logic comp_needed_q, comp_needed_d;
  comp_kind_e comp_kind_q, comp_kind_d;
  state_e grant_q, grant_d;
  data_src_e data_src_q, data_src_d;
  logic owner_snooped_q, owner_snooped_d;
  agent_t snooped_owner_q, snooped_owner_d;
  logic forward_shared_q, forward_shared_d;
  logic owner_keeps_q, owner_keeps_d;
  logic mw_needed_q, mw_needed_d;
  line_modify_e modify_q, modify_d;

  logic       load;
  logic       collect_load;
  logic       held_recover;
  agent_vec_t collect_owed;
  logic       rsp_answer;
  logic       rsp_expected;
  logic       owner_answer;
  logic       owner_evicted;
  logic       copy_evicted;
  logic       data_expected;
  logic       data_expected_held;
  agent_vec_t owed;
  agent_vec_t data_from;
  agent_vec_t data_owed_q, data_owed_d;
  agent_vec_t forward_from;
  agent_vec_t forward_owed_q, forward_owed_d;
  logic       forward_stray;
  logic       rsp_error;
  logic       data_error;
  logic       owner_clear;
  logic       sharer_add;
  logic       unlisted;

  // Absorbed evictions
  logic       evict_valid;
  logic       evict_owes;
  agent_vec_t evicted_owed;
  logic       absorb_live;
  logic       absorb_held;
  logic       absorb_listed;
  logic       absorb_edit;

  // Stash phase
  logic       rsp_valid;
  logic       stash_rsp_error;
  logic       owner_load;
  agent_t     stash_target;
  snp_job_t   plan_job;
  comp_req_t  plan_comp;

  assign load = decide_i && !decision_i.park;

  // A held miss has no snoops, or a recover broadcast when its set has a
  // retired way, so its answer plan is rebuilt from the loaded job at go
  assign held_recover = job_a_valid_q && (job_a_op_q == SNP_RECOVER);
  assign collect_load = (load && !victim_i) || go_i;
  assign collect_owed = go_i ? (held_recover ? '1 : '0) : decision_i.owed;
  // A forward-done is an answer only from a forward target
  assign forward_stray = rsp_valid && (rsp_op_i == RIN_FWD_DONE) && !forward_owed_q[rsp_agent_i];
  assign rsp_answer = rsp_valid &&
      ((rsp_op_i == RIN_SNOOP_ACK) || (rsp_op_i == RIN_FWD_DONE && forward_owed_q[rsp_agent_i]));

  // Only a tracker past its decision and its victim's go has a snooped owner,
  // so the owner's answer is checked against the held owed vector, and the
  // late load select stays off the live entry's path
  assign owner_answer = rsp_answer && owed[rsp_agent_i] && owner_snooped_q &&
      (rsp_agent_i == snooped_owner_q);

  // An owner's eviction can be absorbed in the cycle its forward-done arrives,
  // and the answer must already see it
  assign owner_evicted = evicted_owed[rsp_agent_i] ||
      (absorb_valid_i && owed[absorb_agent_i] && (absorb_agent_i == rsp_agent_i));

  // A copy answer can reach us after the same owner's later flush was set
  // aside for it, so the flush is applied when the copy arrives
  assign copy_evicted = owner_keeps_q && (evicted_owed[snoop_data_agent_i] ||
      (absorb_valid_i && owed[absorb_agent_i] && (absorb_agent_i == snoop_data_agent_i)));

  sph_snoop_collect u_collect (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .load_i              (load && !victim_i),
      .go_i                (go_i),
      .go_owed_i           (held_recover),
      .owed_i              (decision_i.owed),
      .must_i              (decision_i.must),
      .counted_i           (decision_i.counted),
      .holders_needed_i    (decision_i.holders_needed),
      .rsp_valid_i         (rsp_answer),
      .rsp_agent_i         (rsp_agent_i),
      .rsp_holder_i        (rsp_op_i == RIN_SNOOP_ACK && rsp_state_i != ST_I),
      .rsp_expected_o      (rsp_expected),
      .data_valid_i        (snoop_data_valid_i),
      .data_agent_i        (snoop_data_agent_i),
      .data_expected_o     (data_expected),
      .data_expected_held_o(data_expected_held),
      .evict_valid_i       (evict_valid),
      .evict_agent_i       (absorb_agent_i),
      .evict_owes_o        (evict_owes),
      .owed_o              (owed),
      .needed_in_o         (needed_in_o),
      .all_in_o            (all_in_o)
  );

  // Agents whose answer may still be snoop-data. Only recall, copy and
  // recover are answered with data, and the ingress writes a tracker's data
  // slot from no other agent. Any answer of the agent clears its bit, so the
  // vector stays within the owed vector.
  //
  // An agent whose eviction we absorbed has no copy left and answers with
  // snoop-ack I, so its bit clears at the absorb. A copy target is the
  // exception, because it keeps its line and its flush can overtake its copy
  // data. An absorb in the deciding cycle or at a go comes before any snoop
  // reached the agent, so it always clears.
  always_comb begin
    data_from = '0;
    forward_from = '0;
    if (decision_i.job_a_valid &&
        decision_i.job_a_op inside {SNP_RECALL, SNP_COPY, SNP_RECOVER}) begin
      data_from = data_from | decision_i.job_a_targets;
    end
    if (decision_i.job_b_valid &&
        decision_i.job_b_op inside {SNP_RECALL, SNP_COPY, SNP_RECOVER}) begin
      data_from = data_from | decision_i.job_b_targets;
    end
    if (decision_i.job_a_valid && decision_i.job_a_op inside {SNP_FWD_SHARED, SNP_FWD_OWNED}) begin
      forward_from = forward_from | decision_i.job_a_targets;
    end
    if (decision_i.job_b_valid && decision_i.job_b_op inside {SNP_FWD_SHARED, SNP_FWD_OWNED}) begin
      forward_from = forward_from | decision_i.job_b_targets;
    end

    if (go_i) begin
      data_owed_d = held_recover ? ~absorbed_o : '0;
    end else if (load && !victim_i) begin
      data_owed_d = decision_i.owed & data_from & ~absorbed_o;
    end else begin
      data_owed_d = data_owed_q;
    end
    if (rsp_answer) begin
      data_owed_d[rsp_agent_i] = 1'b0;
    end
    if (snoop_data_valid_i) begin
      data_owed_d[snoop_data_agent_i] = 1'b0;
    end
    if (absorb_valid_i && !owner_keeps_q) begin
      data_owed_d[absorb_agent_i] = 1'b0;
    end

    // The owed vector retires a forward target's bit at its answer
    forward_owed_d = forward_owed_q;
    if (load) begin
      forward_owed_d = decision_i.owed & forward_from;
    end else if (clear_i) begin
      forward_owed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_owed_q <= '0;
      forward_owed_q <= '0;
    end else begin
      data_owed_q <= data_owed_d;
      forward_owed_q <= forward_owed_d;
    end
  end

  // The collector counts nothing at a go, so an eviction then is left out
  assign evict_valid = absorb_valid_i && !waiting_i;

  // The answered entry is only kept when no plan loads, and the tracker reads
  // the eviction's effect only past its decision, so both judge it by the
  // held owed vector alone. That keeps the decision's owed vector off the
  // live entry's and the tracker state's paths.
  assign absorb_held = absorb_valid_i &&
      (go_i ? !held_recover : (!waiting_i && !owed[absorb_agent_i]));

  sph_tracker_absorb u_absorb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .valid_i         (absorb_valid_i),
      .agent_i         (absorb_agent_i),
      .waiting_i       (waiting_i),
      .go_i            (go_i),
      .go_owes_i       (held_recover),
      .owes_i          (evict_owes),
      .live_i          (live),
      .absorbed_o      (absorbed_o),
      .absorbed_count_o(absorbed_count_o),
      .evicted_owed_o  (evicted_owed),
      .live_o          (absorb_live),
      .listed_o        (absorb_listed),
      .edit_o          (absorb_edit)
  );

  sph_tracker_stash u_stash (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .load_i          (load),
      .decision_i      (decision_i),
      .owed_i          (owed),
      .plan_job_valid_i(job_a_valid_q || job_b_valid_q),
      .plan_job_i      (plan_job),
      .job_accept_i    (job_accept_i),
      .job_req_o       (stash_job_req_o),
      .job_o           (job_o),
      .rsp_valid_i     (rsp_valid_i),
      .rsp_op_i        (rsp_op_i),
      .rsp_agent_i     (rsp_agent_i),
      .rsp_state_i     (rsp_state_i),
      .rsp_valid_o     (rsp_valid),
      .rsp_error_o     (stash_rsp_error),
      .accepted_o      (stash_accepted_o),
      .declined_o      (stash_declined_o),
      .mw_done_i       (mw_done_i),
      .mw_done_entry_i (mw_done_entry_i),
      .phase_i         (stash_phase_i),
      .plan_comp_i     (plan_comp),
      .comp_accept_i   (comp_accept_i),
      .comp_req_o      (stash_comp_req_o),
      .comp_o          (comp_o),
      .fill_acked_i    (fill_acked_i),
      .owner_load_o    (owner_load),
      .end_req_o       (stash_end_req_o),
      .end_accept_i    (stash_end_accept_i),
      .end_entry_o     (stash_end_entry_o),
      .done_o          (stash_done_o),
      .go_o            (stash_go_o),
      .whole_o         (stash_whole_o),
      .fill_owed_o     (stash_fill_owed_o),
      .target_o        (stash_target)
  );

  // An eviction absorbed in the deciding cycle is taken out of the loaded
  // entry in the next cycle, and every reader sees the entry with it applied.
  // We form that entry in the deciding cycle and register it beside the
  // loaded one, so only a select is left on the late paths.
  assign removed = dir_remove(decision_i.live, absorb_agent_i);

  always_comb begin
    live = live_q;
    if (deferred_q) begin
      live.owner_valid = removed_owner_valid_q;
      live.sharers = removed_sharers_q;
      live.count = removed_count_q;
    end
  end

  // An exact entry that lists more sharers than pointers has entered count
  // mode. We keep only the count from the next cycle on, so a drop absorbed
  // after the decision lowers the count and the entry stays in count mode.
  // The deferred removal clears at most one loaded sharer, so the sharers are
  // counted from the register and that removal is allowed for after the count.
  assign loaded_count = popcount_agents(live_q.sharers);
  assign sharer_dropped = deferred_q && removed_sharer_q;
  assign wide = SF_POINTER_MODE && (live.kind == DIR_EXACT) &&
      (sharer_dropped ? (loaded_count > agent_cnt_t'(MAX_POINTERS + 1)) :
                        (loaded_count > agent_cnt_t'(MAX_POINTERS)));

  always_comb begin
    counted = live;
    counted.kind = DIR_COUNT;
    counted.sharers = '0;
    counted.count = loaded_count - agent_cnt_t'(sharer_dropped);
  end

  always_comb begin
    way_d = decide_i ? decision_i.way : way_q;
    way_valid_d = way_valid_q;
    write_entry_d = write_entry_q;
    job_a_valid_d = job_a_valid_q;
    job_a_op_d = job_a_op_q;
    job_a_targets_d = job_a_targets_q;
    job_b_valid_d = job_b_valid_q;
    job_b_op_d = job_b_op_q;
    job_b_targets_d = job_b_targets_q;
    comp_needed_d = comp_needed_q;
    comp_kind_d = comp_kind_q;
    grant_d = grant_q;
    data_src_d = data_src_q;
    owner_snooped_d = owner_snooped_q;
    snooped_owner_d = snooped_owner_q;
    forward_shared_d = forward_shared_q;
    owner_keeps_d = owner_keeps_q;
    mw_needed_d = mw_needed_q;
    modify_d = modify_q;
    rsp_error = 1'b0;
    data_error = 1'b0;
    owner_clear = 1'b0;
    sharer_add = 1'b0;

    // Plan load
    if (load) begin
      job_a_valid_d = decision_i.job_a_valid;
      job_a_op_d = decision_i.job_a_op;
      job_a_targets_d = decision_i.job_a_targets;
      job_b_valid_d = decision_i.job_b_valid;
      job_b_op_d = decision_i.job_b_op;
      job_b_targets_d = decision_i.job_b_targets;
      comp_needed_d = decision_i.comp_needed;
      comp_kind_d = decision_i.comp_kind;
      grant_d = decision_i.grant;
      data_src_d = decision_i.data_src;
      owner_snooped_d = decision_i.owner_snooped;
      snooped_owner_d = decision_i.snooped_owner;
      forward_shared_d = decision_i.forward_shared;
      owner_keeps_d = decision_i.owner_keeps;
      way_valid_d = decision_i.way_valid;
      write_entry_d = decision_i.write_entry;
      mw_needed_d = decision_i.mem_write;
      modify_d = decision_i.modify;
    end

    // Jobs
    // In the deciding cycle only the first job can go, on the direct path
    if (job_accept_i) begin
      if (job_a_valid_q || decide_i) begin
        job_a_valid_d = 1'b0;
      end else begin
        job_b_valid_d = 1'b0;
      end
    end

    // Snoop answers
    // A stash accept reaches us only when no stash snoop asked for it
    if ((rsp_answer && !rsp_expected) || forward_stray ||
        (rsp_valid && rsp_op_i == RIN_STASH_ACCEPT)) begin
      rsp_error = 1'b1;
    end
    if (owner_answer) begin
      if (rsp_op_i == RIN_FWD_DONE && data_src_q == SRC_FORWARD) begin
        if (forward_shared_q) begin
          if (owner_evicted || rsp_state_i == ST_I) begin
            owner_clear = 1'b1;
          end else if (rsp_state_i == ST_S) begin
            owner_clear = 1'b1;
            sharer_add  = 1'b1;
          end
        end
      end else begin
        // The owner had no copy left, so the home supplies the data
        if (forward_shared_q) begin
          owner_clear = 1'b1;
        end
        if (owner_keeps_q) begin
          owner_clear   = 1'b1;
          write_entry_d = 1'b1;
        end
        if (data_src_q == SRC_FORWARD) begin
          comp_needed_d = 1'b1;
          comp_kind_d   = COMP_FILL;
        end
        data_src_d = SRC_MEMORY;
      end
    end

    // The copy's owner clear reaches only the answered entry, which is kept
    // when no plan loads, so it takes the held expectation
    if (snoop_data_valid_i) begin
      if (!data_expected) begin
        data_error = 1'b1;
      end else begin
        if (!owner_snooped_q && grant_q != ST_M && snoop_data_state_i inside {ST_M, ST_O}) begin
          mw_needed_d = 1'b1;
        end
        if (copy_evicted) begin
          write_entry_d = 1'b1;
        end
      end
      if (data_expected_held && copy_evicted) begin
        owner_clear = 1'b1;
      end
    end

    if (recall_empty_i) begin
      data_src_d = SRC_MEMORY;
    end

    if (rsp_valid_i && rsp_op_i == RIN_DONE_ACK) begin
      rsp_error = !done_ack_now_i;
    end

    // Live entry
    // No answer can arrive in the deciding cycle, so the answers change only
    // the entry already held, and the decision's entry goes straight into the
    // register.
    answered = wide ? counted : live;
    if (owner_load) begin
      answered = '0;
      answered.kind = DIR_EXACT;
      answered.owner_valid = 1'b1;
      answered.owner = stash_target;
    end
    if (owner_clear) begin
      answered.owner_valid = 1'b0;
    end
    if (sharer_add) begin
      if (live.kind == DIR_COUNT) begin
        answered.count = live.count + 1'b1;
      end else begin
        answered.sharers[rsp_agent_i] = 1'b1;
      end
    end
    if (absorb_held) begin
      answered = dir_remove(answered, absorb_agent_i);
    end
    live_d = load ? decision_i.live : answered;

    // Nothing is listed once an atomic or I/O access has its plan, so any drop
    // then comes from an agent that held no copy. The answered entry's terms
    // are written out so that the late answer flags pass few gates.
    if (load) begin
      unlisted = (decision_i.live.kind inside {DIR_EXACT, DIR_INVALID}) &&
          !decision_i.live.sharers[absorb_agent_i] &&
          !(decision_i.live.owner_valid && decision_i.live.owner == absorb_agent_i);
    end else begin
      unlisted = (live.kind inside {DIR_EXACT, DIR_INVALID}) &&
          !(live.sharers[absorb_agent_i] || (sharer_add && rsp_agent_i == absorb_agent_i)) &&
          !(live.owner_valid && !owner_clear && live.owner == absorb_agent_i);
    end

    // A drop in the deciding cycle is only taken out of the entry a cycle
    // later, and an I/O read plans no write of its own, so the drop must set
    // the write here or the stored entry keeps the dropped agent.
    if (absorb_edit || (load && absorb_live && !unlisted)) begin
      write_entry_d = 1'b1;
    end

    // Free
    if (clear_i) begin
      mw_needed_d = 1'b0;
      modify_d = MODIFY_NONE;
      owner_keeps_d = 1'b0;
      job_a_valid_d = 1'b0;
      job_b_valid_d = 1'b0;
      comp_needed_d = 1'b0;
      data_src_d = SRC_NONE;
      owner_snooped_d = 1'b0;
      forward_shared_d = 1'b0;
      live_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_q <= '0;
      way_valid_q <= 1'b0;
      write_entry_q <= 1'b0;
      live_q <= '0;
      deferred_q <= 1'b0;
      removed_owner_valid_q <= 1'b0;
      removed_sharers_q <= '0;
      removed_count_q <= '0;
      removed_sharer_q <= 1'b0;
      job_a_valid_q <= 1'b0;
      job_a_op_q <= SNP_KILL;
      job_a_targets_q <= '0;
      job_b_valid_q <= 1'b0;
      job_b_op_q <= SNP_KILL;
      job_b_targets_q <= '0;
      comp_needed_q <= 1'b0;
      comp_kind_q <= COMP_FILL;
      grant_q <= ST_I;
      data_src_q <= SRC_NONE;
      owner_snooped_q <= 1'b0;
      snooped_owner_q <= '0;
      forward_shared_q <= 1'b0;
      owner_keeps_q <= 1'b0;
      mw_needed_q <= 1'b0;
      modify_q <= MODIFY_NONE;
    end else begin
      way_q <= way_d;
      way_valid_q <= way_valid_d;
      write_entry_q <= write_entry_d;
      live_q <= live_d;
      deferred_q <= load && absorb_live;
      removed_owner_valid_q <= removed.owner_valid;
      removed_sharers_q <= removed.sharers;
      removed_count_q <= removed.count;
      removed_sharer_q <= (decision_i.live.sharers & ~removed.sharers) != '0;
      job_a_valid_q <= job_a_valid_d;
      job_a_op_q <= job_a_op_d;
      job_a_targets_q <= job_a_targets_d;
      job_b_valid_q <= job_b_valid_d;
      job_b_op_q <= job_b_op_d;
      job_b_targets_q <= job_b_targets_d;
      comp_needed_q <= comp_needed_d;
      comp_kind_q <= comp_kind_d;
      grant_q <= grant_d;
      data_src_q <= data_src_d;
      owner_snooped_q <= owner_snooped_d;
      snooped_owner_q <= snooped_owner_d;
      forward_shared_q <= forward_shared_d;
      owner_keeps_q <= owner_keeps_d;
      mw_needed_q <= mw_needed_d;
      modify_q <= modify_d;
    end
  end

  assign job_valid_o = job_a_valid_q || job_b_valid_q;
  assign plan_job = '{
          hid: hid_t'(ID),
          ack_hid: ack_hid_i,
          op: job_a_valid_q ? job_a_op_q : job_b_op_q,
          targets: job_a_valid_q ? job_a_targets_q : job_b_targets_q,
          line: req_i.line,
          requester: req_i.agent,
          requester_txn: req_i.txn
      };
  assign job_forward_o = decide_i ?
      (decision_i.job_a_valid && (decision_i.job_a_op inside {SNP_FWD_SHARED, SNP_FWD_OWNED})) :
      (job_a_valid_q && (job_a_op_q inside {SNP_FWD_SHARED, SNP_FWD_OWNED}));

  assign data_expected_o = data_expected;
  assign rsp_error_o = rsp_error || stash_rsp_error;
  assign data_error_o = data_error;
  assign absorb_error_o = absorb_live && unlisted;
  assign absorb_live_o = absorb_held;
  assign absorb_edit_o = absorb_held && absorb_listed;
  assign owed_o = owed;
  assign owed_now_o = collect_load ? collect_owed : owed;
  assign data_owed_o = data_owed_q;

  assign way_o = way_q;
  assign way_valid_o = way_valid_q;
  assign write_entry_o = write_entry_q;
  assign live_o = live;
  assign comp_needed_o = comp_needed_q;
  assign comp_kind_o = comp_kind_q;
  assign plan_comp = '{
          tracker: tracker_t'(ID),
          ack_hid: ack_hid_i,
          kind: comp_kind_q,
          dst: req_i.agent,
          txn: req_i.txn,
          state: grant_q,
          line: req_i.line,
          from_wb: 1'b0,
          wb_entry: '0
      };
  assign data_src_o = data_src_q;
  assign data_src_next_o = data_src_d;
  assign owner_snooped_o = owner_snooped_q;
  assign mem_write_o = mw_needed_q;
  assign modify_o = modify_q;

  `SPH_ASSERT(load_not_at_free_a, !(load && clear_i), clk_i, rst_ni)
  `SPH_ASSERT(absorb_held_a, !load |-> (absorb_held == absorb_live && absorb_edit_o == absorb_edit),
              clk_i, rst_ni)
  `SPH_ASSERT(data_owed_within_owed_a, (data_owed_q & ~owed) == '0, clk_i, rst_ni)
  `SPH_ASSERT(live_count_a, popcount_agents(live.sharers) == counted.count, clk_i, rst_ni)
  `SPH_ASSERT(go_after_held_load_a, go_i |-> !decide_i, clk_i, rst_ni)
  `SPH_ASSERT(no_owner_answer_when_deciding_a, decide_i |-> !owner_snooped_q, clk_i, rst_ni)
  `SPH_ASSERT(no_owner_answer_at_go_a, go_i |-> !owner_snooped_q, clk_i, rst_ni)
  // Every answer is in before the entry is written
  `SPH_ASSERT(no_answer_at_write_a, written_i |-> !(owner_clear || sharer_add), clk_i, rst_ni)
  // A held miss plans no snoops but a recover broadcast
  // verilog_format: off
  `SPH_ASSERT(held_plan_simple_a,
              (load && victim_i) |->
                  (!decision_i.job_b_valid && decision_i.counted == '0 &&
                   decision_i.owed == decision_i.must &&
                   decision_i.owed == ((decision_i.job_a_valid &&
                                        decision_i.job_a_op == SNP_RECOVER) ? '1 : '0)),
              clk_i, rst_ni)
  // verilog_format: on

endmodule
