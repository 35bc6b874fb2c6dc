// One transaction tracker, from allocation to the release of its line. It waits
// for its lookup (parking and looking up again while the set is full), then runs
// the plan from sph_decide: snoops, a memory read and the completion. Meanwhile
// we collect the answers and apply absorbed evictions to our live copy of the
// directory entry. A stashed I/O write adds a stash phase after its memory
// write. Once the outcome is final the entry is written, and the line either
// passes to the done-ack entry named in the completion or is released by the
// tracker itself, after the requester's done-ack where one is owed.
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
    output logic         rd_req_o,
    input  logic         rd_accept_i,
    output logic         rd_drop_o,
    output logic         mw_req_o,
    output line_modify_e mw_modify_o,
    output logic         mw_full_o,
    input  logic         mw_accept_i,
    input  logic         mw_done_i,
    input  wb_t          mw_done_entry_i,
    output logic         io_write_o,
    output logic         mw_stash_o,

    // Stash phase
    output logic stash_end_req_o,
    input  logic stash_end_accept_i,
    output wb_t  stash_end_entry_o,
    output logic stash_accepted_o,
    output logic stash_declined_o,

    // Snoops, completion and error causes
    output logic      job_req_o,
    output snp_job_t  job_o,
    input  logic      job_accept_i,
    output logic      comp_req_o,
    output comp_req_t comp_o,
    input  logic      comp_accept_i,
    output trk_err_t  err_o,

    // Agents whose snoop-data the data slot takes
    output agent_vec_t data_owed_o,

    output line_addr_t line_o,
    output txn_t       txn_o,
    output agent_t     owing_agent_o,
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
    TRK_HANDOFF        = 4'd14,
    TRK_STASH          = 4'd15
  } trk_state_e;

  trk_state_e state_q, state_d;

  // A one-hot copy of the state, registered alongside it, so that the late
  // paths into the plan and the live entry start from a single flop per state
  localparam int unsigned TRK_STATES = int'(TRK_STASH) + 1;
  logic [TRK_STATES-1:0] in_state_q, in_state_d;
  trk_req_t req_q, req_d;

  // The agent that owes our done-ack: the requester, or an I/O access's stash
  // target. Only its done-ack counts, so it is kept in its own register.
  agent_t       owing_agent_q;

  // Plan and live entry
  dir_live_t    live;
  way_t         way;
  logic         way_valid;
  logic         write_entry;
  logic         job_valid;
  logic         comp_needed;
  comp_kind_e   comp_kind;
  data_src_e    data_src;
  data_src_e    data_src_next;
  logic         owner_snooped;
  logic         mw_needed;
  line_modify_e modify;

  // Data slot, memory read and memory write
  logic         link_data;
  logic         flush_seen;
  logic         flush_busy;
  logic         mem_valid;
  logic         read_outstanding;
  logic         read_pending;
  logic         read_needed;
  logic         slot_clear;
  logic         let_go;
  logic mw_full_q, mw_full_d;

  // Completion
  logic comp_pending_q, comp_pending_d;
  logic comp_sent_q, comp_sent_d;
  logic fill_pending_q, fill_pending_d;

  // Name that the requester acknowledges: a done-ack entry or the tracker
  logic entry_valid;
  logic done_ack_seen;

  // Snoop filter write
  logic wake_latched_q, wake_latched_d;
  logic rewrite_q, rewrite_d;
  logic written_live_q, written_live_d;
  logic       free_q;

  // Answers and absorbed evictions
  logic       data_expected;
  logic       needed_in;
  logic       all_in;
  agent_vec_t owed;
  agent_vec_t owed_now;
  agent_vec_t absorbed;
  agent_cnt_t absorbed_count;
  logic       absorb_live;
  logic       absorb_edit;
  logic       recall_empty;

  logic       deciding;
  logic       waiting;
  logic       req_io;
  logic       sf_skip;
  logic       slot_settled;
  logic       wake_now;
  logic       data_ready;
  logic       comp_ready;
  logic       mem_wanted;
  logic       finished;
  logic       run_done;
  logic       ack_in;
  logic       done_ack_now;
  logic       self_ack_owed;
  hid_t       ack_hid;
  logic       job_forward;
  logic       victim_held;
  logic       victim_clear;
  logic       go_now;
  logic       refused_now;
  logic       write_now;
  logic       write_ask;
  logic       rsp_error;
  logic       data_error;
  logic       absorb_error;
  logic       spec_unused;

  // Stash phase
  logic stash_go, stash_whole, stash_done, stash_job_req, stash_comp_req, stash_fill_owed;
  logic data_taken;

  assign wake_now = wake_i[line_bank(req_q.line)];
  assign deciding = in_state_q[TRK_LOOKUP] && lookup_valid_i;

  // A held miss counts as before its plan until the slot says go, so an
  // eviction met meanwhile is kept for the lookup that follows a refusal
  assign waiting = (in_state_q[TRK_LOOKUP] || in_state_q[TRK_GIVE_BACK] ||
                    in_state_q[TRK_GIVE_BACK_WAIT] || in_state_q[TRK_PARK] ||
                    in_state_q[TRK_RELOOK] || in_state_q[TRK_VICTIM]) &&
      !(deciding && !decision_i.park && !lookup_victim_i);

  assign req_io = req_q.op inside {HOP_IO_READ, HOP_IO_WRITE};
  assign sf_skip = !way_valid;

  sph_tracker_plan #(
      .ID(ID)
  ) u_plan (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .decide_i          (deciding),
      .victim_i          (lookup_victim_i),
      .go_i              (go_now),
      .decision_i        (decision_i),
      .clear_i           (slot_clear),
      .req_i             (req_q),
      .ack_hid_i         (ack_hid),
      .job_accept_i      (job_accept_i),
      .job_valid_o       (job_valid),
      .job_o             (job_o),
      .job_forward_o     (job_forward),
      .comp_o            (comp_o),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_op_i          (rsp_op_i),
      .rsp_agent_i       (rsp_agent_i),
      .rsp_state_i       (rsp_state_i),
      .snoop_data_valid_i(snoop_data_valid_i),
      .snoop_data_agent_i(snoop_data_agent_i),
      .snoop_data_state_i(snoop_data_state_i),
      .done_ack_now_i    (done_ack_now),
      .recall_empty_i    (recall_empty),
      .data_expected_o   (data_expected),
      .rsp_error_o       (rsp_error),
      .data_error_o      (data_error),
      .absorb_valid_i    (absorb_valid_i),
      .absorb_agent_i    (absorb_agent_i),
      .waiting_i         (waiting),
      .absorbed_o        (absorbed),
      .absorbed_count_o  (absorbed_count),
      .absorb_live_o     (absorb_live),
      .absorb_edit_o     (absorb_edit),
      .absorb_error_o    (absorb_error),
      .owed_o            (owed),
      .owed_now_o        (owed_now),
      .data_owed_o       (data_owed_o),
      .needed_in_o       (needed_in),
      .all_in_o          (all_in),
      .way_o             (way),
      .way_valid_o       (way_valid),
      .write_entry_o     (write_entry),
      .written_i         (wr_write_o && wr_accept_i),
      .live_o            (live),
      .comp_needed_o     (comp_needed),
      .comp_kind_o       (comp_kind),
      .data_src_o        (data_src),
      .data_src_next_o   (data_src_next),
      .owner_snooped_o   (owner_snooped),
      .mem_write_o       (mw_needed),
      .modify_o          (modify),
      .mw_done_i         (mw_done_i),
      .mw_done_entry_i   (mw_done_entry_i),
      .stash_phase_i     (in_state_q[TRK_STASH]),
      .comp_accept_i     (comp_accept_i),
      .fill_acked_i      (!fill_pending_q && (!self_ack_owed || done_ack_seen || done_ack_now)),
      .stash_job_req_o   (stash_job_req),
      .stash_comp_req_o  (stash_comp_req),
      .stash_end_req_o   (stash_end_req_o),
      .stash_end_accept_i(stash_end_accept_i),
      .stash_end_entry_o (stash_end_entry_o),
      .stash_done_o      (stash_done),
      .stash_go_o        (stash_go),
      .stash_whole_o     (stash_whole),
      .stash_fill_owed_o (stash_fill_owed),
      .stash_accepted_o  (stash_accepted_o),
      .stash_declined_o  (stash_declined_o)
  );

  sph_tracker_victim u_victim (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (slot_clear),
      .load_i   (deciding && !decision_i.park),
      .victim_i (lookup_victim_i),
      .waiting_i(in_state_q[TRK_VICTIM]),
      .go_i     (victim_go_i),
      .refused_i(victim_refused_i),
      .done_i   (victim_done_i),
      .go_o     (go_now),
      .refused_o(refused_now),
      .held_o   (victim_held),
      .clear_o  (victim_clear)
  );

  // Data slot and memory read. A stash fill reads the write-back entry, and a
  // stashed partial write uses the slot's line in its memory write.
  assign mem_wanted = in_state_q[TRK_RUN] && ((comp_needed && !comp_sent_q) || stash_whole);
  assign data_taken = (comp_accept_i && comp_kind != COMP_UPGRADED && !stash_comp_req) ||
      (mw_accept_i && stash_whole);

  // The line is let go and the tracker freed by a decode of the current state,
  // so the flags cleared at free are off the next-state logic. An eviction
  // absorbed while the line is let go cancels the release or hand-off.
  assign let_go = ((in_state_q[TRK_RELEASE] && release_accept_i) ||
                   (in_state_q[TRK_HANDOFF] && handoff_accept_i)) &&
      !(absorb_valid_i && !owed[absorb_agent_i]);
  assign slot_clear = (let_go && !read_outstanding && !read_pending &&
                       !(in_state_q[TRK_RELEASE] && fill_pending_q)) ||
      (in_state_q[TRK_DRAIN] && !read_outstanding && !read_pending && !fill_pending_q);

  sph_tracker_slot u_slot (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (slot_clear),
      .spec_issued_i     (spec_issued_i),
      .rd_accept_i       (rd_accept_i),
      .rd_done_i         (rd_done_i),
      .flush_i           (absorb_valid_i && absorb_flush_i),
      .snoop_data_i      (snoop_data_valid_i && data_expected),
      .data_taken_i      (data_taken),
      .memory_source_i   (data_src == SRC_MEMORY),
      .read_wanted_i     (mem_wanted),
      .recall_i          (data_src_next == SRC_RECALL),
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

  assign comp_ready = in_state_q[TRK_RUN] && comp_needed && !comp_sent_q &&
      (comp_kind == COMP_UPGRADED || data_ready) && needed_in;
  // The memory write copies the slot, so a line from memory must have landed.
  // An I/O write without owner data in the slot writes only the bridge's bytes,
  // and the choice is kept while the write waits for its port. A stashed
  // partial write needs the whole line.
  assign slot_settled = link_data || mem_valid || (modify == MODIFY_IO && !stash_whole);

  sph_tracker_name #(
      .ID(ID)
  ) u_name (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (slot_clear),
      .no_ack_i       (req_io && !stash_fill_owed),
      .comp_accept_i  (comp_accept_i),
      .job_accept_i   (job_accept_i),
      .job_forward_i  (job_forward),
      .name_send_i    (name_send_i),
      .bind_valid_i   (bind_valid_i),
      .bind_entry_i   (bind_entry_i),
      .done_ack_i     (rsp_valid_i && rsp_op_i == RIN_DONE_ACK && rsp_agent_i == owing_agent_q),
      .named_o        (ack_named_o),
      .entry_valid_o  (entry_valid),
      .entry_o        (entry_o),
      .ack_hid_o      (ack_hid),
      .self_ack_owed_o(self_ack_owed),
      .done_ack_now_o (done_ack_now),
      .done_ack_seen_o(done_ack_seen)
  );

  // Flush beats reach the slot two cycles after their absorb. An I/O read owes
  // no done-ack, so we keep its line until the bridge has the data. Otherwise a
  // later request on the line can be served first and overtake it.
  assign run_done = in_state_q[TRK_RUN] && !job_valid && all_in &&
      (!comp_needed || comp_sent_q) && !comp_pending_q && !flush_busy &&
      !(comp_kind == COMP_IO_READ && fill_pending_q);
  assign ack_in = !self_ack_owed || done_ack_seen;
  assign finished = run_done && (ack_in || done_ack_now);
  assign write_now = finished && !mw_needed && victim_clear;

  // A tracker that named itself asks for its entry write from TRK_WRITE, a
  // cycle after its done-ack, so the response decode stays off the write arbiter
  assign write_ask = run_done && ack_in && !mw_needed && victim_clear;

  always_comb begin
    state_d = state_q;
    req_d = req_q;
    mw_full_d = mw_full_q;
    comp_pending_d = comp_pending_q;
    comp_sent_d = comp_sent_q;
    fill_pending_d = fill_pending_q && !fill_done_i;
    wake_latched_d = wake_latched_q;
    rewrite_d = rewrite_q;
    written_live_d = written_live_q;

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
          if (decision_i.park) begin
            state_d = decision_i.give_back ? TRK_GIVE_BACK : TRK_PARK;
            wake_latched_d = decision_i.wake_seen || wake_now;
          end else begin
            state_d = lookup_victim_i ? TRK_VICTIM : TRK_RUN;
            wake_latched_d = lookup_victim_i && (decision_i.wake_seen || wake_now);
          end
        end
      end

      // The miss is decided but nothing leaves until the slot has claimed the
      // victim's line. A refusal gives the way back as a parked lookup does.
      // The go comes late and is applied last, below
      TRK_VICTIM: begin
        wake_latched_d = wake_latched_q || wake_now;
        if (refused_now) begin
          state_d = TRK_GIVE_BACK;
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
        if (finished && mw_needed) begin
          state_d   = slot_settled ? TRK_MEM_WRITE : TRK_RUN;
          mw_full_d = (modify != MODIFY_IO) || link_data || stash_whole;
        end else if (write_now && sf_skip) begin
          state_d = entry_valid ? TRK_HANDOFF : TRK_RELEASE;
        end else if (write_now && wr_accept_i) begin
          state_d = TRK_WRITE_WAIT;
          rewrite_d = 1'b0;
          written_live_d = live.owner_valid || (live.sharers != '0) || (live.count != '0);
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
          state_d = stash_go ? TRK_STASH : TRK_WRITE;
        end
      end

      // The fill or the end of the stash, then the write as for any entry
      TRK_STASH: begin
        if (stash_done) begin
          state_d = TRK_WRITE;
        end
      end

      TRK_WRITE: begin
        if (sf_skip) begin
          state_d = entry_valid ? TRK_HANDOFF : TRK_RELEASE;
        end else if (wr_accept_i) begin
          state_d = TRK_WRITE_WAIT;
          rewrite_d = 1'b0;
          written_live_d = live.owner_valid || (live.sharers != '0) || (live.count != '0);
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

    // Completion
    comp_pending_d = (comp_ready || comp_pending_q) && !comp_accept_i;
    if (comp_accept_i) begin
      comp_sent_d = 1'b1;
      fill_pending_d = (comp_kind != COMP_UPGRADED);
    end

    // Recover that found no owner data
    recall_empty = 1'b0;
    if (in_state_q[TRK_RUN] && data_src == SRC_RECALL && !owner_snooped && all_in &&
        !link_data && !flush_seen) begin
      recall_empty = 1'b1;
    end

    // A live entry that changes around the snoop filter write is written again
    if (absorb_edit) begin
      if ((in_state_q[TRK_WRITE] || in_state_q[TRK_RUN]) && wr_accept_i) begin
        rewrite_d = 1'b1;
      end else if (in_state_q[TRK_WRITE_WAIT] && wr_done_i) begin
        state_d = TRK_WRITE;
      end else if (in_state_q[TRK_WRITE_WAIT]) begin
        rewrite_d = 1'b1;
      end
    end

    // The array drops a release or hand-off granted in the cycle of any
    // absorbed eviction, so it is asked for again, after a rewrite if needed
    if (absorb_live && (in_state_q[TRK_RELEASE] || in_state_q[TRK_HANDOFF])) begin
      state_d = absorb_edit ? TRK_WRITE : state_q;
    end

    in_state_d = '0;
    in_state_d[state_d] = 1'b1;
    if (in_state_q[TRK_VICTIM] && go_now) begin
      state_d = TRK_RUN;
      in_state_d = '0;
      in_state_d[TRK_RUN] = 1'b1;
    end

    // Free clears every flag for the next request
    if (slot_clear) begin
      comp_sent_d = 1'b0;
      fill_pending_d = 1'b0;
      wake_latched_d = 1'b0;
      rewrite_d = 1'b0;
      written_live_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TRK_FREE;
      in_state_q <= '0;
      in_state_q[TRK_FREE] <= 1'b1;
      req_q <= '0;
      mw_full_q <= 1'b1;
      comp_pending_q <= 1'b0;
      comp_sent_q <= 1'b0;
      fill_pending_q <= 1'b0;
      wake_latched_q <= 1'b0;
      rewrite_q <= 1'b0;
      written_live_q <= 1'b0;
      free_q <= 1'b1;
    end else begin
      state_q <= state_d;
      in_state_q <= in_state_d;
      req_q <= req_d;
      mw_full_q <= mw_full_d;
      comp_pending_q <= comp_pending_d;
      comp_sent_q <= comp_sent_d;
      fill_pending_q <= fill_pending_d;
      wake_latched_q <= wake_latched_d;
      rewrite_q <= rewrite_d;
      written_live_q <= written_live_d;
      free_q <= (in_state_q[TRK_FREE] && !alloc_valid_i) || slot_clear;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owing_agent_q <= '0;
    end else if (alloc_valid_i) begin
      owing_agent_q <= (alloc_req_i.op inside {HOP_IO_READ, HOP_IO_WRITE}) ?
          alloc_req_i.stash_target : alloc_req_i.agent;
    end
  end

  // Error causes, registered for the engine's error stage, which reads our
  // line a cycle later. A tracker that held a line at the cause still has it
  // in req_q then, because req_q is loaded only by an allocation of a free
  // tracker, which shows in the cycle after that.
  trk_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= '{
          answer: rsp_error,
          snoop_data: data_error,
          absorb: absorb_error,
          decision: deciding && decision_i.error,
          held: !in_state_q[TRK_FREE]
      };
    end
  end

  assign err_o = err_q;

  // Requests to the shared ports
  assign decide_o = '{
          op: req_q.op,
          agent: req_q.agent,
          txn: req_q.txn,
          line: req_q.line,
          absorbed: absorbed,
          absorbed_count: absorbed_count,
          read_needed: read_needed,
          io_full: req_q.io_full,
          stash: req_q.stash,
          stash_target: req_q.stash_target
      };

  assign relk_req_o = in_state_q[TRK_RELOOK];
  assign wr_req_o = in_state_q[TRK_GIVE_BACK] ||
      (in_state_q[TRK_WRITE] && victim_clear && !sf_skip) || (write_ask && !sf_skip);
  assign wr_write_o = !in_state_q[TRK_GIVE_BACK] && write_entry;
  assign wr_handoff_o = entry_valid && wr_write_o;
  assign way_valid_o = way_valid;
  assign live_o = live;
  assign way_o = way;

  assign release_req_o = in_state_q[TRK_RELEASE];
  assign handoff_req_o = in_state_q[TRK_HANDOFF] && !fill_pending_q;

  assign mw_req_o = in_state_q[TRK_MEM_WRITE];
  assign mw_modify_o = modify;
  assign mw_full_o = mw_full_q;
  assign io_write_o = (req_q.op == HOP_IO_WRITE);
  assign mw_stash_o = stash_go;

  assign job_req_o = (in_state_q[TRK_RUN] && job_valid) || stash_job_req;

  assign comp_req_o = comp_ready || comp_pending_q || stash_comp_req;

  assign line_o = req_q.line;
  assign txn_o = req_q.txn;
  assign owing_agent_o = owing_agent_q;
  assign free_o = free_q;

  // A speculative read whose data the transaction did not use is counted when
  // the line is let go, which happens at most once a cycle on each of the
  // release and hand-off ports
  assign spec_dropped_o = spec_unused && let_go;

  // Invariants
  `SPH_ASSERT(one_hot_state_a, in_state_q == (TRK_STATES'(1) << state_q), clk_i, rst_ni)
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
  `SPH_ASSERT(free_decode_a, slot_clear == (state_q != TRK_FREE && state_d == TRK_FREE), clk_i,
              rst_ni)
  `SPH_ASSERT(
      let_go_decode_a,
      let_go == (state_q inside {TRK_RELEASE, TRK_HANDOFF} && state_d inside {TRK_DRAIN, TRK_FREE}),
      clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(free_is_clean_a,
              (state_q != TRK_FREE && state_d == TRK_FREE) |->
                  (!read_outstanding && owed == '0 && !comp_pending_q && !fill_pending_q),
              clk_i, rst_ni)
  // verilog_format: on
  `SPH_ASSERT(fill_done_owed_a, fill_done_i |-> fill_pending_q, clk_i, rst_ni)
  `SPH_ASSERT(handoff_with_entry_a, (state_q == TRK_HANDOFF) |-> entry_valid, clk_i, rst_ni)
  `SPH_ASSERT(victim_outcome_when_held_a,
              (victim_go_i || victim_refused_i) |-> state_q inside {TRK_LOOKUP, TRK_VICTIM}, clk_i,
              rst_ni)
  `SPH_ASSERT(victim_done_when_held_a, victim_done_i |-> (victim_held || state_q == TRK_LOOKUP),
              clk_i, rst_ni)
  `SPH_ASSERT(victim_write_after_read_a, (wr_accept_i && wr_write_o) |-> victim_clear, clk_i,
              rst_ni)
  `SPH_ASSERT(rsp_error_on_answer_a, rsp_error |-> rsp_valid_i, clk_i, rst_ni)
  `SPH_ASSERT(data_error_on_data_a, data_error |-> snoop_data_valid_i, clk_i, rst_ni)
  `SPH_ASSERT(absorb_error_on_absorb_a, absorb_error |-> absorb_valid_i, clk_i, rst_ni)
  `SPH_ASSERT(err_line_kept_a, err_q.held |-> $stable(req_q.line), clk_i, rst_ni)
  `SPH_ASSERT(owed_only_after_plan_a,
              (owed_now != '0) |-> state_q inside {TRK_LOOKUP, TRK_RUN, TRK_VICTIM}, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Hold-time bound. A partner may hold back a ready, a packet or a credit
  // for as long as it likes, so we count only the cycles in which every wait
  // of the tracker is on the slice alone: the snoop filter's ports, the
  // victim's claim and read, the release and hand-off ports, and a finished
  // plan on its way to the entry write. A lookup or park waits behind other
  // holders of the line or set, and memory, the stash, jobs, answers,
  // completions, names, done-acks, fills and flushes wait on partners, so any
  // of these clears the count.
  logic        slice_wait;
  int unsigned slice_cycles;

  assign slice_wait = in_state_q[TRK_GIVE_BACK] || in_state_q[TRK_GIVE_BACK_WAIT] ||
      in_state_q[TRK_RELOOK] || in_state_q[TRK_VICTIM] || in_state_q[TRK_WRITE] ||
      in_state_q[TRK_WRITE_WAIT] || in_state_q[TRK_RELEASE] ||
      (in_state_q[TRK_HANDOFF] && !fill_pending_q) || (finished && (!mw_needed || slot_settled));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_cycles <= 0;
    end else begin
      slice_cycles <= slice_wait ? slice_cycles + 1 : 0;
    end
  end

  `SPH_ASSERT(frees_in_bound_a, slice_cycles < FREE_BOUND, clk_i, rst_ni)
`endif

endmodule
