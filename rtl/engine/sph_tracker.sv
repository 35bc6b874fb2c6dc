// One transaction tracker, from allocation to the release of its line. It waits
// for its lookup (parking and looking up again while the set is full), then runs
// the plan from sph_decide: snoops, a memory read and the completion. Meanwhile
// we collect the answers and apply absorbed evictions to our live copy of the
// directory entry. Once the outcome is final the entry is written, and the line
// either passes to the done-ack entry named in the completion or is released by
// the tracker itself after the requester's done-ack.
module sph_tracker
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
#(
    parameter int unsigned ID = 0,
    parameter int unsigned FREE_BOUND = 50000
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation and speculative read
    input logic     alloc_valid_i,
    input trk_req_t alloc_req_i,
    input logic     spec_issued_i,

    // Lookup result and decision
    output decide_in_t                decide_o,
    input  logic                      lookup_valid_i,
    input  logic                      lookup_victim_i,
    input  decision_t                 decision_i,
    input  logic       [SF_BANKS-1:0] wake_i,

    // Events for this tracker
    input logic    absorb_valid_i,
    input agent_t  absorb_agent_i,
    input logic    absorb_flush_i,
    input logic    rsp_valid_i,
    input rin_op_e rsp_op_i,
    input agent_t  rsp_agent_i,
    input state_e  rsp_state_i,
    input logic    snoop_data_valid_i,
    input agent_t  snoop_data_agent_i,
    input state_e  snoop_data_state_i,
    input logic    rd_done_i,
    input logic    fill_done_i,

    // Victim slot outcome
    input logic victim_go_i,
    input logic victim_refused_i,
    input logic victim_done_i,

    // Snoop filter
    output logic      relk_req_o,
    input  logic      relk_accept_i,
    output logic      wr_req_o,
    output logic      wr_write_o,
    output dir_live_t live_o,
    output way_t      way_o,
    input  logic      wr_accept_i,
    input  logic      wr_done_i,
    output logic      wr_handoff_o,
    output logic      release_req_o,
    input  logic      release_accept_i,

    // Done-ack entry
    output logic      ack_named_o,
    input  logic      bind_valid_i,
    input  done_ack_t bind_entry_i,
    output done_ack_t entry_o,
    output logic      handoff_req_o,
    input  logic      handoff_accept_i,

    // Memory
    output logic rd_req_o,
    input  logic rd_accept_i,
    output logic rd_drop_o,
    output logic mw_req_o,
    input  logic mw_accept_i,
    input  logic mw_done_i,

    // Snoops, completion and errors
    output logic       job_req_o,
    output snp_job_t   job_o,
    input  logic       job_accept_i,
    output logic       comp_req_o,
    output comp_req_t  comp_o,
    input  logic       comp_accept_i,
    output logic       err_req_o,
    output err_event_t err_o,
    input  logic       err_accept_i,

    output line_addr_t line_o,
    output logic       free_o
);

  `include "sph_assert.svh"

  typedef enum logic [3:0] {
    TRK_FREE           = 4'd0,
    TRK_LOOKUP         = 4'd1,
    TRK_GIVE_BACK      = 4'd2,
    TRK_GIVE_BACK_WAIT = 4'd3,
    TRK_PARK           = 4'd4,
    TRK_RELOOK         = 4'd5,
    TRK_RUN            = 4'd6,
    TRK_MEM_WRITE      = 4'd7,
    TRK_MEM_WRITE_WAIT = 4'd8,
    TRK_WRITE          = 4'd9,
    TRK_WRITE_WAIT     = 4'd10,
    TRK_RELEASE        = 4'd11,
    TRK_DRAIN          = 4'd12,
    TRK_VICTIM         = 4'd13,
    TRK_HANDOFF        = 4'd14
  } trk_state_e;

  trk_state_e state_q, state_d;
  trk_req_t req_q, req_d;
  way_t way_q, way_d;
  dir_live_t live_q, live_d;

  // Evictions before the decision
  agent_vec_t absorbed_q, absorbed_d;
  agent_cnt_t absorbed_count_q, absorbed_count_d;
  agent_vec_t evicted_owed_q, evicted_owed_d;

  // Data slot and memory read
  logic flush_seen_q, flush_seen_d;
  logic [1:0] flush_delay_q, flush_delay_d;
  logic link_data_q, link_data_d;
  logic read_outstanding_q, read_outstanding_d;
  logic read_tainted_q, read_tainted_d;
  logic mem_valid_q, mem_valid_d;
  logic rd_pending_q, rd_pending_d;
  logic rd_drop_q, rd_drop_d;
  logic mw_needed_q, mw_needed_d;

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
  logic comp_pending_q, comp_pending_d;
  logic comp_sent_q, comp_sent_d;
  data_src_e data_src_q, data_src_d;
  logic owner_snooped_q, owner_snooped_d;
  agent_t snooped_owner_q, snooped_owner_d;
  logic forward_shared_q, forward_shared_d;
  logic done_ack_seen_q, done_ack_seen_d;
  logic fill_pending_q, fill_pending_d;

  // Name that the requester acknowledges: a done-ack entry or the tracker
  logic ack_named_q, ack_named_d;
  logic entry_valid_q, entry_valid_d;
  done_ack_t entry_q, entry_d;

  // Victim slot
  logic victim_q, victim_d;
  logic victim_done_q, victim_done_d;
  logic go_seen_q, go_seen_d;
  logic refused_seen_q, refused_seen_d;

  // Snoop filter write
  logic wake_latched_q, wake_latched_d;
  logic rewrite_q, rewrite_d;
  logic written_live_q, written_live_d;

  logic err_pending_q, err_pending_d;
  agent_t err_agent_q, err_agent_d;
  logic       free_q;

  // Collector
  logic       collect_load;
  logic       rsp_answer;
  logic       rsp_expected;
  logic       data_expected;
  logic       evict_owes;
  logic       needed_in;
  logic       all_in;
  agent_vec_t owed;
  agent_vec_t owed_now;
  agent_vec_t evicted_now;

  logic       deciding;
  logic       before_plan;
  logic       absorb_edit;
  logic       wake_now;
  logic       data_ready;
  logic       comp_ready;
  logic       mem_wanted;
  logic       finished;
  logic       done_ack_now;
  logic       self_ack_owed;
  logic       naming;
  hid_t       ack_hid;
  logic       job_forward;
  logic       victim_clear;
  logic       go_now;
  logic       refused_now;
  logic       held_recover;
  agent_vec_t collect_owed;
  logic       usable_read;
  logic       write_now;
  logic       fresh_memory;
  logic       rsp_error;
  logic       data_error;
  logic       absorb_error;
  logic       decide_error;

  assign wake_now = wake_i[line_bank(req_q.line)];
  assign deciding = (state_q == TRK_LOOKUP) && lookup_valid_i;
  assign go_now = (state_q == TRK_VICTIM) && (victim_go_i || go_seen_q);
  assign refused_now = (state_q == TRK_VICTIM) && !go_now && (victim_refused_i || refused_seen_q);

  // A held miss counts as before its plan until the slot says go, so an
  // eviction met meanwhile is kept for the lookup that follows a refusal
  assign before_plan = (state_q inside {TRK_LOOKUP, TRK_GIVE_BACK, TRK_GIVE_BACK_WAIT, TRK_PARK,
                                        TRK_RELOOK, TRK_VICTIM}) &&
      !(deciding && !decision_i.park && !lookup_victim_i) && !go_now;

  // A held miss has no snoops, or a recover broadcast when its set has a
  // retired way, so its answer plan is rebuilt from the loaded job at go
  assign held_recover = job_a_valid_q && (job_a_op_q == SNP_RECOVER);
  assign collect_load = (deciding && !decision_i.park && !lookup_victim_i) || go_now;
  assign collect_owed = go_now ? (held_recover ? '1 : '0) : decision_i.owed;
  assign absorb_edit = absorb_valid_i && !before_plan && !evict_owes;
  assign rsp_answer = rsp_valid_i && (rsp_op_i != RIN_DONE_ACK);
  assign owed_now = collect_load ? collect_owed : owed;

  // An owner's eviction can be absorbed in the cycle its forward-done arrives,
  // and the answer must already see it
  assign evicted_now = evicted_owed_q |
      ((absorb_valid_i && !before_plan && evict_owes) ? (agent_vec_t'(1) << absorb_agent_i) : '0);

  sph_snoop_collect u_collect (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_i          (collect_load),
      .owed_i          (collect_owed),
      .must_i          (go_now ? collect_owed : decision_i.must),
      .counted_i       (go_now ? '0 : decision_i.counted),
      .holders_needed_i(go_now ? '0 : decision_i.holders_needed),
      .rsp_valid_i     (rsp_answer),
      .rsp_agent_i     (rsp_agent_i),
      .rsp_holder_i    (rsp_op_i == RIN_SNOOP_ACK && rsp_state_i != ST_I),
      .rsp_expected_o  (rsp_expected),
      .data_valid_i    (snoop_data_valid_i),
      .data_agent_i    (snoop_data_agent_i),
      .data_expected_o (data_expected),
      .evict_valid_i   (absorb_valid_i && !before_plan),
      .evict_agent_i   (absorb_agent_i),
      .evict_owes_o    (evict_owes),
      .owed_o          (owed),
      .needed_in_o     (needed_in),
      .all_in_o        (all_in)
  );

  // Data and completion readiness. A fill from memory goes to the router once
  // memory is settled as the source and a read that will land in the slot is
  // out, and the router waits there for the beats. A read that met the drop
  // flag may have lost a beat, so it is waited for and read again.
  assign fresh_memory = rd_done_i && !read_tainted_q && !rd_drop_q;
  assign usable_read = mem_valid_q || fresh_memory ||
      (read_outstanding_q && !read_tainted_q && !rd_drop_q);
  assign data_ready = link_data_q ||
      (data_src_q == SRC_MEMORY && usable_read && !flush_seen_q);
  assign comp_ready = (state_q == TRK_RUN) && comp_needed_q && !comp_sent_q &&
      (comp_kind_q == COMP_UPGRADED || data_ready) && needed_in;
  assign mem_wanted = (state_q == TRK_RUN) && comp_needed_q && !comp_sent_q &&
      (data_src_q == SRC_MEMORY) && !flush_seen_q && !link_data_q && !mem_valid_q &&
      !read_outstanding_q;
  // Only a tracker that named itself waits for the done-ack before its write
  assign self_ack_owed = ack_named_q && !entry_valid_q;
  assign done_ack_now = rsp_valid_i && (rsp_op_i == RIN_DONE_ACK) && self_ack_owed &&
      !done_ack_seen_q;
  assign job_forward = deciding ?
      (decision_i.job_a_valid && (decision_i.job_a_op inside {SNP_FWD_SHARED, SNP_FWD_OWNED})) :
      (job_a_valid_q && (job_a_op_q inside {SNP_FWD_SHARED, SNP_FWD_OWNED}));
  assign naming = !ack_named_q && (comp_accept_i || (job_accept_i && job_forward));
  assign victim_clear = !victim_q || victim_done_q;

  // Flush beats reach the slot two cycles after their absorb
  assign finished = (state_q == TRK_RUN) && !job_a_valid_q && !job_b_valid_q && all_in &&
      (!comp_needed_q || comp_sent_q) && !comp_pending_q &&
      (!self_ack_owed || done_ack_seen_q || done_ack_now) && (flush_delay_q == '0);
  assign write_now = finished && !mw_needed_q && victim_clear;

  always_comb begin
    state_d = state_q;
    req_d = req_q;
    way_d = way_q;
    live_d = live_q;
    absorbed_d = absorbed_q;
    absorbed_count_d = absorbed_count_q;
    evicted_owed_d = evicted_owed_q;
    flush_seen_d = flush_seen_q;
    flush_delay_d = {flush_delay_q[0], 1'b0};
    link_data_d = link_data_q || flush_delay_q[1];
    read_outstanding_d = read_outstanding_q;
    read_tainted_d = read_tainted_q || (read_outstanding_q && rd_drop_q);
    mem_valid_d = mem_valid_q;
    rd_pending_d = rd_pending_q;
    mw_needed_d = mw_needed_q;
    job_a_valid_d = job_a_valid_q;
    job_a_op_d = job_a_op_q;
    job_a_targets_d = job_a_targets_q;
    job_b_valid_d = job_b_valid_q;
    job_b_op_d = job_b_op_q;
    job_b_targets_d = job_b_targets_q;
    comp_needed_d = comp_needed_q;
    comp_kind_d = comp_kind_q;
    grant_d = grant_q;
    comp_pending_d = comp_pending_q;
    comp_sent_d = comp_sent_q;
    data_src_d = data_src_q;
    owner_snooped_d = owner_snooped_q;
    snooped_owner_d = snooped_owner_q;
    forward_shared_d = forward_shared_q;
    done_ack_seen_d = done_ack_seen_q;
    fill_pending_d = fill_pending_q && !fill_done_i;
    ack_named_d = ack_named_q || naming;
    entry_valid_d = entry_valid_q;
    entry_d = entry_q;
    victim_d = victim_q;
    victim_done_d = victim_done_q || victim_done_i;
    go_seen_d = go_seen_q || victim_go_i;
    refused_seen_d = refused_seen_q || victim_refused_i;
    wake_latched_d = wake_latched_q;
    rewrite_d = rewrite_q;
    written_live_d = written_live_q;
    err_pending_d = err_pending_q && !err_accept_i;
    err_agent_d = err_agent_q;
    rsp_error = 1'b0;
    data_error = 1'b0;
    absorb_error = 1'b0;
    decide_error = 1'b0;

    // Lifecycle
    unique case (state_q)
      TRK_FREE: begin
        if (alloc_valid_i) begin
          state_d = TRK_LOOKUP;
          req_d   = alloc_req_i;
        end
      end

      TRK_LOOKUP: begin
        if (lookup_valid_i) begin
          way_d = decision_i.way;
          decide_error = decision_i.error;
          if (decision_i.park) begin
            state_d = decision_i.give_back ? TRK_GIVE_BACK : TRK_PARK;
            wake_latched_d = decision_i.wake_seen || wake_now;
          end else begin
            state_d = lookup_victim_i ? TRK_VICTIM : TRK_RUN;
            victim_d = lookup_victim_i;
            wake_latched_d = lookup_victim_i && (decision_i.wake_seen || wake_now);
            live_d = decision_i.live;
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
          end
        end
      end

      // The miss is decided but nothing leaves until the slot has claimed the
      // victim's line. A refusal gives the way back as a parked lookup does.
      TRK_VICTIM: begin
        wake_latched_d = wake_latched_q || wake_now;
        if (go_now) begin
          state_d = TRK_RUN;
          go_seen_d = 1'b0;
        end else if (refused_now) begin
          state_d = TRK_GIVE_BACK;
          refused_seen_d = 1'b0;
          victim_d = 1'b0;
          victim_done_d = 1'b0;
        end
      end

      TRK_GIVE_BACK: begin
        wake_latched_d = wake_latched_q || wake_now;
        if (wr_accept_i) begin
          state_d = TRK_GIVE_BACK_WAIT;
        end
      end

      TRK_GIVE_BACK_WAIT: begin
        wake_latched_d = wake_latched_q || wake_now;
        if (wr_done_i) begin
          state_d = TRK_PARK;
        end
      end

      TRK_PARK: begin
        if (wake_latched_q || wake_now) begin
          state_d = TRK_RELOOK;
        end
      end

      TRK_RELOOK: begin
        wake_latched_d = 1'b0;
        if (relk_accept_i) begin
          state_d = TRK_LOOKUP;
        end
      end

      TRK_RUN: begin
        if (finished && mw_needed_q) begin
          state_d = TRK_MEM_WRITE;
        end else if (write_now && wr_accept_i) begin
          state_d = TRK_WRITE_WAIT;
          rewrite_d = 1'b0;
          written_live_d = live_q.owner_valid || (live_q.sharers != '0) || (live_q.count != '0);
        end else if (write_now) begin
          state_d = TRK_WRITE;
        end
      end

      TRK_MEM_WRITE: begin
        if (mw_accept_i) begin
          state_d = TRK_MEM_WRITE_WAIT;
        end
      end

      TRK_MEM_WRITE_WAIT: begin
        if (mw_done_i) begin
          state_d = TRK_WRITE;
        end
      end

      TRK_WRITE: begin
        if (wr_accept_i) begin
          state_d = TRK_WRITE_WAIT;
          rewrite_d = 1'b0;
          written_live_d = live_q.owner_valid || (live_q.sharers != '0) || (live_q.count != '0);
        end
      end

      TRK_WRITE_WAIT: begin
        if (wr_done_i) begin
          state_d = rewrite_q ? TRK_WRITE : entry_valid_q ? TRK_HANDOFF : TRK_RELEASE;
        end
      end

      TRK_RELEASE: begin
        if (release_accept_i) begin
          state_d = (read_outstanding_q || rd_pending_q || fill_pending_q) ? TRK_DRAIN : TRK_FREE;
        end
      end

      TRK_HANDOFF: begin
        if (handoff_accept_i) begin
          state_d = (read_outstanding_q || rd_pending_q) ? TRK_DRAIN : TRK_FREE;
        end
      end

      TRK_DRAIN: begin
        if (!read_outstanding_q && !rd_pending_q && !fill_pending_q) begin
          state_d = TRK_FREE;
        end
      end

      default: state_d = TRK_FREE;
    endcase

    // Jobs
    // In the deciding cycle only the first job can go, on the direct path
    if (job_accept_i) begin
      if (job_a_valid_q || deciding) begin
        job_a_valid_d = 1'b0;
      end else begin
        job_b_valid_d = 1'b0;
      end
    end

    // Completion
    comp_pending_d = (comp_ready || comp_pending_q) && !comp_accept_i;
    if (comp_accept_i) begin
      comp_sent_d = 1'b1;
      fill_pending_d = (comp_kind_q != COMP_UPGRADED);
    end

    // Done-ack name, fixed by the first message that carries it
    if (bind_valid_i) begin
      entry_valid_d = 1'b1;
      entry_d = bind_entry_i;
    end

    // Memory read
    rd_pending_d = (mem_wanted || rd_pending_q) && !rd_accept_i;
    if (spec_issued_i || rd_accept_i) begin
      read_outstanding_d = 1'b1;
      read_tainted_d = 1'b0;
    end
    // A read that met the drop flag may have lost a beat, so its data is not used
    if (rd_done_i) begin
      read_outstanding_d = 1'b0;
      mem_valid_d = !(read_tainted_q || rd_drop_q);
    end

    // Snoop answers
    if (rsp_answer) begin
      if (!rsp_expected) begin
        rsp_error = 1'b1;
      end else if (owner_snooped_q && rsp_agent_i == snooped_owner_q) begin
        if (rsp_op_i == RIN_FWD_DONE && data_src_q == SRC_FORWARD) begin
          if (forward_shared_q) begin
            if (evicted_now[rsp_agent_i] || rsp_state_i == ST_I) begin
              live_d.owner_valid = 1'b0;
            end else if (rsp_state_i == ST_S) begin
              live_d.owner_valid = 1'b0;
              if (live_d.kind == DIR_COUNT) begin
                live_d.count = live_d.count + 1'b1;
              end else begin
                live_d.sharers[rsp_agent_i] = 1'b1;
              end
            end
          end
        end else begin
          // The owner had no copy left, so the home supplies the data
          if (forward_shared_q) begin
            live_d.owner_valid = 1'b0;
          end
          if (data_src_q == SRC_FORWARD) begin
            comp_needed_d = 1'b1;
            comp_kind_d   = COMP_FILL;
          end
          data_src_d = SRC_MEMORY;
        end
      end
    end

    if (snoop_data_valid_i) begin
      if (!data_expected) begin
        data_error = 1'b1;
      end else begin
        link_data_d = 1'b1;
        if (!owner_snooped_q && grant_q != ST_M && snoop_data_state_i inside {ST_M, ST_O}) begin
          mw_needed_d = 1'b1;
        end
      end
    end

    // Recover that found no owner data
    if (state_q == TRK_RUN && data_src_q == SRC_RECALL && !owner_snooped_q && all_in &&
        !link_data_q && !flush_seen_q) begin
      data_src_d = SRC_MEMORY;
    end

    if (rsp_valid_i && rsp_op_i == RIN_DONE_ACK) begin
      if (done_ack_now) begin
        done_ack_seen_d = 1'b1;
      end else begin
        rsp_error = 1'b1;
      end
    end

    // Absorbed evictions
    if (absorb_valid_i) begin
      if (absorb_flush_i) begin
        flush_seen_d = 1'b1;
        flush_delay_d[0] = 1'b1;
      end
      if (before_plan) begin
        absorbed_d[absorb_agent_i] = 1'b1;
        absorbed_count_d = absorbed_count_q + 1'b1;
      end else if (evict_owes) begin
        // Its own answer decides the data source later
        evicted_owed_d[absorb_agent_i] = 1'b1;
      end else begin
        absorb_error = (live_d.kind == DIR_EXACT) && !live_d.sharers[absorb_agent_i] &&
            !(live_d.owner_valid && live_d.owner == absorb_agent_i);
        live_d = dir_remove(live_d, absorb_agent_i);
      end
    end

    // A live entry that changes around the snoop filter write is written again
    if (absorb_edit) begin
      if ((state_q == TRK_WRITE || state_q == TRK_RUN) && wr_accept_i) begin
        rewrite_d = 1'b1;
      end else if (state_q == TRK_WRITE_WAIT && wr_done_i) begin
        state_d = TRK_WRITE;
      end else if (state_q == TRK_WRITE_WAIT) begin
        rewrite_d = 1'b1;
      end else if (state_q inside {TRK_RELEASE, TRK_HANDOFF}) begin
        // The array drops a release or hand-off granted in the cycle of such an eviction
        state_d = TRK_WRITE;
      end
    end

    // Memory beats are dropped while the slot holds or expects link data, so a
    // late read never overwrites a flush or recalled data
    rd_drop_d = flush_seen_d || link_data_d || (data_src_d == SRC_RECALL);

    // Errors
    if ((rsp_error || data_error || absorb_error || decide_error) && !err_pending_q) begin
      err_pending_d = 1'b1;
      err_agent_d = rsp_error ? rsp_agent_i :
                    data_error ? snoop_data_agent_i :
                    absorb_error ? absorb_agent_i : req_q.agent;
    end

    // Free clears every flag for the next request
    if (state_q != TRK_FREE && state_d == TRK_FREE) begin
      absorbed_d = '0;
      absorbed_count_d = '0;
      evicted_owed_d = '0;
      flush_seen_d = 1'b0;
      flush_delay_d = '0;
      link_data_d = 1'b0;
      read_tainted_d = 1'b0;
      mem_valid_d = 1'b0;
      rd_drop_d = 1'b0;
      mw_needed_d = 1'b0;
      job_a_valid_d = 1'b0;
      job_b_valid_d = 1'b0;
      comp_needed_d = 1'b0;
      comp_sent_d = 1'b0;
      data_src_d = SRC_NONE;
      owner_snooped_d = 1'b0;
      forward_shared_d = 1'b0;
      done_ack_seen_d = 1'b0;
      fill_pending_d = 1'b0;
      ack_named_d = 1'b0;
      entry_valid_d = 1'b0;
      victim_d = 1'b0;
      victim_done_d = 1'b0;
      go_seen_d = 1'b0;
      refused_seen_d = 1'b0;
      wake_latched_d = 1'b0;
      rewrite_d = 1'b0;
      written_live_d = 1'b0;
      live_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TRK_FREE;
      req_q <= '0;
      way_q <= '0;
      live_q <= '0;
      absorbed_q <= '0;
      absorbed_count_q <= '0;
      evicted_owed_q <= '0;
      flush_seen_q <= 1'b0;
      flush_delay_q <= '0;
      link_data_q <= 1'b0;
      read_outstanding_q <= 1'b0;
      read_tainted_q <= 1'b0;
      mem_valid_q <= 1'b0;
      rd_pending_q <= 1'b0;
      rd_drop_q <= 1'b0;
      mw_needed_q <= 1'b0;
      job_a_valid_q <= 1'b0;
      job_a_op_q <= SNP_KILL;
      job_a_targets_q <= '0;
      job_b_valid_q <= 1'b0;
      job_b_op_q <= SNP_KILL;
      job_b_targets_q <= '0;
      comp_needed_q <= 1'b0;
      comp_kind_q <= COMP_FILL;
      grant_q <= ST_I;
      comp_pending_q <= 1'b0;
      comp_sent_q <= 1'b0;
      data_src_q <= SRC_NONE;
      owner_snooped_q <= 1'b0;
      snooped_owner_q <= '0;
      forward_shared_q <= 1'b0;
      done_ack_seen_q <= 1'b0;
      fill_pending_q <= 1'b0;
      ack_named_q <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_q <= '0;
      victim_q <= 1'b0;
      victim_done_q <= 1'b0;
      go_seen_q <= 1'b0;
      refused_seen_q <= 1'b0;
      wake_latched_q <= 1'b0;
      rewrite_q <= 1'b0;
      written_live_q <= 1'b0;
      err_pending_q <= 1'b0;
      err_agent_q <= '0;
      free_q <= 1'b1;
    end else begin
      state_q <= state_d;
      req_q <= req_d;
      way_q <= way_d;
      live_q <= live_d;
      absorbed_q <= absorbed_d;
      absorbed_count_q <= absorbed_count_d;
      evicted_owed_q <= evicted_owed_d;
      flush_seen_q <= flush_seen_d;
      flush_delay_q <= flush_delay_d;
      link_data_q <= link_data_d;
      read_outstanding_q <= read_outstanding_d;
      read_tainted_q <= read_tainted_d;
      mem_valid_q <= mem_valid_d;
      rd_pending_q <= rd_pending_d;
      rd_drop_q <= rd_drop_d;
      mw_needed_q <= mw_needed_d;
      job_a_valid_q <= job_a_valid_d;
      job_a_op_q <= job_a_op_d;
      job_a_targets_q <= job_a_targets_d;
      job_b_valid_q <= job_b_valid_d;
      job_b_op_q <= job_b_op_d;
      job_b_targets_q <= job_b_targets_d;
      comp_needed_q <= comp_needed_d;
      comp_kind_q <= comp_kind_d;
      grant_q <= grant_d;
      comp_pending_q <= comp_pending_d;
      comp_sent_q <= comp_sent_d;
      data_src_q <= data_src_d;
      owner_snooped_q <= owner_snooped_d;
      snooped_owner_q <= snooped_owner_d;
      forward_shared_q <= forward_shared_d;
      done_ack_seen_q <= done_ack_seen_d;
      fill_pending_q <= fill_pending_d;
      ack_named_q <= ack_named_d;
      entry_valid_q <= entry_valid_d;
      entry_q <= entry_d;
      victim_q <= victim_d;
      victim_done_q <= victim_done_d;
      go_seen_q <= go_seen_d;
      refused_seen_q <= refused_seen_d;
      wake_latched_q <= wake_latched_d;
      rewrite_q <= rewrite_d;
      written_live_q <= written_live_d;
      err_pending_q <= err_pending_d;
      err_agent_q <= err_agent_d;
      free_q <= (state_d == TRK_FREE);
    end
  end

  // Requests to the shared ports
  assign decide_o = '{
          op: req_q.op,
          agent: req_q.agent,
          txn: req_q.txn,
          line: req_q.line,
          absorbed: absorbed_q,
          absorbed_count: absorbed_count_q,
          read_needed: !read_outstanding_q && !mem_valid_q && !flush_seen_q && !link_data_q
      };

  assign relk_req_o = (state_q == TRK_RELOOK);
  assign wr_req_o = (state_q == TRK_GIVE_BACK) || (state_q == TRK_WRITE && victim_clear) ||
      write_now;
  assign wr_write_o = (state_q != TRK_GIVE_BACK);
  assign wr_handoff_o = entry_valid_q && (state_q != TRK_GIVE_BACK);
  assign live_o = live_q;
  assign way_o = way_q;

  assign release_req_o = (state_q == TRK_RELEASE);
  assign handoff_req_o = (state_q == TRK_HANDOFF) && !fill_pending_q;
  assign ack_named_o = ack_named_q;
  assign entry_o = entry_q;

  assign rd_req_o = mem_wanted || rd_pending_q;
  assign rd_drop_o = rd_drop_q;
  assign mw_req_o = (state_q == TRK_MEM_WRITE);

  assign ack_hid = entry_valid_q ? hid_t'(DONE_ACK_HID_BASE + int'(entry_q)) : hid_t'(ID);

  assign job_req_o = (state_q == TRK_RUN) && (job_a_valid_q || job_b_valid_q);
  assign job_o = '{
          hid: hid_t'(ID),
          ack_hid: ack_hid,
          op: job_a_valid_q ? job_a_op_q : job_b_op_q,
          targets: job_a_valid_q ? job_a_targets_q : job_b_targets_q,
          line: req_q.line,
          requester: req_q.agent,
          requester_txn: req_q.txn
      };

  assign comp_req_o = comp_ready || comp_pending_q;
  assign comp_o = '{
          tracker: tracker_t'(ID),
          ack_hid: ack_hid,
          kind: comp_kind_q,
          dst: req_q.agent,
          txn: req_q.txn,
          state: grant_q,
          line: req_q.line
      };

  assign err_req_o = err_pending_q;
  assign err_o = '{
          class_: ERR_PROTOCOL,
          set: line_index(req_q.line),
          way: way_q,
          line: req_q.line,
          agent: err_agent_q
      };

  assign line_o = req_q.line;
  assign free_o = free_q;

  // Invariants
  `SPH_ASSERT(alloc_when_free_a, alloc_valid_i |-> state_q == TRK_FREE, clk_i, rst_ni)
  `SPH_ASSERT(lookup_when_waiting_a, lookup_valid_i |-> state_q == TRK_LOOKUP, clk_i, rst_ni)
  `SPH_ASSERT(job_not_free_a, job_req_o |-> state_q != TRK_FREE, clk_i, rst_ni)
  // The hazard unit hands an eviction that meets the release to the next entry on the line
  `SPH_ASSERT(absorb_while_held_a, absorb_valid_i |-> !(state_q inside {TRK_FREE, TRK_DRAIN}),
              clk_i, rst_ni)
  `SPH_ASSERT(spec_when_waiting_a, spec_issued_i |-> (alloc_valid_i || state_q == TRK_LOOKUP),
              clk_i, rst_ni)
  `SPH_ASSERT(free_flag_a, free_q == (state_q == TRK_FREE), clk_i, rst_ni)
  `SPH_ASSERT(one_read_a, (spec_issued_i || rd_accept_i) |-> !read_outstanding_q, clk_i, rst_ni)
  `SPH_ASSERT(read_done_owed_a, rd_done_i |-> read_outstanding_q, clk_i, rst_ni)
  `SPH_ASSERT(one_completion_a, comp_accept_i |-> !comp_sent_q, clk_i, rst_ni)
  `SPH_ASSERT(rewrite_of_live_entry_a, (state_q == TRK_WRITE_WAIT && rewrite_q) |-> written_live_q,
              clk_i, rst_ni)
  `SPH_ASSERT(
      free_is_clean_a,
      (state_q != TRK_FREE && state_d == TRK_FREE) |-> (!read_outstanding_q && owed == '0 && !comp_pending_q && !fill_pending_q),
      clk_i, rst_ni)
  `SPH_ASSERT(bind_on_first_name_a, bind_valid_i |-> naming, clk_i, rst_ni)
  `SPH_ASSERT(fill_done_owed_a, fill_done_i |-> fill_pending_q, clk_i, rst_ni)
  `SPH_ASSERT(handoff_with_entry_a, (state_q == TRK_HANDOFF) |-> entry_valid_q, clk_i, rst_ni)
  `SPH_ASSERT(victim_outcome_when_held_a,
              (victim_go_i || victim_refused_i) |-> state_q inside {TRK_LOOKUP, TRK_VICTIM}, clk_i,
              rst_ni)
  `SPH_ASSERT(victim_done_when_held_a, victim_done_i |-> (victim_q || state_q == TRK_LOOKUP), clk_i,
              rst_ni)
  `SPH_ASSERT(victim_write_after_read_a, (wr_accept_i && wr_write_o) |-> victim_clear, clk_i,
              rst_ni)
  // A held miss plans no snoops but a recover broadcast
  `SPH_ASSERT(
      held_plan_simple_a,
      (deciding && !decision_i.park && lookup_victim_i) |-> (!decision_i.job_b_valid && decision_i.counted == '0 && decision_i.owed == decision_i.must && decision_i.owed == ((decision_i.job_a_valid && decision_i.job_a_op == SNP_RECOVER) ? '1 : '0)),
      clk_i, rst_ni)
  `SPH_ASSERT(owed_only_after_plan_a,
              (owed_now != '0) |-> state_q inside {TRK_LOOKUP, TRK_RUN, TRK_VICTIM},
              clk_i, rst_ni)

`ifndef SYNTHESIS
  int unsigned busy_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= (state_q == TRK_FREE) ? 0 : busy_cycles + 1;
    end
  end

  `SPH_ASSERT(frees_in_bound_a, busy_cycles < FREE_BOUND, clk_i, rst_ni)
`endif

endmodule
