// Random legal neighbours on the tracker proof top, so the tracker check and
// the bound run as concurrent assertions in the simulator
module sph_tracker_sim_tb;
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
  import sph_tb_bound_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic                     alloc_valid;
  trk_req_t                 alloc_req;
  logic                     spec_issued;
  logic                     lookup_valid;
  logic                     lookup_victim;
  decision_t                decision;
  logic      [SF_BANKS-1:0] wake;
  logic                     absorb_valid;
  agent_t                   absorb_agent;
  logic                     absorb_flush;
  logic                     rsp_valid;
  rin_op_e                  rsp_op;
  agent_t                   rsp_agent;
  state_e                   rsp_state;
  logic                     snoop_data_valid;
  agent_t                   snoop_data_agent;
  state_e                   snoop_data_state;
  logic                     rd_done;
  logic                     fill_done;
  logic                     victim_go;
  logic                     victim_refused;
  logic                     victim_done;
  logic                     relk_accept;
  logic                     wr_accept;
  logic                     wr_done;
  logic                     release_accept;
  logic                     name_send;
  logic                     bind_valid;
  done_ack_t                bind_entry;
  logic                     handoff_accept;
  logic                     rd_accept;
  logic                     mw_accept;
  logic                     mw_done;
  logic                     job_accept;
  logic                     comp_accept;

  always #5 clk = ~clk;

  sph_tracker_formal u_harness (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .alloc_valid_i     (alloc_valid),
      .alloc_req_i       (alloc_req),
      .spec_issued_i     (spec_issued),
      .lookup_valid_i    (lookup_valid),
      .lookup_victim_i   (lookup_victim),
      .decision_i        (decision),
      .wake_i            (wake),
      .absorb_valid_i    (absorb_valid),
      .absorb_agent_i    (absorb_agent),
      .absorb_flush_i    (absorb_flush),
      .rsp_valid_i       (rsp_valid),
      .rsp_op_i          (rsp_op),
      .rsp_agent_i       (rsp_agent),
      .rsp_state_i       (rsp_state),
      .snoop_data_valid_i(snoop_data_valid),
      .snoop_data_agent_i(snoop_data_agent),
      .snoop_data_state_i(snoop_data_state),
      .rd_done_i         (rd_done),
      .fill_done_i       (fill_done),
      .victim_go_i       (victim_go),
      .victim_refused_i  (victim_refused),
      .victim_done_i     (victim_done),
      .relk_accept_i     (relk_accept),
      .wr_accept_i       (wr_accept),
      .wr_done_i         (wr_done),
      .release_accept_i  (release_accept),
      .name_send_i       (name_send),
      .bind_valid_i      (bind_valid),
      .bind_entry_i      (bind_entry),
      .handoff_accept_i  (handoff_accept),
      .rd_accept_i       (rd_accept),
      .mw_accept_i       (mw_accept),
      .mw_done_i         (mw_done),
      .mw_done_entry_i   (wb_t'(3)),
      .job_accept_i      (job_accept),
      .comp_accept_i     (comp_accept)
  );

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Due in this cycle: an age at its limit, one cycle early for answers so
  // that two channels always suffice
  function automatic logic at(int unsigned age, cycles_t limit);
    return cycles_t'(age) + 1 >= limit;
  endfunction

  function automatic agent_t any_agent();
    return agent_t'($urandom_range(NUM_AGENTS - 1));
  endfunction

  function automatic agent_vec_t bit_of(agent_t agent);
    return agent_vec_t'(1) << agent;
  endfunction

  // A random legal plan for the request, in one of the shapes the decision makes
  function automatic decision_t random_plan(trk_req_t req, logic victim);
    decision_t plan;
    agent_t owner;
    agent_vec_t others;
    logic with_owner;
    logic recover;

    plan = '0;
    plan.comp_kind = COMP_FILL;
    plan.way = way_t'($urandom);
    plan.way_valid = chance(90);
    plan.write_entry = chance(80);
    plan.live.kind = chance(20) ? DIR_COUNT : DIR_EXACT;
    plan.live.owner_valid = chance(50);
    plan.live.owner = any_agent();
    plan.live.sharers = agent_vec_t'($urandom);
    plan.live.count = agent_cnt_t'($urandom_range(NUM_AGENTS));
    plan.grant = chance(50) ? ST_S : ST_M;
    plan.wake_seen = chance(20);

    owner = any_agent();
    while (owner == req.agent && req.op inside {HOP_FETCH_SHARED, HOP_FETCH_OWNED, HOP_UPGRADE}) begin
      owner = any_agent();
    end
    others = agent_vec_t'($urandom) & ~bit_of(req.agent) & ~bit_of(owner);
    with_owner = chance(50);
    recover = chance(victim ? 50 : 10);

    if (victim) begin
      // A held miss snoops nobody, or every agent with a recover
      plan.job_a_valid = recover;
      plan.job_a_op = SNP_RECOVER;
      plan.job_a_targets = recover ? '1 : '0;
      plan.owed = plan.job_a_targets;
      plan.must = plan.job_a_targets;
      with_owner = 1'b0;
    end else if (recover) begin
      plan.job_a_valid = 1'b1;
      plan.job_a_op = SNP_RECOVER;
      plan.job_a_targets = '1;
      plan.owed = '1;
      plan.must = '1;
      with_owner = 1'b0;
    end else begin
      // Sharers first, killed one by one or by count, then the owner's job
      if (others != '0 && chance(60)) begin
        plan.job_a_valid = 1'b1;
        plan.job_a_op = chance(30) ? SNP_KILL_ALL : SNP_KILL;
        plan.job_a_targets = others;
        plan.owed = others;
        if (plan.job_a_op == SNP_KILL_ALL) begin
          plan.counted = others;
          plan.holders_needed = agent_cnt_t'($urandom_range($countones(others)));
        end else begin
          plan.must = others;
        end
      end
    end

    plan.data_src = (recover || victim && recover) ? SRC_RECALL : SRC_MEMORY;
    unique case (req.op)
      HOP_FETCH_SHARED, HOP_FETCH_OWNED, HOP_UPGRADE: begin
        plan.comp_needed = 1'b1;
        plan.comp_kind = COMP_FILL;
        if (!recover && with_owner && chance(50) && !plan.job_a_valid) begin
          // Forward from the owner, who then names the done-ack
          plan.job_a_valid = 1'b1;
          plan.job_a_op = (req.op == HOP_FETCH_SHARED) ? SNP_FWD_SHARED : SNP_FWD_OWNED;
          plan.job_a_targets = bit_of(owner);
          plan.owed = bit_of(owner);
          plan.must = bit_of(owner);
          plan.comp_needed = 1'b0;
          plan.data_src = SRC_FORWARD;
          plan.owner_snooped = 1'b1;
          plan.snooped_owner = owner;
          plan.forward_shared = req.op == HOP_FETCH_SHARED;
          with_owner = 1'b0;
        end else if (req.op != HOP_FETCH_SHARED && !recover && !with_owner && chance(30)) begin
          plan.comp_kind = COMP_UPGRADED;
          plan.data_src = SRC_NONE;
        end
      end
      HOP_ATOMIC: begin
        plan.comp_needed = 1'b1;
        plan.comp_kind = COMP_ATOMIC_OLD;
        plan.mem_write = 1'b1;
        plan.modify = MODIFY_ATOMIC;
        plan.grant = ST_I;
      end
      HOP_IO_READ: begin
        plan.comp_needed = 1'b1;
        plan.comp_kind = COMP_IO_READ;
        plan.grant = ST_I;
      end
      default: begin
        plan.mem_write = 1'b1;
        plan.modify = MODIFY_IO;
        plan.grant = ST_I;
      end
    endcase

    // The owner is recalled, copied or killed last
    if (with_owner && !victim) begin
      if (plan.job_a_valid) begin
        plan.job_b_valid = 1'b1;
        plan.job_b_op = (req.op == HOP_IO_READ) ? SNP_COPY : SNP_RECALL;
        plan.job_b_targets = bit_of(owner);
      end else begin
        plan.job_a_valid = 1'b1;
        plan.job_a_op = (req.op == HOP_IO_READ) ? SNP_COPY : SNP_RECALL;
        plan.job_a_targets = bit_of(owner);
      end
      plan.owed |= bit_of(owner);
      plan.must |= bit_of(owner);
      plan.owner_snooped = 1'b1;
      plan.snooped_owner = owner;
      plan.owner_keeps = req.op == HOP_IO_READ;
      if (plan.comp_kind != COMP_UPGRADED) plan.data_src = SRC_RECALL;
    end
    return plan;
  endfunction

  // Per transaction
  trk_req_t req;
  int unsigned rounds;

  // Counts, so that a quiet run cannot pass
  int unsigned transactions = 0;
  int unsigned parks = 0;
  int unsigned refusals = 0;
  int unsigned held_misses = 0;
  int unsigned rewrites = 0;
  int unsigned longest = 0;
  int unsigned longest_bound = 0;
  int unsigned load_pct = 70;

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_harness.u_dut.state_q) == 10 && u_harness.u_dut.rewrite_q && u_harness.wr_done_i) begin
        rewrites++;
      end
      if (!u_harness.free && int'(u_harness.age) > longest) begin
        longest = int'(u_harness.age);
        longest_bound = int'(tracker_bound(PROOF_TERMS, NUM_AGENTS, int'(u_harness.rounds)));
      end
    end
  end

  // Events first, then each port takes what the tracker asks for, once the
  // events of the cycle have settled its requests
  task automatic drive(int cycle);
    terms_t t = PROOF_TERMS;
    logic rsp_used = 1'b0;
    logic data_used = 1'b0;
    agent_vec_t owing = u_harness.u_check.owing_q;
    logic free = u_harness.free;

    quiet_events();

    // A new request, with its speculative read now and then
    if (free && chance(load_pct)) begin
      alloc_valid = 1'b1;
      alloc_req = '0;
      alloc_req.op = home_op_e'($urandom_range(int'(HOP_IO_WRITE)));
      alloc_req.agent = any_agent();
      alloc_req.txn = txn_t'($urandom);
      alloc_req.line = line_addr_t'({$urandom, $urandom});
      alloc_req.io_full = chance(50);
      spec_issued = chance(40);
      req = alloc_req;
      rounds = 0;
      transactions++;
    end else if (!free && u_harness.u_check.first_lookup_q && !u_harness.u_check.read_out_q &&
               chance(10)) begin
      spec_issued = 1'b1;
    end

    // Lookup result: a park or a refusal now and then, at most twice
    if (u_harness.u_check.lookup_wait_q && (chance(50) || at(u_harness.u_check.lookup_age_q, t.lookup + 1))) begin
      lookup_valid = 1'b1;
      lookup_victim = chance(15);
      if (rounds < 2 && chance(20)) begin
        decision = '0;
        decision.park = 1'b1;
        decision.give_back = chance(50);
        decision.wake_seen = chance(20);
        decision.way = way_t'($urandom);
        rounds++;
        parks++;
        spec_issued = 1'b0;
      end else begin
        decision = random_plan(req, lookup_victim);
        held_misses += lookup_victim;
        spec_issued = 1'b0;
        // The direct job and read of the deciding cycle
        if (!lookup_victim && decision.job_a_valid && chance(50)) job_accept = 1'b1;
        if (!lookup_victim && decision.comp_needed && decision.data_src == SRC_MEMORY &&
            u_harness.u_check.read_needed_q && !u_harness.u_check.read_out_q && chance(50)) begin
          rd_accept = 1'b1;
        end
      end
    end

    // Wakes on the line's bank
    if (u_harness.u_check.wake_wait_q ? (chance(40) || at(u_harness.u_check.wake_age_q, t.victim + 1)) :
        chance(5)) begin
      wake = '1;
    end

    // The victim slot claims or refuses, then reads the victim
    if (u_harness.u_check.victim_wait_q &&
        (chance(50) || at(u_harness.u_check.victim_age_q, t.victim + 1))) begin
      if (rounds < 2 && chance(30)) begin
        victim_refused = 1'b1;
        rounds++;
        refusals++;
      end else begin
        victim_go = 1'b1;
      end
    end
    if (u_harness.u_check.victim_read_q &&
        (chance(50) || at(u_harness.u_check.victim_read_age_q, t.victim + 1))) begin
      victim_done = 1'b1;
    end

    // The done-ack goes first on the response link when it is due
    if (u_harness.u_check.ack_due_q && (chance(40) || at(u_harness.u_check.ack_age_q, t.done_ack))) begin
      rsp_valid = 1'b1;
      rsp_op = RIN_DONE_ACK;
      rsp_agent = req.agent;
      rsp_used = 1'b1;
    end

    // Snoop answers, one on each link at most
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (owing[a] && (chance(40) || at(u_harness.u_check.answer_age_q[a], t.snoop))) begin
        if (!data_used && chance(30)) begin
          snoop_data_valid = 1'b1;
          snoop_data_agent = agent_t'(a);
          snoop_data_state = chance(50) ? ST_M : ST_S;
          data_used = 1'b1;
        end else if (!rsp_used) begin
          rsp_valid = 1'b1;
          rsp_op = (u_harness.u_check.forwarded_q[a] && chance(50)) ? RIN_FWD_DONE : RIN_SNOOP_ACK;
          rsp_agent = agent_t'(a);
          rsp_state = chance(50) ? ST_I : ST_S;
          rsp_used = 1'b1;
        end else if (!data_used) begin
          snoop_data_valid = 1'b1;
          snoop_data_agent = agent_t'(a);
          snoop_data_state = ST_I;
          data_used = 1'b1;
        end
      end
    end

    // Memory and snoop filter completions
    if (u_harness.u_check.read_out_q && (chance(40) || at(u_harness.u_check.read_age_q, t.memory_read + 1))) begin
      rd_done = 1'b1;
    end
    if (u_harness.u_check.mw_out_q &&
        (chance(50) || at(u_harness.u_check.mw_age_out_q, t.memory_write + 1))) begin
      mw_done = 1'b1;
    end
    if (u_harness.u_check.wr_out_q && (chance(50) || at(u_harness.u_check.wr_age_out_q, t.accept + 1))) begin
      wr_done = 1'b1;
    end

    // Names and fills
    if (u_harness.u_check.name_due_q && !u_harness.u_check.named_q &&
        (chance(50) || at(u_harness.u_check.name_age_q, t.accept + 1))) begin
      name_send = 1'b1;
      bind_valid = chance(50);
      bind_entry = done_ack_t'($urandom);
    end
    if (u_harness.u_check.fill_due_q && (u_harness.u_check.named_q || u_harness.u_check.io) &&
        (chance(50) || at(u_harness.u_check.fill_age_q, t.accept + 1))) begin
      fill_done = 1'b1;
    end

    // Evictions from agents that have not evicted yet, while the line is held
    if (!free && !u_harness.u_check.let_go_q && chance(4)) begin
      absorb_agent = any_agent();
      if (!u_harness.u_check.evicted_q[absorb_agent]) begin
        absorb_valid = 1'b1;
        absorb_flush = chance(40);
      end
    end

    if (free) quiet_tracker_events();

    #1;
    relk_accept = u_harness.relk_req && (chance(50) || at(u_harness.u_check.relk_age_q, t.accept + 1));
    wr_accept = u_harness.wr_req && !u_harness.u_check.wr_out_q &&
        (chance(50) || at(u_harness.u_check.wr_age_q, t.accept + 1));
    release_accept = u_harness.release_req && (chance(50) || at(u_harness.u_check.release_age_q, t.accept + 1));
    handoff_accept = u_harness.handoff_req && (chance(50) || at(u_harness.u_check.handoff_age_q, t.accept + 1));
    rd_accept = rd_accept || u_harness.rd_req && !u_harness.u_check.read_out_q &&
        (chance(50) || at(u_harness.u_check.rd_age_q, t.accept + 1));
    mw_accept = u_harness.mw_req && (chance(50) || at(u_harness.u_check.mw_age_q, t.accept + 1));
    job_accept = job_accept || u_harness.job_req && (chance(50) || at(u_harness.u_check.job_age_q, t.accept + 1));
    comp_accept = u_harness.comp_req && (chance(50) || at(u_harness.u_check.comp_age_q, t.accept + 1));
  endtask

  task automatic quiet_tracker_events();
    lookup_valid = 1'b0;
    absorb_valid = 1'b0;
    rsp_valid = 1'b0;
    snoop_data_valid = 1'b0;
    rd_done = 1'b0;
    fill_done = 1'b0;
    victim_go = 1'b0;
    victim_refused = 1'b0;
    victim_done = 1'b0;
    wr_done = 1'b0;
    name_send = 1'b0;
    bind_valid = 1'b0;
    mw_done = 1'b0;
    job_accept = 1'b0;
    rd_accept = 1'b0;
  endtask

  task automatic quiet_events();
    alloc_valid = 1'b0;
    alloc_req = '0;
    spec_issued = 1'b0;
    lookup_victim = 1'b0;
    decision = '0;
    wake = '0;
    absorb_agent = '0;
    absorb_flush = 1'b0;
    rsp_op = RIN_SNOOP_ACK;
    rsp_agent = '0;
    rsp_state = ST_I;
    snoop_data_agent = '0;
    snoop_data_state = ST_I;
    bind_entry = '0;
    quiet_tracker_events();
  endtask

  task automatic quiet_inputs();
    quiet_events();
    relk_accept = 1'b0;
    wr_accept = 1'b0;
    release_accept = 1'b0;
    handoff_accept = 1'b0;
    mw_accept = 1'b0;
    comp_accept = 1'b0;
  endtask

  task automatic lighten();
    load_pct = 30;
  endtask

  task automatic report();
    $display("tracker sim: %0d cycles, %0d transactions, %0d parks, %0d refusals, %0d held misses, %0d rewrites, longest hold %0d of bound %0d",
             CYCLES, transactions, parks, refusals, held_misses, rewrites, longest, longest_bound);
  endtask

  function automatic logic events_seen();
    return transactions > 100 && parks > 0 && refusals > 0 && held_misses > 0 && rewrites > 0;
  endfunction

`include "sph_formal_sim_run.svh"

endmodule
