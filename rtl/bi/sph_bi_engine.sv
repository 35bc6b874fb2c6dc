// Back-invalidation engine. A lookup that needs a victim way takes the lowest
// free slot, and the slot then claims the victim line, reads and invalidates
// the victim entry and recalls every copy it lists. The slots share one port
// each to the hazard unit, the snoop filter, the memory master and the snoop
// unit, and we tell the requesting tracker when it may go on and when its
// completion write may reach the victim's way.
module sph_bi_engine
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input slice_t slice_id_i,

    // Lookup results; only those that need a victim matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           lk_rsp_valid_i,
    input sf_lookup_rsp_t lk_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requesting trackers
    output logic     slot_free_o,
    output logic     go_valid_o,
    output tracker_t go_tracker_o,
    output logic     go_refused_o,
    output logic     done_valid_o,
    output tracker_t done_tracker_o,

    // Hazard unit
    output logic       claim_valid_o,
    input  logic       claim_ready_i,
    output hid_t       claim_hid_o,
    output line_addr_t claim_line_o,
    input  logic       claim_done_valid_i,
    input  logic       claim_done_busy_i,
    input  hid_t       claim_done_hid_i,
    output logic       slot_release_valid_o,
    output hid_t       slot_release_hid_o,

    // Snoop filter
    output logic           vic_valid_o,
    input  logic           vic_ready_i,
    output sf_victim_t     vic_o,
    input  logic           vic_rsp_valid_i,
    input  sf_victim_rsp_t vic_rsp_i,
    output logic           slot_end_o,

    // Write-back entries
    output logic                          wb_rsv_valid_o,
    input  logic                          wb_rsv_ready_i,
    output line_addr_t                    wb_rsv_line_o,
    input  wb_t                           wb_rsv_entry_i,
    output logic                          wb_cancel_valid_o,
    output wb_t                           wb_cancel_entry_o,
    output wb_t        [NUM_BI_SLOTS-1:0] slot_wb_entry_o,

    // Snoop data each slot takes, by agent, and the line of each active slot
    // for the ingress's records of the data it drops
    output agent_vec_t [NUM_BI_SLOTS-1:0] slot_data_owed_o,
    output line_addr_t [NUM_BI_SLOTS-1:0] slot_line_o,

    // Snoop jobs
    output logic     snp_job_valid_o,
    input  logic     snp_job_ready_i,
    output snp_job_t snp_job_o,

    // Answers and absorbed evictions
    input logic         rsp_in_valid_i,
    input rsp_in_flit_t rsp_in_i,
    input logic         snoop_data_valid_i,
    input snoop_data_t  snoop_data_i,
    input line_addr_t   snoop_data_line_i,
    input logic         absorb_valid_i,
    // A flush absorbed by a slot goes to memory through its own entry
    /* verilator lint_off UNUSEDSIGNAL */
    input absorb_t      absorb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Protocol error records, one source for answers and one for snoop data
    output logic       [BI_ERR_SOURCES-1:0] err_valid_o,
    output err_event_t [BI_ERR_SOURCES-1:0] err_o
);

  `include "sph_assert.svh"

  // The hazard unit takes a waiting claim within two cycles of giving it priority
  localparam int unsigned CLAIM_WAIT_LIMIT = CLAIM_PRIORITY_CYCLES + 2;

  localparam int unsigned N = NUM_BI_SLOTS;

  typedef logic [N-1:0] slot_vec_t;

  function automatic hid_t slot_hid(slot_t slot);
    return hid_t'(SLOT_HID_BASE) + hid_t'(slot);
  endfunction

  function automatic slot_vec_t slot_match(hid_t hid);
    slot_vec_t vec;
    for (int s = 0; s < N; s++) begin
      vec[s] = (hid == hid_t'(SLOT_HID_BASE + s));
    end
    return vec;
  endfunction

  // Per-slot signals
  slot_vec_t reserve;
  slot_vec_t free;
  slot_vec_t free_next;
  slot_vec_t owed_go;
  tracker_t tracker[N];
  line_addr_t line[N];
  way_t way[N];
  slot_vec_t claim_req, claim_take, claim_done;
  slot_vec_t vic_req, vic_take, vic_rsp;
  slot_vec_t wb_req, wb_take, wb_held;
  wb_t wb_entry[N];
  slot_vec_t job_req, job_take;
  snp_job_t job[N];
  slot_vec_t rsp_hit, rsp_expected;
  slot_vec_t data_hit, data_expected;
  slot_vec_t absorb_hit;
  slot_vec_t end_req, end_cancel, end_take;

  // Reservation
  logic reserve_valid;
  logic tracker_result;
  slot_vec_t lowest_free;
  slot_vec_t free_at_or_above;
  line_addr_t victim_line;
  logic slot_free_q;

  assign tracker_result = hid_is_tracker(lk_rsp_i.hid);
  assign reserve_valid  = lk_rsp_valid_i && lk_rsp_i.need_victim && tracker_result && slot_free_q;
  // Lowest free slot, by a prefix fill rather than the carry chain of x & -x
  always_comb begin
    free_at_or_above = free;
    for (int distance = 1; distance < N; distance = distance * 2) begin
      free_at_or_above = free_at_or_above | (free_at_or_above << distance);
    end
  end

  assign lowest_free = free & ~(free_at_or_above << 1);
  assign reserve = reserve_valid ? lowest_free : '0;
  assign victim_line = {lk_rsp_i.victim.tag, lk_rsp_i.set, slice_id_i};

  // Answers by home id
  assign rsp_hit = rsp_in_valid_i ? slot_match(rsp_in_i.hid) : '0;
  assign data_hit = snoop_data_valid_i ? slot_match(snoop_data_i.hid) : '0;
  assign absorb_hit = absorb_valid_i ? slot_match(absorb_i.hid) : '0;
  assign claim_done = claim_done_valid_i ? slot_match(claim_done_hid_i) : '0;
  assign vic_rsp = vic_rsp_valid_i ? slot_match(vic_rsp_i.hid) : '0;

  for (genvar s = 0; s < N; s++) begin : g_slot
    sph_bi_slot #(
        .SLOT(s)
    ) u_slot (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .reserve_i        (reserve[s]),
        .reserve_tracker_i(tracker_t'(lk_rsp_i.hid)),
        .reserve_line_i   (victim_line),
        .reserve_way_i    (lk_rsp_i.way),
        .free_o           (free[s]),
        .free_next_o      (free_next[s]),
        .owed_go_o        (owed_go[s]),
        .tracker_o        (tracker[s]),
        .line_o           (line[s]),
        .way_o            (way[s]),
        .claim_req_o      (claim_req[s]),
        .claim_take_i     (claim_take[s]),
        .claim_done_i     (claim_done[s]),
        .claim_busy_i     (claim_done_busy_i),
        .vic_req_o        (vic_req[s]),
        .vic_take_i       (vic_take[s]),
        .vic_rsp_i        (vic_rsp[s]),
        .vic_found_i      (vic_rsp_i.valid),
        .vic_dir_i        (vic_rsp_i.dir),
        .wb_req_o         (wb_req[s]),
        .wb_take_i        (wb_take[s]),
        .wb_entry_i       (wb_rsv_entry_i),
        .wb_held_o        (wb_held[s]),
        .wb_entry_o       (wb_entry[s]),
        .job_req_o        (job_req[s]),
        .job_o            (job[s]),
        .job_take_i       (job_take[s]),
        .rsp_valid_i      (rsp_hit[s] && rsp_in_i.op == RIN_SNOOP_ACK),
        .rsp_agent_i      (rsp_in_i.src),
        .rsp_state_i      (rsp_in_i.state),
        .rsp_expected_o   (rsp_expected[s]),
        .data_valid_i     (data_hit[s]),
        .data_agent_i     (snoop_data_i.agent),
        .data_state_i     (snoop_data_i.state),
        .data_expected_o  (data_expected[s]),
        .absorb_valid_i   (absorb_hit[s]),
        .absorb_agent_i   (absorb_i.agent),
        .data_owed_o      (slot_data_owed_o[s]),
        .end_req_o        (end_req[s]),
        .end_cancel_o     (end_cancel[s]),
        .end_take_i       (end_take[s])
    );

    assign slot_wb_entry_o[s] = wb_entry[s];
    assign slot_line_o[s] = free[s] ? '0 : line[s];
  end

  // Claims. Each port's payload is picked by its one-hot grant.
  slot_t claim_index;
  slot_vec_t claim_pick;
  line_addr_t claim_line;

  sph_engine_arb #(
      .N(N)
  ) u_claim_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (claim_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (claim_ready_i),
      .valid_o         (claim_valid_o),
      .index_o         (claim_index),
      .pick_o          (claim_pick),
      .accept_o        (claim_take)
  );

  always_comb begin
    claim_line = '0;
    for (int s = 0; s < N; s++) begin
      claim_line = claim_line | (claim_pick[s] ? line[s] : '0);
    end
  end

  assign claim_hid_o  = slot_hid(claim_index);
  assign claim_line_o = claim_line;

  // Victim reads
  slot_t vic_index;
  slot_vec_t vic_pick;
  line_addr_t vic_line;
  way_t vic_way;

  sph_engine_arb #(
      .N(N)
  ) u_vic_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (vic_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (vic_ready_i),
      .valid_o         (vic_valid_o),
      .index_o         (vic_index),
      .pick_o          (vic_pick),
      .accept_o        (vic_take)
  );

  always_comb begin
    vic_line = '0;
    vic_way  = '0;
    for (int s = 0; s < N; s++) begin
      vic_line = vic_line | (vic_pick[s] ? line[s] : '0);
      vic_way  = vic_way | (vic_pick[s] ? way[s] : '0);
    end
  end

  assign vic_o = '{hid: slot_hid(vic_index), line: vic_line, way: vic_way};

  // Write-back entry reservations go through a register, so that the
  // buffer's entry offers do not see the slot states. The slot in the
  // register keeps asking but is left out of the choice until its take.
  slot_t wb_index;
  logic wb_pick_valid;
  slot_vec_t wb_pick;
  slot_vec_t wb_pick_onehot;
  line_addr_t wb_pick_line;
  slot_vec_t wb_staged;
  logic wb_stage_valid_q;
  slot_t wb_stage_slot_q;
  line_addr_t wb_stage_line_q;

  assign wb_staged = wb_stage_valid_q ? slot_vec_t'(1) << wb_stage_slot_q : '0;

  sph_engine_arb #(
      .N(N)
  ) u_wb_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (wb_req & ~wb_staged),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (!wb_stage_valid_q),
      .valid_o         (wb_pick_valid),
      .index_o         (wb_index),
      .pick_o          (wb_pick_onehot),
      .accept_o        (wb_pick)
  );

  always_comb begin
    wb_pick_line = '0;
    for (int s = 0; s < N; s++) begin
      wb_pick_line = wb_pick_line | (wb_pick_onehot[s] ? line[s] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_stage_valid_q <= 1'b0;
      wb_stage_slot_q  <= '0;
    end else if (!wb_stage_valid_q) begin
      wb_stage_valid_q <= wb_pick_valid;
      wb_stage_slot_q  <= wb_index;
    end else if (wb_rsv_ready_i) begin
      wb_stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!wb_stage_valid_q) begin
      wb_stage_line_q <= wb_pick_line;
    end
  end

  assign wb_rsv_valid_o = wb_stage_valid_q;
  assign wb_rsv_line_o = wb_stage_line_q;
  assign wb_take = wb_rsv_ready_i ? wb_staged : '0;

  // Snoop jobs
  slot_t job_index;
  slot_vec_t job_pick;

  sph_engine_arb #(
      .N(N)
  ) u_job_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (job_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (snp_job_ready_i),
      .valid_o         (snp_job_valid_o),
      .index_o         (job_index),
      .pick_o          (job_pick),
      .accept_o        (job_take)
  );

  always_comb begin
    snp_job_o = '0;
    for (int s = 0; s < N; s++) begin
      snp_job_o = snp_job_o | (job_pick[s] ? job[s] : '0);
    end
  end

  // Slot ends, one a cycle because the release and cancel ports are single
  slot_t end_index;
  slot_vec_t end_pick;
  logic end_valid;

  sph_engine_arb #(
      .N(N)
  ) u_end_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (end_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (1'b1),
      .valid_o         (end_valid),
      .index_o         (end_index),
      .pick_o          (end_pick),
      .accept_o        (end_take)
  );

  // Registered outputs
  logic go_valid_q;
  tracker_t go_tracker_q;
  logic go_refused_q;
  logic done_valid_q;
  tracker_t done_tracker_q;
  logic release_valid_q;
  hid_t release_hid_q;
  logic cancel_valid_q;
  wb_t cancel_entry_q;
  logic slot_end_q;
  tracker_t claim_done_tracker;
  tracker_t vic_rsp_tracker;
  logic refused;

  always_comb begin
    claim_done_tracker = '0;
    vic_rsp_tracker = '0;
    for (int s = 0; s < N; s++) begin
      if (claim_done[s]) begin
        claim_done_tracker = claim_done_tracker | tracker[s];
      end
      if (vic_rsp[s]) begin
        vic_rsp_tracker = vic_rsp_tracker | tracker[s];
      end
    end
  end

  assign refused = (claim_done != '0) && claim_done_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= 1'b1;
      go_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      release_valid_q <= 1'b0;
      cancel_valid_q <= 1'b0;
      slot_end_q <= 1'b0;
    end else begin
      slot_free_q <= (free_next != '0);
      go_valid_q <= (claim_done != '0);
      done_valid_q <= (vic_rsp != '0);
      release_valid_q <= end_valid;
      cancel_valid_q <= end_valid && ((end_pick & end_cancel) != '0);
      slot_end_q <= end_valid || refused;
    end
  end

  always_ff @(posedge clk_i) begin
    go_tracker_q   <= claim_done_tracker;
    go_refused_q   <= claim_done_busy_i;
    done_tracker_q <= vic_rsp_tracker;
    release_hid_q  <= slot_hid(end_index);
    cancel_entry_q <= wb_entry[end_index];
  end

  assign slot_free_o = slot_free_q;
  assign go_valid_o = go_valid_q;
  assign go_tracker_o = go_tracker_q;
  assign go_refused_o = go_refused_q;
  assign done_valid_o = done_valid_q;
  assign done_tracker_o = done_tracker_q;
  assign slot_release_valid_o = release_valid_q;
  assign slot_release_hid_o = release_hid_q;
  assign wb_cancel_valid_o = cancel_valid_q;
  assign wb_cancel_entry_o = cancel_entry_q;
  assign slot_end_o = slot_end_q;

  // Unexpected answers. Responses and snoop data each have their own source
  // at the log, so errors of both in one cycle are offered together.
  localparam int unsigned ERR_SOURCE_ANSWER = 0;
  localparam int unsigned ERR_SOURCE_DATA = 1;

  logic rsp_error;
  logic data_error;
  err_event_t rsp_event;
  err_event_t data_event;
  line_addr_t rsp_line;
  way_t rsp_way;
  logic [BI_ERR_SOURCES-1:0] err_valid_q;
  err_event_t [BI_ERR_SOURCES-1:0] err_q;

  // Slot of each answer, picked by its one-hot hit to keep an encode and
  // decode off the path from the answer ports. A free slot has no line.
  // Snoop data reaches us three cycles after the ingress took it, so its
  // record takes the line that the ingress read then.
  always_comb begin
    rsp_line = '0;
    rsp_way  = '0;
    for (int s = 0; s < N; s++) begin
      rsp_line = rsp_line | (rsp_hit[s] ? slot_line_o[s] : '0);
      rsp_way  = rsp_way | ((rsp_hit[s] && !free[s]) ? way[s] : '0);
    end
  end

  assign rsp_error = (rsp_hit != '0) &&
      (rsp_in_i.op != RIN_SNOOP_ACK || (rsp_hit & rsp_expected) == '0);
  assign data_error = (data_hit != '0) && ((data_hit & data_expected) == '0);

  assign rsp_event = '{
          class_: ERR_PROTOCOL,
          set: line_index(rsp_line),
          way: rsp_way,
          line: rsp_line,
          agent: rsp_in_i.src
      };
  assign data_event = '{
          class_: ERR_PROTOCOL,
          set: line_index(snoop_data_line_i),
          way: '0,
          line: snoop_data_line_i,
          agent: snoop_data_i.agent
      };

  // Records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q[ERR_SOURCE_ANSWER] <= rsp_error;
      err_valid_q[ERR_SOURCE_DATA]   <= data_error;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q[ERR_SOURCE_ANSWER] <= rsp_event;
    err_q[ERR_SOURCE_DATA]   <= data_event;
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Handshakes
  `SPH_ASSERT_STABLE(claim_stable_a, claim_valid_o, claim_ready_i, {claim_hid_o, claim_line_o},
                     clk_i, rst_ni)
  `SPH_ASSERT_STABLE(victim_stable_a, vic_valid_o, vic_ready_i, vic_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(entry_stable_a, wb_rsv_valid_o, wb_rsv_ready_i, wb_rsv_line_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(job_stable_a, snp_job_valid_o, snp_job_ready_i, snp_job_o, clk_i, rst_ni)
  `SPH_ASSERT(claim_done_for_claim_a, claim_done_valid_i |-> (claim_done & owed_go) != '0, clk_i,
              rst_ni)
  `SPH_ASSERT(victim_answer_for_read_a, vic_rsp_valid_i |-> vic_rsp != '0, clk_i, rst_ni)

  // Ownership
  `SPH_ASSERT_ONEHOT0(reserve_onehot_a, reserve, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(rsp_hit_onehot_a, rsp_hit, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(data_hit_onehot_a, data_hit, clk_i, rst_ni)
  `SPH_ASSERT(free_flag_a, slot_free_q == (free != '0), clk_i, rst_ni)
  `SPH_ASSERT(entry_before_snoop_a, snp_job_valid_o |-> wb_held[job_index], clk_i, rst_ni)
  `SPH_ASSERT(staged_still_asks_a, (wb_staged & ~wb_req) == '0, clk_i, rst_ni)
  `SPH_ASSERT(pick_when_empty_a, (wb_pick != '0) |-> !wb_stage_valid_q, clk_i, rst_ni)

  for (genvar a = 0; a < N; a++) begin : g_pair
    for (genvar b = a + 1; b < N; b++) begin : g_other
      `SPH_ASSERT(one_slot_per_line_a, (!free[a] && !free[b]) |-> line[a] != line[b], clk_i, rst_ni)
      `SPH_ASSERT(one_slot_per_tracker_a, (owed_go[a] && owed_go[b]) |-> tracker[a] != tracker[b],
                  clk_i, rst_ni)
    end
  end

  // Bounded claim wait
`ifndef SYNTHESIS
  int unsigned claim_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_wait_q <= 0;
    end else if (claim_valid_o && !claim_ready_i) begin
      claim_wait_q <= claim_wait_q + 1;
    end else begin
      claim_wait_q <= 0;
    end
  end

  `SPH_ASSERT(claim_wait_bounded_a, claim_wait_q <= CLAIM_WAIT_LIMIT, clk_i, rst_ni)
`endif

endmodule
