// One back-invalidation slot. It claims the victim line at the hazard unit,
// reads the victim's live entry (which the snoop filter then writes invalid),
// and recalls or kills every copy that entry lists. We keep the line until
// every target has answered and any dirty data is in our write-back entry.
module sph_bi_slot
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Reservation by a lookup result
    input  logic       reserve_i,
    input  tracker_t   reserve_tracker_i,
    input  line_addr_t reserve_line_i,
    input  way_t       reserve_way_i,
    output logic       free_o,
    output logic       free_next_o,
    output logic       owed_go_o,
    output tracker_t   tracker_o,
    output line_addr_t line_o,
    output way_t       way_o,

    // Claim at the hazard unit
    output logic claim_req_o,
    input  logic claim_take_i,
    input  logic claim_done_i,
    input  logic claim_busy_i,

    // Victim read
    output logic    vic_req_o,
    input  logic    vic_take_i,
    input  logic    vic_rsp_i,
    input  logic    vic_found_i,
    input  sf_dir_t vic_dir_i,

    // Write-back entry
    output logic wb_req_o,
    input  logic wb_take_i,
    input  wb_t  wb_entry_i,
    output logic wb_held_o,
    output wb_t  wb_entry_o,

    // Snoop jobs
    output logic     job_req_o,
    output snp_job_t job_o,
    input  logic     job_take_i,

    // Answers and absorbed evictions
    input  logic   rsp_valid_i,
    input  agent_t rsp_agent_i,
    input  state_e rsp_state_i,
    output logic   rsp_expected_o,
    input  logic   data_valid_i,
    input  agent_t data_agent_i,
    input  state_e data_state_i,
    output logic   data_expected_o,
    input  logic   absorb_valid_i,
    input  agent_t absorb_agent_i,

    // Agents whose snoop data the reserved entry takes now
    output agent_vec_t data_owed_o,

    // End
    output logic end_req_o,
    output logic end_cancel_o,
    input  logic end_take_i
);

  `include "sph_assert.svh"

  // The collector's holder count and eviction port are for trackers
  /* verilator lint_off PINCONNECTEMPTY */

  localparam hid_t SLOT_HID = hid_t'(SLOT_HID_BASE + SLOT);

  typedef enum logic [2:0] {
    SLOT_FREE       = 3'd0,
    SLOT_CLAIM      = 3'd1,
    SLOT_CLAIM_WAIT = 3'd2,
    SLOT_READ       = 3'd3,
    SLOT_SNOOP      = 3'd4,
    SLOT_END        = 3'd5
  } slot_state_e;

  slot_state_e state_q, state_d;
  tracker_t tracker_q;
  line_addr_t line_q;
  way_t way_q;
  logic vic_sent_q, vic_sent_d;
  logic wb_held_q, wb_held_d;
  wb_t wb_entry_q;
  logic dirty_q, dirty_d;
  agent_vec_t absorbed_q, absorbed_d;

  logic recall_pending_q, recall_pending_d;
  agent_vec_t recall_targets_q;
  logic other_pending_q, other_pending_d;
  snp_op_e other_op_q;
  agent_vec_t other_targets_q;
  agent_vec_t data_targets_q;
  agent_vec_t data_takes_q, data_takes_d;

  // Plan from the victim entry
  /* verilator lint_off UNUSEDSIGNAL */
  dir_live_t live;
  /* verilator lint_on UNUSEDSIGNAL */
  agent_vec_t gone;
  agent_vec_t owner_vec;
  agent_vec_t recall_targets;
  agent_vec_t other_targets;
  snp_op_e other_op;
  agent_vec_t data_targets;
  logic data_answer;
  logic data_expected;
  logic exact;
  agent_vec_t holders;
  agent_vec_t listed;
  agent_vec_t absorb_bit;
  agent_vec_t plan_owed;
  logic owner_kept_plain;
  logic owner_kept_absorbed;
  logic sharers_left_plain;
  logic sharers_left_absorbed;
  logic recall_planned;
  logic other_planned;
  logic load;
  logic all_in;
  agent_vec_t owed;
  logic answers_done;

  always_comb begin
    live = dir_decode(vic_dir_i);

    gone = absorbed_q;
    if (absorb_valid_i) begin
      gone[absorb_agent_i] = 1'b1;
    end

    // An owner whose eviction we absorbed is cleared from the entry
    owner_vec = '0;
    if (live.owner_valid && !gone[live.owner]) begin
      owner_vec[live.owner] = 1'b1;
    end

    // Kill-all and recover go to every agent the entry kind names, also to one
    // whose eviction we absorbed, because an agent owes its answer from our
    // decision on. Count mode broadcasts whatever the count.
    recall_targets = '0;
    other_targets = '0;
    other_op = SNP_KILL;
    if (vic_found_i) begin
      case (live.kind)
        DIR_COUNT: begin
          recall_targets = owner_vec;
          other_targets = ~owner_vec;
          other_op = SNP_KILL_ALL;
        end
        DIR_SHARED_ALL: begin
          other_targets = '1;
          other_op = SNP_RECOVER;
        end
        // Exact entries. Invalid and retired ones decode to no holders.
        default: begin
          recall_targets = owner_vec;
          other_targets  = live.sharers & ~gone;
        end
      endcase
    end

    // Kill and kill-all are answered with snoop-ack whatever the state held
    data_targets = recall_targets | ((other_op == SNP_RECOVER) ? other_targets : '0);
  end

  // Whether any recall or other snoop is planned. The absorb of the victim
  // answer's cycle comes late, so each flag is formed with and without it and
  // the absorb picks one.
  always_comb begin
    owner_kept_plain = live.owner_valid && !absorbed_q[live.owner];
    owner_kept_absorbed = owner_kept_plain && (absorb_agent_i != live.owner);
    sharers_left_plain = (live.sharers & ~absorbed_q) != '0;
    sharers_left_absorbed = (live.sharers & ~absorbed_q & ~(agent_vec_t'(1) << absorb_agent_i)) != '0;
    recall_planned = vic_found_i && (live.kind != DIR_SHARED_ALL) &&
        (absorb_valid_i ? owner_kept_absorbed : owner_kept_plain);
    other_planned = vic_found_i && ((live.kind inside {DIR_COUNT, DIR_SHARED_ALL}) ||
                                    (absorb_valid_i ? sharers_left_absorbed : sharers_left_plain));
  end

  // Answers owed by the plan, formed so that an eviction absorbed in the
  // victim's answer cycle clears one bit last. Every agent of a count or
  // shared-all entry owes an answer, and an exact entry's holders owe one
  // unless we absorbed their eviction.
  assign exact = !(live.kind inside {DIR_COUNT, DIR_SHARED_ALL});
  assign holders = (live.owner_valid ? (agent_vec_t'(1) << live.owner) : '0) | live.sharers;
  assign listed = !vic_found_i ? '0 : (exact ? (holders & ~absorbed_q) : '1);
  assign absorb_bit = (absorb_valid_i && exact) ? (agent_vec_t'(1) << absorb_agent_i) : '0;
  assign plan_owed = listed & ~absorb_bit;

  assign load = (state_q == SLOT_READ) && vic_rsp_i;

  // Snoop data from a kill or kill-all target is not its answer, so the
  // collector does not count it and the engine logs it
  assign data_answer = data_valid_i && data_targets_q[data_agent_i];

  sph_snoop_collect u_collect (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .load_i              (load),
      .go_i                (1'b0),
      .go_owed_i           (1'b0),
      .owed_i              (plan_owed),
      .must_i              ('0),
      .counted_i           ('0),
      .holders_needed_i    ('0),
      .rsp_valid_i         (rsp_valid_i),
      .rsp_agent_i         (rsp_agent_i),
      .rsp_holder_i        (rsp_state_i != ST_I),
      .rsp_expected_o      (rsp_expected_o),
      .data_valid_i        (data_answer),
      .data_agent_i        (data_agent_i),
      .data_expected_o     (data_expected),
      .data_expected_held_o(),
      .evict_valid_i       (1'b0),
      .evict_agent_i       ('0),
      .evict_owes_o        (),
      .owed_o              (owed),
      .needed_in_o         (),
      .all_in_o            (all_in)
  );

  assign data_expected_o = data_expected && data_targets_q[data_agent_i];

  assign answers_done = all_in && !recall_pending_q && !other_pending_q && wb_held_q;

  // Next state
  always_comb begin
    state_d = state_q;
    vic_sent_d = vic_sent_q;
    wb_held_d = wb_held_q;
    dirty_d = dirty_q;
    absorbed_d = absorbed_q;
    data_takes_d = data_takes_q;
    recall_pending_d = recall_pending_q;
    other_pending_d = other_pending_q;

    unique case (state_q)
      SLOT_FREE: begin
        if (reserve_i) begin
          state_d = SLOT_CLAIM;
          vic_sent_d = 1'b0;
          wb_held_d = 1'b0;
          dirty_d = 1'b0;
          absorbed_d = '0;
          recall_pending_d = 1'b0;
          other_pending_d = 1'b0;
        end
      end
      SLOT_CLAIM: begin
        if (claim_take_i) begin
          state_d = SLOT_CLAIM_WAIT;
        end
      end
      SLOT_CLAIM_WAIT: begin
        if (claim_done_i) begin
          state_d = claim_busy_i ? SLOT_FREE : SLOT_READ;
        end
      end
      SLOT_READ: begin
        if (vic_take_i) begin
          vic_sent_d = 1'b1;
        end
        if (absorb_valid_i) begin
          absorbed_d[absorb_agent_i] = 1'b1;
        end
        if (vic_rsp_i) begin
          state_d = SLOT_SNOOP;
          recall_pending_d = recall_planned;
          other_pending_d = other_planned;
          data_takes_d = data_targets & ~gone;
        end
      end
      SLOT_SNOOP: begin
        if (job_take_i) begin
          if (recall_pending_q) begin
            recall_pending_d = 1'b0;
          end else begin
            other_pending_d = 1'b0;
          end
        end
        if (answers_done) begin
          state_d = SLOT_END;
        end
      end
      SLOT_END: begin
        if (end_take_i) begin
          state_d = SLOT_FREE;
        end
      end
      default: state_d = SLOT_FREE;
    endcase

    if (wb_take_i) begin
      wb_held_d = 1'b1;
    end

    // A target whose eviction we absorbed has no copy left and answers with
    // snoop-ack I, so the entry no longer takes its snoop data
    if (absorb_valid_i && (state_q inside {SLOT_SNOOP, SLOT_END})) begin
      data_takes_d[absorb_agent_i] = 1'b0;
    end

    // The ingress passes on only snoop data that we owed when its first beat
    // started, and it writes M or O data into our entry. Data that comes after
    // the same agent's snoop-ack was counted is logged and not counted, but it
    // is in the entry all the same, so it makes the entry a write. A cancel
    // sent later could reach the buffer after that write's B, when the entry
    // may already hold another write.
    if (data_valid_i && data_targets_q[data_agent_i] && (state_q inside {SLOT_SNOOP, SLOT_END}) &&
        (data_state_i inside {ST_M, ST_O})) begin
      dirty_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SLOT_FREE;
      vic_sent_q <= 1'b0;
      wb_held_q <= 1'b0;
      dirty_q <= 1'b0;
      absorbed_q <= '0;
      data_takes_q <= '0;
      recall_pending_q <= 1'b0;
      other_pending_q <= 1'b0;
    end else begin
      state_q <= state_d;
      vic_sent_q <= vic_sent_d;
      wb_held_q <= wb_held_d;
      dirty_q <= dirty_d;
      absorbed_q <= absorbed_d;
      data_takes_q <= data_takes_d;
      recall_pending_q <= recall_pending_d;
      other_pending_q <= other_pending_d;
    end
  end

  // Payload registers
  always_ff @(posedge clk_i) begin
    if (state_q == SLOT_FREE && reserve_i) begin
      tracker_q <= reserve_tracker_i;
      line_q <= reserve_line_i;
      way_q <= reserve_way_i;
    end
    if (wb_take_i) begin
      wb_entry_q <= wb_entry_i;
    end
    if (load) begin
      recall_targets_q <= recall_targets;
      other_targets_q <= other_targets;
      other_op_q <= other_op;
      data_targets_q <= data_targets;
    end
  end

  // Requests
  assign claim_req_o = (state_q == SLOT_CLAIM);
  assign vic_req_o = (state_q == SLOT_READ) && !vic_sent_q;
  assign wb_req_o = (state_q inside {SLOT_READ, SLOT_SNOOP}) && !wb_held_q;
  assign job_req_o = (state_q == SLOT_SNOOP) && wb_held_q && (recall_pending_q || other_pending_q);
  assign job_o = '{
          hid: SLOT_HID,
          ack_hid: SLOT_HID,
          op: recall_pending_q ? SNP_RECALL : other_op_q,
          targets: recall_pending_q ? recall_targets_q : other_targets_q,
          line: line_q,
          requester: '0,
          requester_txn: '0
      };
  assign end_req_o = (state_q == SLOT_END);
  assign end_cancel_o = !dirty_q;

  assign free_o = (state_q == SLOT_FREE);
  assign free_next_o = (state_d == SLOT_FREE);
  assign owed_go_o = (state_q inside {SLOT_CLAIM, SLOT_CLAIM_WAIT});
  assign tracker_o = tracker_q;
  assign line_o = line_q;
  assign way_o = way_q;
  assign wb_held_o = wb_held_q;
  assign wb_entry_o = wb_entry_q;
  assign data_owed_o = wb_held_q ? (owed & data_takes_q) : '0;

  // Handshakes with the engine
  `SPH_ASSERT(
      planned_flags_a,
      load |-> (recall_planned == (recall_targets != '0) && other_planned == (other_targets != '0)),
      clk_i, rst_ni)
  `SPH_ASSERT(claim_done_when_waiting_a, claim_done_i |-> state_q == SLOT_CLAIM_WAIT, clk_i, rst_ni)
  `SPH_ASSERT(claim_take_when_asked_a, claim_take_i |-> claim_req_o, clk_i, rst_ni)
  `SPH_ASSERT(victim_take_when_asked_a, vic_take_i |-> vic_req_o, clk_i, rst_ni)
  `SPH_ASSERT(victim_answer_after_read_a, vic_rsp_i |-> (state_q == SLOT_READ && vic_sent_q),
              clk_i, rst_ni)
  `SPH_ASSERT(entry_take_when_asked_a, wb_take_i |-> wb_req_o, clk_i, rst_ni)
  `SPH_ASSERT(job_take_when_asked_a, job_take_i |-> job_req_o, clk_i, rst_ni)
  `SPH_ASSERT(end_take_when_asked_a, end_take_i |-> end_req_o, clk_i, rst_ni)
  `SPH_ASSERT(reserve_when_free_a, reserve_i |-> state_q == SLOT_FREE, clk_i, rst_ni)

  // The hazard unit absorbs evictions only into the line's active entry
  `SPH_ASSERT(absorb_while_claimed_a,
              absorb_valid_i |-> (state_q inside {SLOT_READ, SLOT_SNOOP, SLOT_END}), clk_i, rst_ni)

  // Invariants
  `SPH_ASSERT(entry_before_snoop_a, job_req_o |-> wb_held_q, clk_i, rst_ni)
  `SPH_ASSERT(no_answers_before_plan_a,
              (state_q inside {SLOT_FREE, SLOT_CLAIM, SLOT_CLAIM_WAIT}) |-> owed == '0, clk_i,
              rst_ni)
  `SPH_ASSERT(end_with_every_answer_a, end_req_o |-> all_in, clk_i, rst_ni)
  `SPH_ASSERT(plan_owed_a, load |-> plan_owed == (recall_targets | other_targets), clk_i, rst_ni)

  // Every answer counted once
`ifndef SYNTHESIS
  agent_cnt_t owed_count;
  agent_cnt_t counted;
  agent_cnt_t owed_expected_q;

  assign owed_count = agent_cnt_t'($countones(owed));
  assign counted = agent_cnt_t'(rsp_valid_i && rsp_expected_o) +
      agent_cnt_t'(data_valid_i && data_expected_o);

  always_ff @(posedge clk_i) begin
    owed_expected_q <= owed_count - counted;
  end
`endif

  `SPH_ASSERT(answer_counted_once_a, (state_q == SLOT_SNOOP) |=> owed_count == owed_expected_q,
              clk_i, rst_ni)

endmodule
