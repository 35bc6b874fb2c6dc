// One transaction tracker, from allocation to the release of its line. It waits
// for its lookup (parking and looking up again while the set is full), then runs
// the plan from sph_decide: snoops, a memory read and the completion. Meanwhile
// we collect the answers and apply absorbed evictions to our live copy of the
// directory entry. Once the outcome is final the entry is written, and the line
// either passes to the done-ack entry named in the completion or is released by
// the tracker itself, after the requester's done-ack where one is owed.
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
    output logic      way_valid_o,
    output logic      release_req_o,
    input  logic      release_accept_i,

    // Done-ack entry
    output logic      ack_named_o,
    input  logic      name_send_i,
    input  logic      bind_valid_i,
    input  done_ack_t bind_entry_i,
    output done_ack_t entry_o,
    output logic      handoff_req_o,
    input  logic      handoff_accept_i,

    // Memory
    output logic rd_req_o,
    input  logic rd_accept_i,
    output logic rd_drop_o,
    output logic         mw_req_o,
    output line_modify_e mw_modify_o,
    output logic         mw_full_o,
    input  logic         mw_accept_i,
    input  logic         mw_done_i,
    output logic         io_write_o,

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
    output txn_t       txn_o,
    output logic       free_o,
    output logic       spec_dropped_o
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

  // Data slot, memory read and memory write
  logic link_data;
  logic flush_seen;
  logic flush_busy;
  logic mem_valid;
  logic read_outstanding;
  logic read_pending;
  logic read_needed;
  logic slot_clear;
  logic mw_needed_q, mw_needed_d;
  line_modify_e modify_q, modify_d;
  logic mw_full_q, mw_full_d;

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
  logic fill_pending_q, fill_pending_d;

  // Name that the requester acknowledges: a done-ack entry or the tracker
  logic entry_valid;
  logic done_ack_seen;

  // Victim slot
  logic victim_q, victim_d;
  logic victim_done_q, victim_done_d;
  logic go_seen_q, go_seen_d;
  logic refused_seen_q, refused_seen_d;

  // Snoop filter write. Without a reserved way there is nothing to write.
  logic way_valid_q, way_valid_d;
  logic write_entry_q, write_entry_d;
  logic owner_keeps_q, owner_keeps_d;
  logic wake_latched_q, wake_latched_d;
  logic rewrite_q, rewrite_d;
  logic written_live_q, written_live_d;

  // Error causes are registered and the record is built a cycle later
  logic err_rsp_q, err_data_q, err_absorb_q, err_decide_q;
  agent_t err_rsp_agent_q, err_data_agent_q, err_absorb_agent_q;
  logic err_known_q;
  logic err_pending_q, err_pending_d;
  agent_t err_agent_q, err_agent_d;
  logic err_line_known_q, err_line_known_d;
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
  logic       absorb_live;
  logic       absorb_listed;
  logic       absorb_edit;
  logic       req_io;
  logic       sf_skip;
  logic       slot_settled;
  logic       wake_now;
  logic       data_ready;
  logic       comp_ready;
  logic       mem_wanted;
  logic       finished;
  logic       done_ack_now;
  logic       self_ack_owed;
  hid_t       ack_hid;
  logic       job_forward;
  logic       victim_clear;
  logic       go_now;
  logic       refused_now;
  logic       held_recover;
  agent_vec_t collect_owed;
  logic       write_now;
  logic       rsp_error;
  logic       data_error;
  logic       absorb_error;
  logic       decide_error;
  logic       spec_unused;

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
  assign req_io = req_q.op inside {HOP_IO_READ, HOP_IO_WRITE};
  assign sf_skip = !way_valid_q;
  assign absorb_live = absorb_valid_i && !before_plan && !evict_owes;
  assign absorb_listed = (live_q.owner_valid && live_q.owner == absorb_agent_i) ||
      (live_q.kind == DIR_EXACT && live_q.sharers[absorb_agent_i]) ||
      (live_q.kind == DIR_COUNT && live_q.count != '0);
  assign absorb_edit = absorb_live && absorb_listed;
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

  // Data slot and memory read
  assign mem_wanted = (state_q == TRK_RUN) && comp_needed_q && !comp_sent_q;
  assign slot_clear = (state_q != TRK_FREE) && (state_d == TRK_FREE);

  sph_tracker_slot u_slot (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (slot_clear),
      .spec_issued_i     (spec_issued_i),
      .rd_accept_i       (rd_accept_i),
      .rd_done_i         (rd_done_i),
      .flush_i           (absorb_valid_i && absorb_flush_i),
      .snoop_data_i      (snoop_data_valid_i && data_expected),
      .data_taken_i      (comp_accept_i && comp_kind_q != COMP_UPGRADED),
      .memory_source_i   (data_src_q == SRC_MEMORY),
      .read_wanted_i     (mem_wanted),
      .recall_i          (data_src_d == SRC_RECALL),
      .rd_req_o          (rd_req_o),
      .rd_drop_o         (rd_drop_o),
      .link_data_o       (link_data),
      .flush_seen_o      (flush_seen),
      .flush_busy_o      (flush_busy),
      .mem_valid_o       (mem_valid),
      .read_outstanding_o(read_outstanding),
      .read_pending_o    (read_pending),
      .read_needed_o     (read_needed),
      .data_ready_o      (data_ready),
      .spec_unused_o     (spec_unused)
  );

  assign comp_ready = (state_q == TRK_RUN) && comp_needed_q && !comp_sent_q &&
      (comp_kind_q == COMP_UPGRADED || data_ready) && needed_in;
  // The memory write copies the slot, so a line from memory must have landed.
  // An I/O write without owner data in the slot writes only the bridge's bytes,
  // and the choice is kept while the write waits for its port.
  assign slot_settled = link_data || mem_valid || (modify_q == MODIFY_IO);
  // Done-ack name
  assign job_forward = deciding ?
      (decision_i.job_a_valid && (decision_i.job_a_op inside {SNP_FWD_SHARED, SNP_FWD_OWNED})) :
      (job_a_valid_q && (job_a_op_q inside {SNP_FWD_SHARED, SNP_FWD_OWNED}));

  sph_tracker_name #(
      .ID(ID)
  ) u_name (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (slot_clear),
      .no_ack_i       (req_io),
      .comp_accept_i  (comp_accept_i),
      .job_accept_i   (job_accept_i),
      .job_forward_i  (job_forward),
      .name_send_i    (name_send_i),
      .bind_valid_i   (bind_valid_i),
      .bind_entry_i   (bind_entry_i),
      .done_ack_i     (rsp_valid_i && rsp_op_i == RIN_DONE_ACK),
      .named_o        (ack_named_o),
      .entry_valid_o  (entry_valid),
      .entry_o        (entry_o),
      .ack_hid_o      (ack_hid),
      .self_ack_owed_o(self_ack_owed),
      .done_ack_now_o (done_ack_now),
      .done_ack_seen_o(done_ack_seen)
  );
  assign victim_clear = !victim_q || victim_done_q;

  // Flush beats reach the slot two cycles after their absorb. An I/O read owes
  // no done-ack, so we keep its line until the bridge has the data. Otherwise a
  // later request on the line can be served first and overtake it.
  assign finished = (state_q == TRK_RUN) && !job_a_valid_q && !job_b_valid_q && all_in &&
      (!comp_needed_q || comp_sent_q) && !comp_pending_q &&
      (!self_ack_owed || done_ack_seen || done_ack_now) && !flush_busy &&
      !(comp_kind_q == COMP_IO_READ && fill_pending_q);
  assign write_now = finished && !mw_needed_q && victim_clear;

  always_comb begin
    state_d = state_q;
    req_d = req_q;
    way_d = way_q;
    live_d = live_q;
    absorbed_d = absorbed_q;
    absorbed_count_d = absorbed_count_q;
    evicted_owed_d = evicted_owed_q;
    mw_needed_d = mw_needed_q;
    modify_d = modify_q;
    mw_full_d = mw_full_q;
    way_valid_d = way_valid_q;
    write_entry_d = write_entry_q;
    owner_keeps_d = owner_keeps_q;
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
    fill_pending_d = fill_pending_q && !fill_done_i;
    victim_d = victim_q;
    victim_done_d = victim_done_q || victim_done_i;
    go_seen_d = go_seen_q || victim_go_i;
    refused_seen_d = refused_seen_q || victim_refused_i;
    wake_latched_d = wake_latched_q;
    rewrite_d = rewrite_q;
    written_live_d = written_live_q;
    err_pending_d = err_pending_q && !err_accept_i;
    err_agent_d = err_agent_q;
    err_line_known_d = err_line_known_q;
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
            owner_keeps_d = decision_i.owner_keeps;
            way_valid_d = decision_i.way_valid;
            write_entry_d = decision_i.write_entry;
            mw_needed_d = decision_i.mem_write;
            modify_d = decision_i.modify;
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
          state_d = slot_settled ? TRK_MEM_WRITE : TRK_RUN;
          mw_full_d = (modify_q != MODIFY_IO) || link_data;
        end else if (write_now && sf_skip) begin
          state_d = entry_valid ? TRK_HANDOFF : TRK_RELEASE;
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
        if (sf_skip) begin
          state_d = entry_valid ? TRK_HANDOFF : TRK_RELEASE;
        end else if (wr_accept_i) begin
          state_d = TRK_WRITE_WAIT;
          rewrite_d = 1'b0;
          written_live_d = live_q.owner_valid || (live_q.sharers != '0) || (live_q.count != '0);
        end
      end

      TRK_WRITE_WAIT: begin
        if (wr_done_i) begin
          state_d = rewrite_q ? TRK_WRITE : entry_valid ? TRK_HANDOFF : TRK_RELEASE;
        end
      end

      TRK_RELEASE: begin
        if (release_accept_i) begin
          state_d = (read_outstanding || read_pending || fill_pending_q) ? TRK_DRAIN : TRK_FREE;
        end
      end

      TRK_HANDOFF: begin
        if (handoff_accept_i) begin
          state_d = (read_outstanding || read_pending) ? TRK_DRAIN : TRK_FREE;
        end
      end

      TRK_DRAIN: begin
        if (!read_outstanding && !read_pending && !fill_pending_q) begin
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
          if (owner_keeps_q) begin
            live_d.owner_valid = 1'b0;
            write_entry_d = 1'b1;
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
        if (!owner_snooped_q && grant_q != ST_M && snoop_data_state_i inside {ST_M, ST_O}) begin
          mw_needed_d = 1'b1;
        end
      end
    end

    // Recover that found no owner data
    if (state_q == TRK_RUN && data_src_q == SRC_RECALL && !owner_snooped_q && all_in &&
        !link_data && !flush_seen) begin
      data_src_d = SRC_MEMORY;
    end

    if (rsp_valid_i && rsp_op_i == RIN_DONE_ACK) begin
      rsp_error = !done_ack_now;
    end

    // Absorbed evictions
    if (absorb_valid_i) begin
      if (before_plan) begin
        absorbed_d[absorb_agent_i] = 1'b1;
        absorbed_count_d = absorbed_count_q + 1'b1;
      end else if (evict_owes) begin
        // Its own answer decides the data source later
        evicted_owed_d[absorb_agent_i] = 1'b1;
      end else begin
        // Nothing is listed once an atomic or I/O access has its plan, so any
        // drop then comes from an agent that held no copy
        absorb_error = (live_d.kind inside {DIR_EXACT, DIR_INVALID}) &&
            !live_d.sharers[absorb_agent_i] &&
            !(live_d.owner_valid && live_d.owner == absorb_agent_i);
        live_d = dir_remove(live_d, absorb_agent_i);
      end
    end

    // A live entry that changes around the snoop filter write is written again
    if (absorb_edit) begin
      write_entry_d = 1'b1;
      if ((state_q == TRK_WRITE || state_q == TRK_RUN) && wr_accept_i) begin
        rewrite_d = 1'b1;
      end else if (state_q == TRK_WRITE_WAIT && wr_done_i) begin
        state_d = TRK_WRITE;
      end else if (state_q == TRK_WRITE_WAIT) begin
        rewrite_d = 1'b1;
      end
    end

    // The array drops a release or hand-off granted in the cycle of any
    // absorbed eviction, so it is asked for again, after a rewrite if needed
    if (absorb_live && state_q inside {TRK_RELEASE, TRK_HANDOFF}) begin
      state_d = absorb_edit ? TRK_WRITE : state_q;
    end

    // Errors
    if ((err_rsp_q || err_data_q || err_absorb_q || err_decide_q) && !err_pending_q) begin
      err_pending_d = 1'b1;
      err_line_known_d = err_known_q;
      err_agent_d = err_rsp_q ? err_rsp_agent_q :
                    err_data_q ? err_data_agent_q :
                    err_absorb_q ? err_absorb_agent_q : req_q.agent;
    end

    // Free clears every flag for the next request
    if (state_q != TRK_FREE && state_d == TRK_FREE) begin
      absorbed_d = '0;
      absorbed_count_d = '0;
      evicted_owed_d = '0;
      mw_needed_d = 1'b0;
      modify_d = MODIFY_NONE;
      owner_keeps_d = 1'b0;
      job_a_valid_d = 1'b0;
      job_b_valid_d = 1'b0;
      comp_needed_d = 1'b0;
      comp_sent_d = 1'b0;
      data_src_d = SRC_NONE;
      owner_snooped_d = 1'b0;
      forward_shared_d = 1'b0;
      fill_pending_d = 1'b0;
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
      mw_needed_q <= 1'b0;
      modify_q <= MODIFY_NONE;
      mw_full_q <= 1'b1;
      way_valid_q <= 1'b0;
      write_entry_q <= 1'b0;
      owner_keeps_q <= 1'b0;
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
      fill_pending_q <= 1'b0;
      victim_q <= 1'b0;
      victim_done_q <= 1'b0;
      go_seen_q <= 1'b0;
      refused_seen_q <= 1'b0;
      wake_latched_q <= 1'b0;
      rewrite_q <= 1'b0;
      written_live_q <= 1'b0;
      err_rsp_q <= 1'b0;
      err_data_q <= 1'b0;
      err_absorb_q <= 1'b0;
      err_decide_q <= 1'b0;
      err_rsp_agent_q <= '0;
      err_data_agent_q <= '0;
      err_absorb_agent_q <= '0;
      err_known_q <= 1'b0;
      err_pending_q <= 1'b0;
      err_agent_q <= '0;
      err_line_known_q <= 1'b0;
      free_q <= 1'b1;
    end else begin
      state_q <= state_d;
      req_q <= req_d;
      way_q <= way_d;
      live_q <= live_d;
      absorbed_q <= absorbed_d;
      absorbed_count_q <= absorbed_count_d;
      evicted_owed_q <= evicted_owed_d;
      mw_needed_q <= mw_needed_d;
      modify_q <= modify_d;
      mw_full_q <= mw_full_d;
      way_valid_q <= way_valid_d;
      write_entry_q <= write_entry_d;
      owner_keeps_q <= owner_keeps_d;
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
      fill_pending_q <= fill_pending_d;
      victim_q <= victim_d;
      victim_done_q <= victim_done_d;
      go_seen_q <= go_seen_d;
      refused_seen_q <= refused_seen_d;
      wake_latched_q <= wake_latched_d;
      rewrite_q <= rewrite_d;
      written_live_q <= written_live_d;
      err_rsp_q <= rsp_error;
      err_data_q <= data_error;
      err_absorb_q <= absorb_error;
      err_decide_q <= decide_error;
      err_rsp_agent_q <= rsp_agent_i;
      err_data_agent_q <= snoop_data_agent_i;
      err_absorb_agent_q <= absorb_agent_i;
      err_known_q <= (state_q != TRK_FREE);
      err_pending_q <= err_pending_d;
      err_agent_q <= err_agent_d;
      err_line_known_q <= err_line_known_d;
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
          read_needed: read_needed,
          io_full: req_q.io_full
      };

  assign relk_req_o = (state_q == TRK_RELOOK);
  assign wr_req_o = (state_q == TRK_GIVE_BACK) ||
      (state_q == TRK_WRITE && victim_clear && !sf_skip) || (write_now && !sf_skip);
  assign wr_write_o = (state_q != TRK_GIVE_BACK) && write_entry_q;
  assign wr_handoff_o = entry_valid && wr_write_o;
  assign way_valid_o = way_valid_q;
  assign live_o = live_q;
  assign way_o = way_q;

  assign release_req_o = (state_q == TRK_RELEASE);
  assign handoff_req_o = (state_q == TRK_HANDOFF) && !fill_pending_q;

  assign mw_req_o = (state_q == TRK_MEM_WRITE);
  assign mw_modify_o = modify_q;
  assign mw_full_o = mw_full_q;
  assign io_write_o = (req_q.op == HOP_IO_WRITE);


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
          set: err_line_known_q ? line_index(req_q.line) : '0,
          way: '0,
          line: err_line_known_q ? req_q.line : '0,
          agent: err_agent_q
      };

  assign line_o = req_q.line;
  assign txn_o = req_q.txn;
  assign free_o = free_q;

  // A speculative read whose data the transaction did not use is counted when
  // the line is let go, which happens at most once a cycle on each of the
  // release and hand-off ports
  assign spec_dropped_o = spec_unused && (state_q inside {TRK_RELEASE, TRK_HANDOFF}) &&
      (state_d inside {TRK_DRAIN, TRK_FREE});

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
  `SPH_ASSERT(one_completion_a, comp_accept_i |-> !comp_sent_q, clk_i, rst_ni)
  `SPH_ASSERT(rewrite_of_live_entry_a, (state_q == TRK_WRITE_WAIT && rewrite_q) |-> written_live_q,
              clk_i, rst_ni)
  `SPH_ASSERT(
      free_is_clean_a,
      (state_q != TRK_FREE && state_d == TRK_FREE) |-> (!read_outstanding && owed == '0 && !comp_pending_q && !fill_pending_q),
      clk_i, rst_ni)
  `SPH_ASSERT(fill_done_owed_a, fill_done_i |-> fill_pending_q, clk_i, rst_ni)
  `SPH_ASSERT(handoff_with_entry_a, (state_q == TRK_HANDOFF) |-> entry_valid, clk_i, rst_ni)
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
