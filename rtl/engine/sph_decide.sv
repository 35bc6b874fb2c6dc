// Directory decision shared by all trackers, over cycles 4 and 5. Cycle 4
// selects the lookup's tracker, decodes the directory field, takes out the
// evictions absorbed by that tracker, one absorbed in cycle 4 included, works
// out the terms and the plan from them, and registers the plan. Cycle 5 fans
// the plan out to the trackers, where the named one loads it, and offers its
// first snoop job or memory read straight to the engine ports.
module sph_decide
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Cycle 4
    input logic                              lk_valid_i,
    // The victim entry is for the back-invalidation slots
    /* verilator lint_off UNUSEDSIGNAL */
    input sf_lookup_rsp_t                    lk_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [NUM_TRACKERS-1:0] lk_trackers_i,
    input logic                              lk_victim_i,
    input decide_in_t                        trackers_i       [NUM_TRACKERS],
    input logic                              absorb_valid_i,
    input logic           [NUM_TRACKERS-1:0] absorb_trackers_i,
    input agent_t                            absorb_agent_i,
    input logic                              absorb_flush_i,
    input logic           [    SF_BANKS-1:0] wake_i,

    // Cycle 5
    output logic      [NUM_TRACKERS-1:0] decision_hit_o,
    output tracker_t                     decision_tracker_o,
    output logic                         decision_victim_o,
    output decision_t                    decision_o,

    output logic     direct_job_valid_o,
    output snp_job_t direct_job_o,
    output logic     direct_read_valid_o,
    output mem_rd_t  direct_read_o
);

  `include "sph_assert.svh"

  // Lookup result as registered in cycle 4
  typedef struct packed {
    logic      park;
    logic      need_victim;
    logic      recover;
    logic      hit;
    logic      wake_seen;
    logic      stash_way;
    way_t      way;
    dir_live_t stored;
  } lookup_stage_t;

  typedef struct packed {
    dir_live_t  live;
    agent_vec_t requester_bit;
    agent_vec_t owner_bit;
    agent_vec_t others;
    logic       count_mode;
    logic       owner_is_requester;
    logic       other_owner;
    logic       alone;
    logic       upgrade_in_place;
    logic       others_any;
    logic       kill_any;
    logic       op_shared;
    logic       op_owned;
    logic       op_upgrade;
    logic       op_atomic;
    logic       op_io_read;
    logic       op_io_write;
    logic       io_full;
    agent_vec_t holders;
    logic       holders_any;
    logic       absorbed_any;
    agent_cnt_t count_next;
    logic       stash_go;
    logic       stash_whole;
    logic       stash_dropped;
    agent_vec_t stash_bit;
  } plan_terms_t;

  logic                             valid_q;
  logic          [NUM_TRACKERS-1:0] hit_q;
  tracker_t                         tracker_q;
  logic                             victim_q;
  lookup_stage_t                    lookup_q;
  lookup_stage_t                    lookup_d;
  decide_in_t                       tracker_in_q;
  decide_in_t                       tracker_in_d;
  decide_in_t                       tracker_in_plain;
  decide_in_t                       tracker_in_absorbed;
  plan_terms_t                      terms_q;
  plan_terms_t                      terms_d;
  plan_terms_t                      terms_plain;
  plan_terms_t                      terms_absorbed;
  tracker_t                         lookup_tracker;
  logic                             absorb_now;

  decision_t                        early_plain;
  decision_t                        early_absorbed;
  logic                             job_first_plain;
  logic                             job_first_absorbed;
  logic                             read_first_plain;
  logic                             read_first_absorbed;
  logic                             job_first_q;
  logic                             read_first_q;

  // Cycle 4. The lookup's and the absorb's home ids come decoded to the
  // trackers, so the tracker's inputs are picked by a one-hot select.
  assign lookup_tracker = tracker_t'(lk_rsp_i.hid);
  assign absorb_now = absorb_valid_i && ((absorb_trackers_i & lk_trackers_i) != '0);

  always_comb begin
    lookup_d.park = lk_rsp_i.park;
    lookup_d.need_victim = lk_rsp_i.need_victim;
    lookup_d.recover = lk_rsp_i.recover || (lk_rsp_i.hit &&
        (lk_rsp_i.dir.kind == DIR_SHARED_ALL || lk_rsp_i.dir.kind == DIR_RETIRED));
    lookup_d.hit = lk_rsp_i.hit;
    lookup_d.stash_way = lk_rsp_i.stash_way;
    lookup_d.way = lk_rsp_i.way;
    lookup_d.stored = lk_rsp_i.hit ? dir_decode(lk_rsp_i.dir) : '0;
    // A wake of the bank in this cycle would reach neither the snoop filter's
    // flag nor the tracker, which only sees the decision in cycle 5
    lookup_d.wake_seen = lk_rsp_i.wake_seen || wake_i[lk_rsp_i.set[BANK_W-1:0]];

    // An eviction absorbed in this cycle lands in the tracker before its
    // decision, so it is folded in here as the tracker will count it. The
    // absorb's match comes late, so the terms and the first job and read are
    // worked out both with and without it, and the match picks one.
    tracker_in_plain = '0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      tracker_in_plain = tracker_in_plain | (lk_trackers_i[t] ? trackers_i[t] : '0);
    end
    tracker_in_absorbed = tracker_in_plain;
    tracker_in_absorbed.absorbed[absorb_agent_i] = 1'b1;
    tracker_in_absorbed.absorbed_count = tracker_in_plain.absorbed_count + 1'b1;
    if (absorb_flush_i) begin
      tracker_in_absorbed.read_needed = 1'b0;
    end
  end

  assign tracker_in_d = absorb_now ? tracker_in_absorbed : tracker_in_plain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      hit_q     <= '0;
      tracker_q <= '0;
      victim_q  <= 1'b0;
    end else begin
      valid_q   <= lk_valid_i;
      hit_q     <= lk_valid_i ? lk_trackers_i : '0;
      tracker_q <= lookup_tracker;
      victim_q  <= lk_valid_i && lk_victim_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
      tracker_in_q <= '0;
      terms_q <= '0;
    end else if (lk_valid_i) begin
      lookup_q <= lookup_d;
      tracker_in_q <= tracker_in_d;
      terms_q <= terms_d;
    end
  end

  // Terms of the plan that only need the stored state and the tracker's inputs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic plan_terms_t plan_terms(lookup_stage_t lookup, decide_in_t tracker);
    /* verilator lint_on UNUSEDSIGNAL */
    plan_terms_t terms;
    logic        owner_gone;

    // Stored state with absorbed evictions taken out
    terms.live = lookup.stored;
    owner_gone = lookup.stored.owner_valid && tracker.absorbed[lookup.stored.owner];
    if (owner_gone) begin
      terms.live.owner_valid = 1'b0;
    end
    terms.live.sharers = lookup.stored.sharers & ~tracker.absorbed;
    if (lookup.stored.kind == DIR_COUNT) begin
      terms.live.count = lookup.stored.count - tracker.absorbed_count + agent_cnt_t'(owner_gone);
    end

    // An I/O access has no requesting agent, so agent 0 is never left out
    terms.op_io_read = (tracker.op == HOP_IO_READ);
    terms.op_io_write = (tracker.op == HOP_IO_WRITE);
    terms.count_mode = (terms.live.kind == DIR_COUNT);
    terms.requester_bit = (terms.op_io_read || terms.op_io_write) ? '0 :
        (agent_vec_t'(1) << tracker.agent);
    terms.owner_bit = terms.live.owner_valid ? (agent_vec_t'(1) << terms.live.owner) : '0;
    terms.owner_is_requester = terms.live.owner_valid && (terms.requester_bit != '0) &&
        (terms.live.owner == tracker.agent);
    terms.other_owner = terms.live.owner_valid && !terms.owner_is_requester;
    terms.others = terms.live.sharers & ~terms.requester_bit & ~terms.owner_bit;
    terms.alone = terms.count_mode ? (terms.live.count == '0) : (terms.others == '0);
    terms.count_next = terms.live.count + 1'b1;
    terms.others_any = (terms.others != '0);
    terms.kill_any = terms.others_any || terms.other_owner;
    terms.op_shared = (tracker.op == HOP_FETCH_SHARED);
    terms.op_owned = (tracker.op == HOP_FETCH_OWNED);
    terms.op_upgrade = (tracker.op == HOP_UPGRADE);
    terms.op_atomic = (tracker.op == HOP_ATOMIC);
    terms.io_full = tracker.io_full;
    terms.holders = terms.live.sharers & ~terms.owner_bit;
    terms.holders_any = terms.count_mode ? (terms.live.count != '0) : (terms.holders != '0);
    terms.absorbed_any = (tracker.absorbed_count != '0);
    terms.upgrade_in_place = (tracker.op == HOP_UPGRADE) &&
        (terms.owner_is_requester || (!terms.count_mode && terms.live.sharers[tracker.agent]));

    // Stash of an I/O write, which goes on only with a way
    terms.stash_go = terms.op_io_write && tracker.stash && lookup.stash_way;
    terms.stash_whole = terms.stash_go && !tracker.io_full;
    terms.stash_dropped = terms.op_io_write && tracker.stash && !lookup.stash_way;
    terms.stash_bit = agent_vec_t'(1) << tracker.stash_target;
    return terms;
  endfunction

  // The plan for one lookup result, worked out in cycle 4 on the fresh terms
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decision_t plan(lookup_stage_t lookup, decide_in_t tracker,
                                     plan_terms_t terms);
    /* verilator lint_on UNUSEDSIGNAL */
    decision_t  decision;
    dir_live_t  live;
    agent_vec_t requester_bit;
    agent_vec_t owner_bit;
    agent_vec_t other_owner_bit;
    agent_vec_t all_agents;
    agent_vec_t others;
    logic       count_mode;
    logic       owner_is_requester;
    logic       other_owner;
    logic       upgrade_in_place;
    logic       alone;
    snp_op_e    sharer_job_op;
    snp_op_e    owner_job_op;
    agent_vec_t sharer_targets;

    live = terms.live;
    sharer_job_op = SNP_KILL;
    owner_job_op = SNP_RECALL;
    sharer_targets = '0;
    count_mode = terms.count_mode;
    requester_bit = terms.requester_bit;
    owner_bit = terms.owner_bit;
    owner_is_requester = terms.owner_is_requester;
    other_owner = terms.other_owner;
    others = terms.others;
    alone = terms.alone;
    upgrade_in_place = terms.upgrade_in_place;
    all_agents = '1;
    other_owner_bit = other_owner ? owner_bit : '0;

    decision = '0;
    decision.way = lookup.way;
    decision.way_valid = lookup.hit || terms.op_shared || terms.op_owned || terms.op_upgrade;
    decision.write_entry = 1'b1;
    decision.modify = MODIFY_NONE;
    decision.wake_seen = lookup.wake_seen;
    decision.comp_kind = COMP_FILL;
    decision.grant = ST_M;
    decision.snooped_owner = live.owner;

    // Requester as sole owner, the end state of every request for M
    decision.live = '0;
    decision.live.kind = DIR_EXACT;
    decision.live.owner_valid = 1'b1;
    decision.live.owner = tracker.agent;

    if (lookup.park || lookup.need_victim) begin
      decision.park = 1'b1;
      decision.give_back = lookup.need_victim;
      decision.live = '0;

    end else if (lookup.recover) begin
      // Every agent answers and gives up its copy, an owner with its data
      decision.job_a_valid = 1'b1;
      decision.job_a_op = SNP_RECOVER;
      decision.job_a_targets = all_agents;
      decision.owed = all_agents;
      decision.must = all_agents;
      decision.comp_needed = 1'b1;
      decision.data_src = SRC_RECALL;
      decision.grant = terms.op_shared ? ST_E : ST_M;
      decision.error = !(terms.op_shared || terms.op_owned || terms.op_upgrade ||
                         terms.op_atomic || terms.op_io_read || terms.op_io_write);

      // Nothing stays cached after an atomic or I/O access, and the recovered
      // data goes to memory for an atomic or a write
      if (terms.op_atomic || terms.op_io_read || terms.op_io_write) begin
        decision.live  = '0;
        decision.grant = ST_I;
      end
      if (terms.op_atomic) begin
        decision.comp_kind = COMP_ATOMIC_OLD;
        decision.mem_write = 1'b1;
        decision.modify = MODIFY_ATOMIC;
      end
      if (terms.op_io_read) begin
        decision.comp_kind = COMP_IO_READ;
      end
      if (terms.op_io_write) begin
        decision.comp_needed = 1'b0;
        decision.mem_write = 1'b1;
        decision.modify = MODIFY_IO;
      end

    end else begin
      // One-hot by construction; checked below, because the terms are
      // unknown before the first reset
      case (1'b1)
        terms.op_shared: begin
          decision.comp_needed = 1'b1;
          decision.data_src = SRC_MEMORY;
          if (other_owner) begin
            decision.job_a_valid = 1'b1;
            decision.job_a_op = SNP_FWD_SHARED;
            decision.job_a_targets = owner_bit;
            decision.owed = owner_bit;
            decision.must = owner_bit;
            decision.comp_needed = 1'b0;
            decision.data_src = SRC_FORWARD;
            decision.owner_snooped = 1'b1;
            decision.forward_shared = 1'b1;
          end
          decision.error = owner_is_requester;
          if (!live.owner_valid && alone) begin
            decision.grant = ST_E;
          end else begin
            decision.grant = ST_S;
            decision.live = live;
            decision.live.kind = count_mode ? DIR_COUNT : DIR_EXACT;
            if (count_mode) begin
              decision.live.count = terms.count_next;
            end else begin
              decision.live.sharers = live.sharers | requester_bit;
            end
          end
        end

        terms.op_owned, terms.op_upgrade: begin
          decision.comp_needed = 1'b1;
          decision.data_src = SRC_MEMORY;
          decision.error = terms.op_owned && owner_is_requester;

          if (upgrade_in_place) begin
            // Requester keeps its data, every other copy is killed
            decision.comp_kind = COMP_UPGRADED;
            decision.data_src  = SRC_NONE;
            if (count_mode && !alone) begin
              decision.job_a_valid = 1'b1;
              decision.job_a_op = SNP_KILL_ALL;
              decision.job_a_targets = ~requester_bit;
              decision.owed = ~requester_bit;
              decision.counted = ~requester_bit;
              decision.holders_needed = live.count;
            end else if (!count_mode && terms.kill_any) begin
              decision.job_a_valid = 1'b1;
              decision.job_a_op = SNP_KILL;
              decision.job_a_targets = others | other_owner_bit;
              decision.owed = others | other_owner_bit;
              decision.must = others | other_owner_bit;
            end

          end else if (other_owner && alone) begin
            decision.job_a_valid = 1'b1;
            decision.job_a_op = SNP_FWD_OWNED;
            decision.job_a_targets = owner_bit;
            decision.owed = owner_bit;
            decision.must = owner_bit;
            decision.comp_needed = 1'b0;
            decision.data_src = SRC_FORWARD;
            decision.owner_snooped = 1'b1;

          end else begin
            // Kill the sharers, and take the data from the owner or memory
            if (count_mode && !alone) begin
              decision.job_a_valid = 1'b1;
              decision.job_a_op = SNP_KILL_ALL;
              if (terms.op_upgrade) begin
                decision.job_a_targets = ~owner_bit;
                decision.must = requester_bit;
              end else begin
                decision.job_a_targets = ~owner_bit & ~requester_bit;
              end
              decision.owed = decision.job_a_targets;
              decision.counted = decision.job_a_targets;
              decision.holders_needed = live.count;
            end else if (!count_mode && terms.others_any) begin
              decision.job_a_valid = 1'b1;
              decision.job_a_op = SNP_KILL;
              decision.job_a_targets = others;
              decision.owed = others;
              decision.must = others;
            end
            if (other_owner) begin
              decision.job_b_valid = 1'b1;
              decision.job_b_op = SNP_RECALL;
              decision.job_b_targets = owner_bit;
              decision.owed = decision.owed | owner_bit;
              decision.must = decision.must | owner_bit;
              decision.data_src = SRC_RECALL;
              decision.owner_snooped = 1'b1;
            end
          end
        end

        terms.op_atomic, terms.op_io_write: begin
          // Every copy goes, the requester's own included. The owner is
          // recalled, or killed by a write of the whole line.
          decision.live = '0;
          decision.grant = ST_I;
          decision.mem_write = 1'b1;
          if (terms.op_atomic) begin
            decision.comp_needed = 1'b1;
            decision.comp_kind = COMP_ATOMIC_OLD;
            decision.data_src = SRC_MEMORY;
            decision.modify = MODIFY_ATOMIC;
          end else begin
            decision.modify = MODIFY_IO;
          end

          if (count_mode && terms.holders_any) begin
            sharer_job_op = SNP_KILL_ALL;
            sharer_targets = ~owner_bit;
            decision.counted = ~owner_bit;
            decision.holders_needed = live.count;
          end else begin
            sharer_job_op  = SNP_KILL;
            sharer_targets = terms.holders;
            decision.must  = terms.holders;
          end
          owner_job_op  = (terms.op_io_write && terms.io_full) ? SNP_KILL : SNP_RECALL;
          decision.owed = sharer_targets | owner_bit;
          decision.must = decision.must | owner_bit;
          if (live.owner_valid && owner_job_op == SNP_RECALL) begin
            decision.data_src = SRC_RECALL;
            decision.owner_snooped = 1'b1;
          end else if (terms.stash_whole) begin
            decision.data_src = SRC_MEMORY;
          end

          // The owner's job goes first when there is no sharer to kill, so
          // that it takes the direct path
          if (terms.holders_any) begin
            decision.job_a_valid = 1'b1;
            decision.job_a_op = sharer_job_op;
            decision.job_a_targets = sharer_targets;
            decision.job_b_valid = live.owner_valid;
            decision.job_b_op = owner_job_op;
            decision.job_b_targets = owner_bit;
          end else begin
            decision.job_a_valid = live.owner_valid;
            decision.job_a_op = owner_job_op;
            decision.job_a_targets = owner_bit;
          end
        end

        terms.op_io_read: begin
          // A copy from the owner, who keeps its state, or memory data. The
          // entry is given back unchanged unless an eviction edited it.
          decision.live = live;
          decision.grant = ST_I;
          decision.comp_needed = 1'b1;
          decision.comp_kind = COMP_IO_READ;
          decision.data_src = SRC_MEMORY;
          decision.write_entry = terms.absorbed_any;
          if (live.owner_valid) begin
            decision.job_a_valid = 1'b1;
            decision.job_a_op = SNP_COPY;
            decision.job_a_targets = owner_bit;
            decision.owed = owner_bit;
            decision.must = owner_bit;
            decision.data_src = SRC_RECALL;
            decision.owner_snooped = 1'b1;
            decision.owner_keeps = 1'b1;
          end
        end

        default: begin
          decision.error = 1'b1;
          decision.live  = live;
        end
      endcase
    end

    // Stash phase. The stash snoop is the first job when the first phase has
    // none, so that it takes the direct path.
    decision.stash_target = tracker.stash_target;
    if (!decision.park) begin
      decision.stash_dropped = terms.stash_dropped;
      if (terms.stash_go) begin
        decision.way_valid = 1'b1;
        decision.stash_go = 1'b1;
        decision.stash_whole = terms.stash_whole;
        decision.stash_with_first = (decision.owed & terms.stash_bit) == '0;
        if (!decision.job_a_valid) begin
          decision.job_a_valid = 1'b1;
          decision.job_a_op = SNP_STASH;
          decision.job_a_targets = terms.stash_bit;
        end
      end
    end
    return decision;
  endfunction

  // Terms and plans with and without this cycle's absorb. The plan fans out
  // to every tracker's entry, owed answers and jobs, so it is registered here
  // and cycle 5 only fans it out. The terms are registered for the checks.
  decision_t decision_q;

  assign terms_plain = plan_terms(lookup_d, tracker_in_plain);
  assign terms_absorbed = plan_terms(lookup_d, tracker_in_absorbed);
  assign terms_d = absorb_now ? terms_absorbed : terms_plain;
  assign early_plain = plan(lookup_d, tracker_in_plain, terms_plain);
  assign early_absorbed = plan(lookup_d, tracker_in_absorbed, terms_absorbed);
  assign decision_o = decision_q;

  // Only the bits that pick the direct job and read are used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_first(decision_t early);
    return !early.park && early.job_a_valid;
  endfunction

  function automatic logic read_first(decision_t early, decide_in_t tracker);
    return !early.park && (early.comp_needed || early.stash_whole) &&
        early.data_src == SRC_MEMORY && tracker.read_needed;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_first_plain = job_first(early_plain);
  assign job_first_absorbed = job_first(early_absorbed);
  assign read_first_plain = read_first(early_plain, tracker_in_plain);
  assign read_first_absorbed = read_first(early_absorbed, tracker_in_absorbed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_first_q  <= 1'b0;
      read_first_q <= 1'b0;
      decision_q   <= '0;
    end else if (lk_valid_i) begin
      job_first_q  <= absorb_now ? job_first_absorbed : job_first_plain;
      read_first_q <= absorb_now ? read_first_absorbed : read_first_plain;
      decision_q   <= absorb_now ? early_absorbed : early_plain;
    end
  end

  assign decision_hit_o = hit_q;
  assign decision_tracker_o = tracker_q;
  assign decision_victim_o = victim_q;

  // First job and memory read, unless the tracker holds its miss for a victim
  assign direct_job_valid_o = valid_q && !victim_q && job_first_q;
  assign direct_job_o = '{
          hid: hid_t'(tracker_q),
          ack_hid: hid_t'(tracker_q),
          op: decision_o.job_a_op,
          targets: decision_o.job_a_targets,
          line: tracker_in_q.line,
          requester: tracker_in_q.agent,
          requester_txn: tracker_in_q.txn
      };

  assign direct_read_valid_o = valid_q && !victim_q && read_first_q;
  assign direct_read_o = '{tracker: tracker_q, line: tracker_in_q.line};

  `SPH_ASSERT(lookup_for_tracker_a, lk_valid_i |-> int'(lk_rsp_i.hid) < NUM_TRACKERS, clk_i, rst_ni)
  `SPH_ASSERT(lookup_trackers_a,
              lk_valid_i |-> lk_trackers_i == (NUM_TRACKERS'(1) << lookup_tracker), clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(decision_hit_known_a, decision_hit_o, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(decision_hit_onehot_a, decision_hit_o, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(op_onehot_a, {terms_q.op_shared, terms_q.op_owned, terms_q.op_upgrade,
                                    terms_q.op_atomic, terms_q.op_io_read, terms_q.op_io_write},
                      clk_i, rst_ni)
  `SPH_ASSERT(early_plan_a, valid_q |-> decision_q == plan(lookup_q, tracker_in_q, terms_q), clk_i,
              rst_ni)
  `SPH_ASSERT(early_job_a, valid_q |-> job_first_q == (!decision_o.park && decision_o.job_a_valid),
              clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(early_read_a,
              valid_q |-> read_first_q == (!decision_o.park &&
                                           (decision_o.comp_needed || decision_o.stash_whole) &&
                                           decision_o.data_src == SRC_MEMORY &&
                                           tracker_in_q.read_needed), clk_i, rst_ni)
  `SPH_ASSERT(stash_only_io_write_a,
              valid_q |-> !(decision_o.stash_go || decision_o.stash_dropped) || terms_q.op_io_write,
              clk_i, rst_ni)
  `SPH_ASSERT(stash_go_or_dropped_a, valid_q |-> !(decision_o.stash_go && decision_o.stash_dropped),
              clk_i, rst_ni)
  `SPH_ASSERT(stash_first_job_alone_a,
              (valid_q && decision_o.job_a_valid && decision_o.job_a_op == SNP_STASH) |->
                  (decision_o.stash_with_first && !decision_o.job_b_valid &&
                   decision_o.owed == '0), clk_i, rst_ni)
  // verilog_format: on

endmodule
