// What one tracker's neighbours must do, and the tracker's hold against its bound
module sph_tb_tracker_check
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
  import sph_tb_bound_pkg::*;
#(
    parameter int unsigned AGE_W = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Cycles that count toward the latencies and the hold, and the latencies
    input logic   count_i,
    input terms_t terms_i,
    // Agents that a test lets answer or done-ack unasked
    input agent_vec_t stray_agents_i,

    input logic      alloc_valid_i,
    input trk_req_t  alloc_req_i,
    input logic      spec_issued_i,
    input logic      read_needed_i,
    input logic      lookup_valid_i,
    input logic      lookup_victim_i,
    input decision_t decision_i,
    input logic      wake_i,

    input logic    absorb_valid_i,
    input agent_t  absorb_agent_i,
    input logic    rsp_valid_i,
    input rin_op_e rsp_op_i,
    input agent_t  rsp_agent_i,
    input logic    snoop_data_valid_i,
    input agent_t  snoop_data_agent_i,
    input logic    rd_done_i,
    input logic    fill_done_i,
    input logic    victim_go_i,
    input logic    victim_refused_i,
    input logic    victim_done_i,

    input logic relk_req_i,
    input logic relk_accept_i,
    input logic wr_req_i,
    input logic wr_accept_i,
    input logic wr_done_i,
    input logic release_req_i,
    input logic release_accept_i,
    input logic name_send_i,
    input logic bind_valid_i,
    input logic handoff_req_i,
    input logic handoff_accept_i,
    input logic rd_req_i,
    input logic rd_accept_i,
    input logic mw_req_i,
    input logic mw_accept_i,
    input logic mw_done_i,
    input logic job_req_i,
    input snp_job_t job_i,
    input logic job_accept_i,
    input logic comp_req_i,
    input comp_req_t comp_i,
    input logic comp_accept_i,
    input logic free_i,
    // The line was let go this cycle, after which nothing is absorbed
    input logic let_go_i,

    output logic [31:0] broken_o,
    output logic [AGE_W-1:0] age_o,
    output logic [AGE_W-1:0] segment_age_o,
    output logic [AGE_W-1:0] rounds_o,
    output logic late_o
);

  `include "sph_assert.svh"

  // The coverage gate counts only the design's lines, so the rules carry no
  // counters
  /* verilator coverage_off */

  typedef logic [AGE_W-1:0] age_t;

  // Rules, one bit each in broken_o
  typedef enum int unsigned {
    R_FREE,
    R_ALLOC,
    R_SPEC,
    R_LOOKUP,
    R_PLAN,
    R_WAKE,
    R_RELOOK,
    R_VICTIM,
    R_VICTIM_DONE,
    R_JOB,
    R_ANSWER,
    R_NAME,
    R_DONE_ACK,
    R_COMP,
    R_FILL,
    R_READ,
    R_READ_DONE,
    R_MEM_WRITE,
    R_MEM_WRITE_DONE,
    R_SF_WRITE,
    R_SF_WRITE_DONE,
    R_RELEASE,
    R_HANDOFF,
    R_EVICT
  } rule_e;

  function automatic age_t older(age_t age, logic counted);
    return (counted && age != '1) ? age + 1'b1 : age;
  endfunction

  function automatic logic due(age_t age, cycles_t limit);
    return cycles_t'(age) >= limit;
  endfunction

  // Answer kinds by snoop, as the agent rules give them
  function automatic logic answers(snp_op_e snoop, rin_op_e answer);
    unique case (answer)
      RIN_SNOOP_ACK: return 1'b1;
      RIN_FWD_DONE: return snoop inside {SNP_FWD_SHARED, SNP_FWD_OWNED};
      RIN_STASH_ACCEPT: return snoop == SNP_STASH;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic takes_data(snp_op_e snoop);
    return snoop inside {SNP_RECALL, SNP_RECOVER, SNP_COPY};
  endfunction

  // A legal plan: the answers owed are exactly the agents snooped, each by
  // one job, and every completion has a source of data. A stash snoop in the
  // first job goes to the stashed write's target alone, and its answer is
  // not among the first phase's.
  function automatic logic legal_plan(trk_req_t req, decision_t plan, logic victim);
    agent_vec_t targets;
    logic stash_job;
    logic legal;
    stash_job = plan.job_a_valid && plan.job_a_op == SNP_STASH;
    targets = (plan.job_a_valid && !stash_job ? plan.job_a_targets : '0) |
        (plan.job_b_valid ? plan.job_b_targets : '0);
    legal = plan.owed == targets;
    legal &= !stash_job || (req.op == HOP_IO_WRITE && req.stash &&
        plan.job_a_targets == (agent_vec_t'(1) << req.stash_target) && (targets & plan.job_a_targets) == '0);
    legal &= !(plan.job_a_valid && plan.job_b_valid && (plan.job_a_targets & plan.job_b_targets) != '0);
    legal &= (plan.must & ~plan.owed) == '0 && (plan.counted & ~plan.owed) == '0;
    legal &= !plan.owner_snooped || plan.owed[plan.snooped_owner];
    legal &= (plan.data_src != SRC_FORWARD) || (plan.owner_snooped && !plan.comp_needed &&
        plan.job_a_valid && plan.job_a_op inside {SNP_FWD_SHARED, SNP_FWD_OWNED} &&
        plan.job_a_targets == (agent_vec_t'(1) << plan.snooped_owner));
    legal &= !plan.comp_needed || plan.comp_kind == COMP_UPGRADED ||
        plan.data_src inside {SRC_MEMORY, SRC_RECALL};
    legal &= !plan.comp_needed || plan.comp_kind != COMP_UPGRADED || plan.data_src == SRC_NONE;
    legal &= !plan.mem_write || plan.modify == MODIFY_IO ||
        (plan.comp_needed && plan.data_src inside {SRC_MEMORY, SRC_RECALL});
    // Each request gets its own kind of completion, or a forward
    unique case (req.op)
      HOP_FETCH_SHARED: legal &= plan.comp_needed ? plan.comp_kind == COMP_FILL :
                                                    plan.data_src == SRC_FORWARD;
      HOP_FETCH_OWNED, HOP_UPGRADE:
        legal &= plan.comp_needed ? plan.comp_kind inside {COMP_FILL, COMP_UPGRADED} :
                                    plan.data_src == SRC_FORWARD;
      HOP_ATOMIC: legal &= plan.comp_needed && plan.comp_kind == COMP_ATOMIC_OLD;
      HOP_IO_READ: legal &= plan.comp_needed && plan.comp_kind == COMP_IO_READ;
      HOP_IO_WRITE: legal &= !plan.comp_needed && plan.data_src != SRC_FORWARD;
      default: legal = 1'b0;
    endcase
    // A held miss plans no snoops but a recover broadcast
    legal &= !victim || (!plan.job_b_valid && plan.counted == '0 && plan.must == plan.owed &&
        plan.owed == ((plan.job_a_valid && plan.job_a_op == SNP_RECOVER) ? '1 : '0));
    return legal;
  endfunction

  // Transaction
  logic busy_q;
  logic let_go_q;
  trk_req_t req_q;
  age_t age_q;
  age_t segment_age_q;
  age_t rounds_q;
  agent_vec_t evicted_q;
  logic first_lookup_q;

  // Waits of the lookup side
  logic lookup_wait_q;
  age_t lookup_age_q;
  logic wake_wait_q;
  age_t wake_age_q;
  logic victim_wait_q;
  age_t victim_age_q;
  logic victim_read_q;
  age_t victim_read_age_q;
  logic parked;
  logic held;
  logic deciding_run;
  logic wake_seen_q;
  logic wake_seen;

  // Port requests waiting to be taken
  age_t relk_age_q, job_age_q, comp_age_q, rd_age_q, mw_age_q, wr_age_q;
  age_t release_age_q, handoff_age_q;

  // Answers, reads and writes outstanding
  agent_vec_t owing_q;
  agent_vec_t forwarded_q;
  age_t answer_age_q[NUM_AGENTS];
  snp_op_e snoop_op_q[NUM_AGENTS];
  agent_vec_t planned_q;
  agent_vec_t answered_early_q;
  logic held_recover_q;
  logic read_out_q;
  age_t read_age_q;
  logic read_needed_q;
  logic mw_out_q;
  age_t mw_age_out_q;
  logic wr_out_q;
  age_t wr_age_out_q;

  // Names, done-acks and fills
  logic name_due_q;
  logic named_q;
  age_t name_age_q;
  logic ack_due_q;
  age_t ack_age_q;
  logic fill_due_q;
  age_t fill_age_q;
  logic read_busy;

  logic direct_job;
  logic direct_read;
  agent_vec_t job_targets;
  snp_op_e job_op;
  logic forward_taken;
  logic answer_rsp;
  logic stray_forward;
  logic rsp_stray;
  logic data_stray;
  logic rsp_owed;
  logic data_owed;
  agent_vec_t answered_planned;
  logic recover_go;
  logic owner_ack;
  logic io;
  logic quiet;
  logic answers_open;
  logic [31:0] broken;

  assign parked = lookup_valid_i && decision_i.park;
  assign held = lookup_valid_i && !decision_i.park && lookup_victim_i;
  assign deciding_run = lookup_valid_i && !decision_i.park && !lookup_victim_i;
  assign wake_seen = lookup_valid_i ? (decision_i.wake_seen || wake_i) : (wake_seen_q || wake_i);
  assign direct_job = deciding_run && decision_i.job_a_valid;
  // A stashed partial write needs the rest of its line from memory as a fill does
  assign direct_read = deciding_run && (decision_i.comp_needed || req_q.op == HOP_IO_WRITE && req_q.stash) &&
      decision_i.data_src == SRC_MEMORY && read_needed_q;
  assign job_targets = (lookup_valid_i && direct_job) ? decision_i.job_a_targets : job_i.targets;
  assign job_op = (lookup_valid_i && direct_job) ? decision_i.job_a_op : job_i.op;
  assign forward_taken = job_accept_i && job_op inside {SNP_FWD_SHARED, SNP_FWD_OWNED};
  // Only an agent that was sent a forward answers with forward-done
  assign stray_forward = rsp_valid_i && rsp_op_i == RIN_FWD_DONE && !forwarded_q[rsp_agent_i];
  assign answer_rsp = rsp_valid_i && rsp_op_i != RIN_DONE_ACK && !stray_forward;
  assign read_busy = read_out_q || rd_req_i;
  assign io = req_q.op inside {HOP_IO_READ, HOP_IO_WRITE};

  // Stray agents' answers
  assign rsp_stray = rsp_valid_i && stray_agents_i[rsp_agent_i];
  assign data_stray = snoop_data_valid_i && stray_agents_i[snoop_data_agent_i];

  // An answer counts when its agent owes one and it is a kind that the snoop
  // asks for. Only a stray agent's kind is judged, because the proofs offer
  // any kind from an owing agent. An agent owes from the decision, so the
  // stray agent's answer also counts before the snoop is sent, and the snoop
  // then owes nothing.
  assign rsp_owed = answer_rsp && (owing_q[rsp_agent_i] || rsp_stray && planned_q[rsp_agent_i]) &&
      (!rsp_stray || answers(snoop_op_q[rsp_agent_i], rsp_op_i));
  assign data_owed = snoop_data_valid_i &&
      (owing_q[snoop_data_agent_i] || data_stray && planned_q[snoop_data_agent_i]) &&
      (!data_stray || takes_data(snoop_op_q[snoop_data_agent_i]));

  always_comb begin
    answered_planned = '0;
    if (rsp_owed && !owing_q[rsp_agent_i]) answered_planned[rsp_agent_i] = 1'b1;
    if (data_owed && !owing_q[snoop_data_agent_i]) answered_planned[snoop_data_agent_i] = 1'b1;
  end

  // A held miss's recover broadcast is planned when its victim goes, which
  // may be in the cycle of the held lookup
  assign recover_go = victim_go_i && (held ? decision_i.job_a_valid && decision_i.job_a_op == SNP_RECOVER :
                                             held_recover_q);

  // Only the requester, or an I/O write's stash target, owes the done-ack. One
  // from any other agent is dropped by the tracker.
  assign owner_ack = rsp_valid_i && rsp_op_i == RIN_DONE_ACK &&
      rsp_agent_i == (io ? req_q.stash_target : req_q.agent);

  // Nothing waited for, asked or heard, so no rule can break. Most trackers
  // are in this state in most cycles, and the simulator evaluates the rules
  // more than once a cycle, so they are skipped here. The proofs see every
  // rule in every cycle.
`ifdef SYNTHESIS
  assign quiet = 1'b0;
  assign answers_open = 1'b1;
`else
  assign answers_open = owing_q != '0 || planned_q != '0 || answered_early_q != '0 || job_accept_i ||
      lookup_valid_i || victim_go_i;
  assign quiet = !(lookup_wait_q || wake_wait_q || victim_wait_q || victim_read_q || owing_q != '0 ||
      read_out_q || mw_out_q || wr_out_q || name_due_q && !named_q || ack_due_q || fill_due_q ||
      relk_req_i || job_req_i || comp_req_i || rd_req_i || mw_req_i || wr_req_i || release_req_i ||
      handoff_req_i || alloc_valid_i || spec_issued_i || lookup_valid_i || absorb_valid_i ||
      rsp_valid_i || snoop_data_valid_i || rd_done_i || fill_done_i || victim_go_i ||
      victim_refused_i || victim_done_i || relk_accept_i || wr_accept_i || wr_done_i ||
      release_accept_i || name_send_i || bind_valid_i || handoff_accept_i || rd_accept_i ||
      mw_accept_i || mw_done_i || job_accept_i || comp_accept_i);
`endif

  always_comb begin
    broken = '0;

    if (!quiet) begin
      // A free tracker hears of nothing but its next request and the answers
      // of stray agents that name it
      broken[R_FREE] = free_i && (spec_issued_i && !alloc_valid_i || lookup_valid_i ||
          absorb_valid_i || rsp_valid_i && !rsp_stray || snoop_data_valid_i && !data_stray ||
          rd_done_i || fill_done_i || victim_go_i || victim_refused_i || victim_done_i ||
          relk_accept_i || wr_accept_i || wr_done_i || release_accept_i || name_send_i ||
          bind_valid_i || handoff_accept_i || rd_accept_i || mw_accept_i || mw_done_i ||
          job_accept_i || comp_accept_i);
      broken[R_ALLOC] = alloc_valid_i && (!free_i || alloc_req_i.op > HOP_IO_WRITE);
      broken[R_SPEC] = spec_issued_i && !(alloc_valid_i || first_lookup_q && !lookup_valid_i) ||
          (spec_issued_i && read_out_q);

      broken[R_LOOKUP] = lookup_valid_i && !lookup_wait_q ||
          lookup_wait_q && !lookup_valid_i && due(lookup_age_q, terms_i.lookup);
      if (lookup_valid_i && !decision_i.park) broken[R_PLAN] = !legal_plan(req_q, decision_i, lookup_victim_i);
      broken[R_WAKE] = wake_wait_q && !wake_i && due(wake_age_q, terms_i.victim);
      broken[R_RELOOK] = relk_accept_i && !relk_req_i ||
          relk_req_i && !relk_accept_i && due(relk_age_q, terms_i.accept);

      // The slot claims the victim's line or refuses, then reads the victim
      broken[R_VICTIM] = (victim_go_i || victim_refused_i) && !(victim_wait_q || held) ||
          (victim_go_i && victim_refused_i) ||
          (victim_wait_q || held) && !(victim_go_i || victim_refused_i) &&
          due(held ? '0 : victim_age_q, terms_i.victim);
      broken[R_VICTIM_DONE] = victim_done_i && !(victim_read_q || victim_go_i) ||
          victim_read_q && !victim_done_i && due(victim_read_age_q, terms_i.victim);

      broken[R_JOB] = job_accept_i && !job_req_i && !direct_job ||
          job_req_i && !job_accept_i && due(job_age_q, terms_i.accept);

      // Every snooped agent answers once, on the response or the data link.
      // Stray agents' answers that are not owed are excused, and so are
      // two of its answers in one cycle, of which at most one is owed.
      broken[R_ANSWER] = answer_rsp && !rsp_owed && !rsp_stray ||
          stray_forward && !rsp_stray ||
          snoop_data_valid_i && !data_owed && !data_stray ||
          answer_rsp && snoop_data_valid_i && rsp_agent_i == snoop_data_agent_i && !rsp_stray;
      if (answers_open) begin
        for (int a = 0; a < NUM_AGENTS; a++) begin
          if (owing_q[a] && due(answer_age_q[a], terms_i.snoop) &&
              !(rsp_owed && rsp_agent_i == agent_t'(a)) &&
              !(data_owed && snoop_data_agent_i == agent_t'(a))) begin
            broken[R_ANSWER] = 1'b1;
          end
        end
      end

      // A completion or forward starts on its link, naming an entry or the tracker
      broken[R_NAME] = name_send_i && !(name_due_q && !named_q) || bind_valid_i && !name_send_i ||
          name_due_q && !named_q && !name_send_i && due(name_age_q, terms_i.accept);
      broken[R_DONE_ACK] = owner_ack && !ack_due_q && !rsp_stray ||
          ack_due_q && !owner_ack && due(ack_age_q, terms_i.done_ack);
      broken[R_COMP] = comp_accept_i && !comp_req_i ||
          comp_req_i && !comp_accept_i && due(comp_age_q, terms_i.accept);
      broken[R_FILL] = fill_done_i && !fill_due_q ||
          fill_due_q && !fill_done_i && (named_q || name_send_i || io) &&
          due(fill_age_q, terms_i.accept);

      broken[R_READ] = rd_accept_i && !rd_req_i && !direct_read || rd_accept_i && read_out_q ||
          rd_req_i && !rd_accept_i && due(rd_age_q, terms_i.accept);
      broken[R_READ_DONE] = rd_done_i && !read_out_q ||
          read_out_q && !rd_done_i && due(read_age_q, terms_i.memory_read);
      broken[R_MEM_WRITE] = mw_accept_i && !mw_req_i ||
          mw_req_i && !mw_accept_i && due(mw_age_q, terms_i.accept);
      broken[R_MEM_WRITE_DONE] = mw_done_i && !mw_out_q ||
          mw_out_q && !mw_done_i && due(mw_age_out_q, terms_i.memory_write);
      broken[R_SF_WRITE] = wr_accept_i && !wr_req_i || wr_accept_i && wr_out_q ||
          wr_req_i && !wr_accept_i && due(wr_age_q, terms_i.accept);
      broken[R_SF_WRITE_DONE] = wr_done_i && !wr_out_q ||
          wr_out_q && !wr_done_i && due(wr_age_out_q, terms_i.accept);
      broken[R_RELEASE] = release_accept_i && !release_req_i ||
          release_req_i && !release_accept_i && due(release_age_q, terms_i.accept);
      broken[R_HANDOFF] = handoff_accept_i && !handoff_req_i ||
          handoff_req_i && !handoff_accept_i && due(handoff_age_q, terms_i.accept);

      // Evictions reach the line's active entry, one per agent while the line is
      // busy, because an agent that has dropped its copy cannot get another
      broken[R_EVICT] = absorb_valid_i && (free_i || let_go_q || evicted_q[absorb_agent_i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      let_go_q <= 1'b0;
      req_q <= '0;
      age_q <= '0;
      segment_age_q <= '0;
      rounds_q <= '0;
      evicted_q <= '0;
      first_lookup_q <= 1'b0;
      lookup_wait_q <= 1'b0;
      lookup_age_q <= '0;
      wake_wait_q <= 1'b0;
      wake_age_q <= '0;
      wake_seen_q <= 1'b0;
      victim_wait_q <= 1'b0;
      victim_age_q <= '0;
      victim_read_q <= 1'b0;
      victim_read_age_q <= '0;
      relk_age_q <= '0;
      job_age_q <= '0;
      comp_age_q <= '0;
      rd_age_q <= '0;
      mw_age_q <= '0;
      wr_age_q <= '0;
      release_age_q <= '0;
      handoff_age_q <= '0;
      owing_q <= '0;
      forwarded_q <= '0;
      answer_age_q <= '{default: '0};
      snoop_op_q <= '{default: SNP_FWD_SHARED};
      planned_q <= '0;
      answered_early_q <= '0;
      held_recover_q <= 1'b0;
      read_out_q <= 1'b0;
      read_age_q <= '0;
      read_needed_q <= 1'b0;
      mw_out_q <= 1'b0;
      mw_age_out_q <= '0;
      wr_out_q <= 1'b0;
      wr_age_out_q <= '0;
      name_due_q <= 1'b0;
      named_q <= 1'b0;
      name_age_q <= '0;
      ack_due_q <= 1'b0;
      ack_age_q <= '0;
      fill_due_q <= 1'b0;
      fill_age_q <= '0;
    end else begin
      // Transaction and its hold
      if (alloc_valid_i) begin
        busy_q <= 1'b1;
        req_q <= alloc_req_i;
        age_q <= count_i ? age_t'(1) : '0;
        rounds_q <= '0;
        evicted_q <= '0;
        let_go_q <= 1'b0;
        first_lookup_q <= 1'b1;
      end else begin
        if (busy_q) age_q <= older(age_q, count_i);
        if (free_i) busy_q <= 1'b0;
        if (parked || victim_refused_i) rounds_q <= rounds_q + 1'b1;
        if (absorb_valid_i) evicted_q[absorb_agent_i] <= 1'b1;
        if (let_go_i) let_go_q <= 1'b1;
        if (lookup_valid_i) first_lookup_q <= 1'b0;
      end
      read_needed_q <= read_needed_i;

      // A lookup's segment runs from its start to the next relook or the free
      segment_age_q <= (alloc_valid_i || relk_accept_i) ? (count_i ? age_t'(1) : '0) :
          older(segment_age_q, count_i);

      // Lookups
      if (alloc_valid_i || relk_accept_i) begin
        lookup_wait_q <= 1'b1;
        lookup_age_q <= count_i ? age_t'(1) : '0;
      end else if (lookup_valid_i) begin
        lookup_wait_q <= 1'b0;
      end else begin
        lookup_age_q <= older(lookup_age_q, count_i);
      end

      // A wake on the line's bank since the last lookup result lets a parked
      // tracker look up again
      wake_seen_q <= wake_seen;
      if ((parked || victim_refused_i) && !wake_seen) begin
        wake_wait_q <= 1'b1;
        wake_age_q  <= count_i ? age_t'(1) : '0;
      end else if (wake_i || free_i) begin
        wake_wait_q <= 1'b0;
      end else begin
        wake_age_q <= older(wake_age_q, count_i);
      end

      if (held && !(victim_go_i || victim_refused_i)) begin
        victim_wait_q <= 1'b1;
        victim_age_q  <= count_i ? age_t'(1) : '0;
      end else if (victim_go_i || victim_refused_i) begin
        victim_wait_q <= 1'b0;
      end else begin
        victim_age_q <= older(victim_age_q, count_i);
      end
      if (victim_go_i && !victim_done_i) begin
        victim_read_q <= 1'b1;
        victim_read_age_q <= count_i ? age_t'(1) : '0;
      end else if (victim_done_i) begin
        victim_read_q <= 1'b0;
      end else begin
        victim_read_age_q <= older(victim_read_age_q, count_i);
      end

      // Port requests
      relk_age_q <= (relk_req_i && !relk_accept_i) ? older(relk_age_q, count_i) : '0;
      job_age_q <= (job_req_i && !job_accept_i) ? older(job_age_q, count_i) : '0;
      comp_age_q <= (comp_req_i && !comp_accept_i) ? older(comp_age_q, count_i) : '0;
      rd_age_q <= (rd_req_i && !rd_accept_i) ? older(rd_age_q, count_i) : '0;
      mw_age_q <= (mw_req_i && !mw_accept_i) ? older(mw_age_q, count_i) : '0;
      wr_age_q <= (wr_req_i && !wr_accept_i) ? older(wr_age_q, count_i) : '0;
      release_age_q <= (release_req_i && !release_accept_i) ? older(release_age_q, count_i) : '0;
      handoff_age_q <= (handoff_req_i && !handoff_accept_i) ? older(handoff_age_q, count_i) : '0;

      // Snoop answers, looked at only while some are owed or planned, or a
      // plan or job is taken
      if (answers_open) begin
        for (int a = 0; a < NUM_AGENTS; a++) begin
          if ((rsp_owed && rsp_agent_i == agent_t'(a)) ||
              (data_owed && snoop_data_agent_i == agent_t'(a))) begin
            owing_q[a] <= 1'b0;
            planned_q[a] <= 1'b0;
          end else if (owing_q[a]) begin
            answer_age_q[a] <= older(answer_age_q[a], count_i);
          end
          if (answered_planned[a]) answered_early_q[a] <= 1'b1;

          // Planned snoops, from a decision or a held recover's go
          if (deciding_run && decision_i.owed[a]) begin
            planned_q[a] <= 1'b1;
            answered_early_q[a] <= 1'b0;
            snoop_op_q[a] <= (decision_i.job_a_valid && decision_i.job_a_op != SNP_STASH &&
                              decision_i.job_a_targets[a]) ? decision_i.job_a_op : decision_i.job_b_op;
          end else if (recover_go) begin
            planned_q[a] <= 1'b1;
            answered_early_q[a] <= 1'b0;
            snoop_op_q[a] <= SNP_RECOVER;
          end

          if (job_accept_i && job_targets[a]) begin
            planned_q[a] <= 1'b0;
            snoop_op_q[a] <= job_op;
            forwarded_q[a] <= forward_taken;
            if (stray_agents_i != '0 && (answered_early_q[a] || answered_planned[a])) begin
              answered_early_q[a] <= 1'b0;
            end else begin
              owing_q[a] <= 1'b1;
              answer_age_q[a] <= count_i ? age_t'(1) : '0;
            end
          end
        end
      end
      if (held) held_recover_q <= decision_i.job_a_valid && decision_i.job_a_op == SNP_RECOVER;
      if (alloc_valid_i || relk_accept_i || victim_refused_i || victim_go_i) held_recover_q <= 1'b0;
      if (alloc_valid_i || relk_accept_i) begin
        planned_q <= '0;
        answered_early_q <= '0;
      end

      // Memory read, memory write and snoop filter write
      if (spec_issued_i || rd_accept_i) begin
        read_out_q <= 1'b1;
        read_age_q <= count_i ? age_t'(1) : '0;
      end else if (rd_done_i) begin
        read_out_q <= 1'b0;
      end else begin
        read_age_q <= older(read_age_q, count_i);
      end
      if (mw_accept_i) begin
        mw_out_q <= 1'b1;
        mw_age_out_q <= count_i ? age_t'(1) : '0;
      end else if (mw_done_i) begin
        mw_out_q <= 1'b0;
      end else begin
        mw_age_out_q <= older(mw_age_out_q, count_i);
      end
      if (wr_accept_i) begin
        wr_out_q <= 1'b1;
        wr_age_out_q <= count_i ? age_t'(1) : '0;
      end else if (wr_done_i) begin
        wr_out_q <= 1'b0;
      end else begin
        wr_age_out_q <= older(wr_age_out_q, count_i);
      end

      // Names: the first completion or forward taken owes one, unless the
      // request came from the I/O bridge and it is no stash fill. Cycles with
      // a memory read under way do not count, because a fill cuts through
      // behind its read.
      if (!name_due_q && (!io || (comp_accept_i && comp_i.from_wb)) &&
          (comp_accept_i || forward_taken)) begin
        name_due_q <= 1'b1;
        name_age_q <= '0;
      end else if (name_due_q && !named_q) begin
        name_age_q <= older(name_age_q, count_i && !read_busy);
      end
      if (name_send_i) named_q <= 1'b1;
      if (name_send_i && !bind_valid_i) begin
        ack_due_q  <= 1'b1;
        ack_age_q  <= count_i ? age_t'(1) : '0;
      end else if (owner_ack) begin
        ack_due_q <= 1'b0;
      end else begin
        ack_age_q <= older(ack_age_q, count_i);
      end

      if (comp_accept_i && comp_i.kind != COMP_UPGRADED) begin
        fill_due_q <= 1'b1;
        fill_age_q <= '0;
      end else if (fill_done_i) begin
        fill_due_q <= 1'b0;
      end else if (named_q || io) begin
        fill_age_q <= older(fill_age_q, count_i && !read_busy);
      end

      if (alloc_valid_i) begin
        name_due_q <= 1'b0;
        named_q <= 1'b0;
        ack_due_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // The waits behind a broken latency rule, for the log
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && broken != '0) begin
      $display("%m: rules 0x%0h broken, waits: lookup %0d, read %0d, memory write %0d, done-ack %0d, name %0d, fill %0d, victim %0d, wake %0d; terms S %0d M %0d W %0d A %0d D %0d L %0d V %0d",
               broken, lookup_age_q, read_age_q, mw_age_out_q, ack_age_q, name_age_q, fill_age_q,
               victim_age_q, wake_age_q, terms_i.snoop, terms_i.memory_read, terms_i.memory_write,
               terms_i.accept, terms_i.done_ack, terms_i.lookup, terms_i.victim);
    end
  end
`endif

`ifndef SYNTHESIS
  // Segment bounds. Each segment is held to the proof's bound for its kind,
  // with every term at the longest wait that the neighbours showed in this
  // segment, so a tracker that dawdles on its own fails even though its whole
  // hold stays far inside the testbench's bound. A wait counts whole in the
  // segment where it ends, and one still open counts one cycle more than its
  // age, as it has not ended yet.
  terms_t seen_q;
  cycles_t run_limit_q;
  logic wait_ends;
  logic segment_reported_q;
  string tracker_name;

  function automatic cycles_t at_least(cycles_t term, age_t age);
    return (cycles_t'(age) > term) ? cycles_t'(age) : term;
  endfunction

  // The latencies seen, with the waits that are open now
  function automatic terms_t seen_now();
    terms_t t;
    t = seen_q;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (owing_q[a]) t.snoop = at_least(t.snoop, answer_age_q[a] + 1'b1);
    end
    if (read_out_q) t.memory_read = at_least(t.memory_read, read_age_q + 1'b1);
    if (mw_out_q) t.memory_write = at_least(t.memory_write, mw_age_out_q + 1'b1);
    if (relk_req_i) t.accept = at_least(t.accept, relk_age_q + 1'b1);
    if (job_req_i) t.accept = at_least(t.accept, job_age_q + 1'b1);
    if (comp_req_i) t.accept = at_least(t.accept, comp_age_q + 1'b1);
    if (rd_req_i) t.accept = at_least(t.accept, rd_age_q + 1'b1);
    if (mw_req_i) t.accept = at_least(t.accept, mw_age_q + 1'b1);
    if (wr_req_i) t.accept = at_least(t.accept, wr_age_q + 1'b1);
    if (release_req_i) t.accept = at_least(t.accept, release_age_q + 1'b1);
    if (handoff_req_i) t.accept = at_least(t.accept, handoff_age_q + 1'b1);
    if (name_due_q && !named_q) t.accept = at_least(t.accept, name_age_q + 1'b1);
    if (fill_due_q) t.accept = at_least(t.accept, fill_age_q + 1'b1);
    if (wr_out_q) t.accept = at_least(t.accept, wr_age_out_q + 1'b1);
    if (ack_due_q) t.done_ack = at_least(t.done_ack, ack_age_q + 1'b1);
    if (lookup_wait_q) t.lookup = at_least(t.lookup, lookup_age_q + 1'b1);
    if (wake_wait_q) t.victim = at_least(t.victim, wake_age_q + 1'b1);
    if (victim_wait_q) t.victim = at_least(t.victim, victim_age_q + 1'b1);
    if (victim_read_q) t.victim = at_least(t.victim, victim_read_age_q + 1'b1);
    return larger_terms(t, PROOF_TERMS);
  endfunction

  initial tracker_name = $sformatf("%m");

  assign wait_ends = answer_rsp || snoop_data_valid_i || rd_done_i || mw_done_i || job_accept_i ||
      comp_accept_i || rd_accept_i || mw_accept_i || wr_accept_i || release_accept_i ||
      handoff_accept_i || name_send_i || fill_done_i || wr_done_i || rsp_valid_i || lookup_valid_i ||
      wake_i || victim_go_i || victim_refused_i || victim_done_i;

  // Longest waits of the segment, taken when each wait ends, and the bound
  // with the waits already ended. That bound only grows with the open waits,
  // so these are looked at only once a segment reaches it.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      run_limit_q <= run_bound(PROOF_TERMS, NUM_AGENTS);
    end else if (alloc_valid_i || relk_accept_i) begin
      seen_q <= '0;
      run_limit_q <= run_bound(PROOF_TERMS, NUM_AGENTS, alloc_valid_i ? alloc_req_i.stash : req_q.stash);
    end else if (busy_q && wait_ends) begin
      terms_t t;
      t = seen_q;
      if (rsp_owed && owing_q[rsp_agent_i]) t.snoop = at_least(t.snoop, answer_age_q[rsp_agent_i]);
      if (data_owed && owing_q[snoop_data_agent_i]) begin
        t.snoop = at_least(t.snoop, answer_age_q[snoop_data_agent_i]);
      end
      if (rd_done_i && read_out_q) t.memory_read = at_least(t.memory_read, read_age_q);
      if (mw_done_i && mw_out_q) t.memory_write = at_least(t.memory_write, mw_age_out_q);
      if (job_accept_i && job_req_i) t.accept = at_least(t.accept, job_age_q);
      if (comp_accept_i) t.accept = at_least(t.accept, comp_age_q);
      if (rd_accept_i && rd_req_i) t.accept = at_least(t.accept, rd_age_q);
      if (mw_accept_i) t.accept = at_least(t.accept, mw_age_q);
      if (wr_accept_i) t.accept = at_least(t.accept, wr_age_q);
      if (release_accept_i) t.accept = at_least(t.accept, release_age_q);
      if (handoff_accept_i) t.accept = at_least(t.accept, handoff_age_q);
      if (name_send_i && name_due_q && !named_q) t.accept = at_least(t.accept, name_age_q);
      if (fill_done_i && fill_due_q) t.accept = at_least(t.accept, fill_age_q);
      if (wr_done_i && wr_out_q) t.accept = at_least(t.accept, wr_age_out_q);
      if (owner_ack && ack_due_q) t.done_ack = at_least(t.done_ack, ack_age_q);
      if (lookup_valid_i && lookup_wait_q) t.lookup = at_least(t.lookup, lookup_age_q);
      if (wake_i && wake_wait_q) t.victim = at_least(t.victim, wake_age_q);
      if ((victim_go_i || victim_refused_i) && victim_wait_q) t.victim = at_least(t.victim, victim_age_q);
      if (victim_done_i && victim_read_q) t.victim = at_least(t.victim, victim_read_age_q);
      seen_q <= t;
      run_limit_q <= run_bound(larger_terms(t, PROOF_TERMS), NUM_AGENTS, req_q.stash);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_reported_q <= 1'b0;
    end else if (busy_q && !alloc_valid_i) begin
      terms_t t;
      cycles_t length;
      cycles_t limit;
      logic ends;

      length = cycles_t'(segment_age_q);
      ends = relk_accept_i || free_i;
      if (ends || length >= run_limit_q) begin
        t = seen_now();
        limit = relk_accept_i ? round_bound(t) : run_bound(t, NUM_AGENTS, req_q.stash);
        if (ends) record_segment(length, limit, tracker_name);
        if (!segment_reported_q && (relk_accept_i ? length > limit : !free_i && length >= limit)) begin
          $error("tracker check: %m held a %s segment %0d cycles, bound %0d (terms S %0d R %0d W %0d A %0d D %0d L %0d V %0d, %0d rounds)",
                 relk_accept_i ? "round" : "run", length, limit, t.snoop, t.memory_read,
                 t.memory_write, t.accept, t.done_ack, t.lookup, t.victim, rounds_q);
          segment_reported_q <= 1'b1;
        end
      end
      if (relk_accept_i) segment_reported_q <= 1'b0;
    end else begin
      segment_reported_q <= 1'b0;
    end
  end

  // One summary line per run, from whichever check finishes first
  final begin
    if (!sph_tb_bound_pkg::segment_summary_done) begin
      sph_tb_bound_pkg::segment_summary_done = 1'b1;
      $display("tracker check: %0d segments, longest %0d cycles against its bound of %0d (%s), closest to its bound %0d of %0d cycles (%s), %0d over",
               sph_tb_bound_pkg::segments, sph_tb_bound_pkg::longest_segment,
               sph_tb_bound_pkg::longest_segment_bound, sph_tb_bound_pkg::longest_segment_tracker,
               sph_tb_bound_pkg::closest_segment, sph_tb_bound_pkg::closest_segment_bound,
               sph_tb_bound_pkg::closest_segment_tracker, sph_tb_bound_pkg::segments_over);
    end
  end
`endif

  // In simulation each rule is an assertion of the testbench's partners
  `SPH_ASSERT(free_quiet_a, !broken[R_FREE], clk_i, rst_ni)
  `SPH_ASSERT(alloc_a, !broken[R_ALLOC], clk_i, rst_ni)
  `SPH_ASSERT(spec_read_a, !broken[R_SPEC], clk_i, rst_ni)
  `SPH_ASSERT(lookup_a, !broken[R_LOOKUP], clk_i, rst_ni)
  `SPH_ASSERT(legal_plan_a, !broken[R_PLAN], clk_i, rst_ni)
  `SPH_ASSERT(wake_a, !broken[R_WAKE], clk_i, rst_ni)
  `SPH_ASSERT(relook_a, !broken[R_RELOOK], clk_i, rst_ni)
  `SPH_ASSERT(victim_outcome_a, !broken[R_VICTIM], clk_i, rst_ni)
  `SPH_ASSERT(victim_read_a, !broken[R_VICTIM_DONE], clk_i, rst_ni)
  `SPH_ASSERT(job_a, !broken[R_JOB], clk_i, rst_ni)
  `SPH_ASSERT(answer_a, !broken[R_ANSWER], clk_i, rst_ni)
  `SPH_ASSERT(name_a, !broken[R_NAME], clk_i, rst_ni)
  `SPH_ASSERT(done_ack_a, !broken[R_DONE_ACK], clk_i, rst_ni)
  `SPH_ASSERT(completion_a, !broken[R_COMP], clk_i, rst_ni)
  `SPH_ASSERT(fill_a, !broken[R_FILL], clk_i, rst_ni)
  `SPH_ASSERT(read_a, !broken[R_READ], clk_i, rst_ni)
  `SPH_ASSERT(read_done_a, !broken[R_READ_DONE], clk_i, rst_ni)
  `SPH_ASSERT(memory_write_a, !broken[R_MEM_WRITE], clk_i, rst_ni)
  `SPH_ASSERT(memory_write_done_a, !broken[R_MEM_WRITE_DONE], clk_i, rst_ni)
  `SPH_ASSERT(sf_write_a, !broken[R_SF_WRITE], clk_i, rst_ni)
  `SPH_ASSERT(sf_write_done_a, !broken[R_SF_WRITE_DONE], clk_i, rst_ni)
  `SPH_ASSERT(release_a, !broken[R_RELEASE], clk_i, rst_ni)
  `SPH_ASSERT(handoff_a, !broken[R_HANDOFF], clk_i, rst_ni)
  `SPH_ASSERT(eviction_a, !broken[R_EVICT], clk_i, rst_ni)
  `SPH_ASSERT(frees_in_bound_a, !late_o, clk_i, rst_ni)

  // A rule of the tracker itself, kept out of the rule bits because the
  // proofs assume those. It frees only once every owed answer and its
  // done-ack are in.
  `SPH_ASSERT(frees_answered_a, !(busy_q && free_i && (owing_q != '0 || ack_due_q)), clk_i, rst_ni)

  assign broken_o = broken;
  assign age_o = age_q;
  assign segment_age_o = segment_age_q;
  assign rounds_o = rounds_q;
  // A tracker allocated in cycle t is free again by cycle t + bound
  assign late_o = busy_q && !free_i &&
      cycles_t'(age_q) >= tracker_bound(terms_i, NUM_AGENTS, int'(rounds_q), req_q.stash);

endmodule
