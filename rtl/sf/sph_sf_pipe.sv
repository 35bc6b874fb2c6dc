// Snoop-filter pipeline: banked lookup and update of the directory entries
//
// Lookups, evictions, victim reads and completion writes are steered to their
// bank by the low index bits and queued there. A bank reads all ways of a set
// in cycle 2, compares tags and chooses ways in cycle 3, and the result
// register drives lk_rsp_o in cycle 4. Results share one port, so at most one
// lookup read is started per cycle over all banks. Busy-way records, victim
// answers, the error port and the init sweep are common to the banks.
module sph_sf_pipe
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  slice_t                            slice_id_i,
    // Lanes
    output logic                              lane_ready_o,
    input  logic                              lane_lk_valid_i,
    input  sf_lookup_t                        lane_lk_i,
    input  logic                              lane_rmw_valid_i,
    input  sf_rmw_t                           lane_rmw_i,
    // Lookup again
    input  logic                              relk_valid_i,
    output logic                              relk_ready_o,
    input  sf_lookup_t                        relk_i,
    // Completion writes and releases
    input  logic                              wr_valid_i,
    output logic                              wr_ready_o,
    input  sf_write_t                         wr_i,
    // Victim reads of the back-invalidation slots
    input  logic                              vic_valid_i,
    output logic                              vic_ready_o,
    input  sf_victim_t                        vic_i,
    output logic                              vic_rsp_valid_o,
    output sf_victim_rsp_t                    vic_rsp_o,
    // Results, with the home id also decoded to the trackers
    output logic                              lk_rsp_valid_o,
    output sf_lookup_rsp_t                    lk_rsp_o,
    output logic           [NUM_TRACKERS-1:0] lk_rsp_trackers_o,
    // The hit way is reserved by another home id as its victim. The lookup
    // takes the way, and the other holder must give it back.
    output logic                              lk_rsp_hit_reserved_o,
    output logic           [    SF_BANKS-1:0] wake_o,
    // A back-invalidation slot ended, which wakes every bank
    input  logic                              slot_end_i,
    output logic                              init_done_o,
    output logic                              err_valid_o,
    output err_event_t                        err_o,
    // A way was retired after a tag double error, together with its event
    output logic                              retire_o,
    // Error injection: the flip mask goes into the next write of the entry,
    // and inj_ready_o pulses in the cycle of that write
    input  logic                              inj_valid_i,
    output logic                              inj_ready_o,
    input  sf_inject_t                        inj_i
);

  `include "sph_assert.svh"

  // Status outputs of the shared arbiters are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned OP_COUNT_W = $clog2(OP_QUEUE_DEPTH + 1);
  localparam int unsigned LANE_OPS = 2;
  localparam int unsigned ERR_SOURCES = 2 * SF_BANKS;

  // Init sweep
  logic init_active;
  bank_set_t init_set;
  logic init_done;

  sph_sf_init u_init (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .active_o(init_active),
      .set_o   (init_set),
      .done_o  (init_done)
  );

  assign init_done_o = init_done;

  // Lookups again and victim reads wait a cycle in an input register, so
  // that the tracker and slot arbiters stay out of the queue room checks
  logic relk_buf_valid_q;
  sf_lookup_t relk_buf_q;
  logic vic_buf_valid_q;
  sf_victim_t vic_buf_q;

  // Steering
  sf_op_t lane_lk_op;
  sf_op_t lane_rmw_op;
  sf_op_t relk_op;
  sf_op_t vic_op;
  bank_t lane_lk_bank;
  bank_t lane_rmw_bank;
  bank_t relk_bank;
  bank_t vic_bank;
  bank_t wr_bank;

  assign lane_lk_op = '{
          kind: OP_LOOKUP,
          hid: lane_lk_i.hid,
          line: lane_lk_i.line,
          alloc: lane_lk_i.alloc,
          stash: lane_lk_i.stash,
          agent: '0,
          way: '0
      };
  assign lane_rmw_op = '{
          kind: OP_RMW,
          hid: '0,
          line: lane_rmw_i.line,
          alloc: 1'b0,
          stash: 1'b0,
          agent: lane_rmw_i.agent,
          way: '0
      };
  assign relk_op = '{
          kind: OP_LOOKUP,
          hid: relk_buf_q.hid,
          line: relk_buf_q.line,
          alloc: relk_buf_q.alloc,
          stash: relk_buf_q.stash,
          agent: '0,
          way: '0
      };
  assign vic_op = '{
          kind: OP_VICTIM,
          hid: vic_buf_q.hid,
          line: vic_buf_q.line,
          alloc: 1'b0,
          stash: 1'b0,
          agent: '0,
          way: vic_buf_q.way
      };
  assign lane_lk_bank = line_bank(lane_lk_i.line);
  assign lane_rmw_bank = line_bank(lane_rmw_i.line);

  // A flush and a drop update the entry alike
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flush;
  assign unused_flush = lane_rmw_i.flush;
  /* verilator lint_on UNUSEDSIGNAL */
  assign relk_bank = line_bank(relk_buf_q.line);
  assign vic_bank = line_bank(vic_buf_q.line);
  assign wr_bank = line_bank(wr_i.line);

  // Queue room. Lane operations are granted two cycles ahead, so room is kept
  // for those granted last cycle and this cycle. A victim read, and a relookup
  // that has waited RELOOK_PATIENCE cycles, claim their place in that order
  // ahead of new lane grants. Any other relookup takes only a place that still
  // leaves room for the next lane grant, so it never holds the lane off.
  localparam int unsigned RELOOK_PATIENCE = 16;
  localparam int unsigned RELOOK_WAIT_W = $clog2(RELOOK_PATIENCE);

  logic lane_ready_q;
  logic lane_allowed_q;
  logic relk_urgent_q;
  logic [RELOOK_WAIT_W-1:0] relk_wait_q;
  logic [SF_BANKS-1:0][OP_COUNT_W-1:0] op_count;
  logic [SF_BANKS-1:0][OP_PUSHES-1:0] push;
  logic [SF_BANKS-1:0] vic_claim;
  logic [SF_BANKS-1:0] relk_claim;
  logic [SF_BANKS-1:0] relk_room;
  logic [SF_BANKS-1:0] vic_room;
  logic [SF_BANKS-1:0] lane_room;
  logic [SF_BANKS-1:0] wr_full;
  logic relk_fire;
  logic vic_fire;
  logic wr_fire;

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_room
    int unsigned reserved;
    int unsigned taken;

    assign reserved = (lane_allowed_q ? LANE_OPS : 0) + (lane_ready_q ? LANE_OPS : 0);
    assign vic_claim[b] = vic_buf_valid_q && vic_bank == bank_t'(b);
    assign relk_claim[b] = relk_buf_valid_q && relk_urgent_q && relk_bank == bank_t'(b);
    assign vic_room[b] = int'(op_count[b]) + int'(reserved) + 1 <= int'(OP_QUEUE_DEPTH);
    assign relk_room[b] = int'(op_count[b]) + int'(reserved) + int'(vic_claim[b]) + 1
        + (relk_urgent_q ? 0 : LANE_OPS) <= int'(OP_QUEUE_DEPTH);
    assign taken = int'(push[b][0]) + int'(push[b][1]) + int'(vic_claim[b]) + int'(relk_claim[b]);
    assign lane_room[b] = int'(op_count[b]) + int'(taken) + (lane_ready_q ? LANE_OPS : 0)
        + LANE_OPS <= int'(OP_QUEUE_DEPTH);

    assign push[b][0] = lane_rmw_valid_i && lane_rmw_bank == bank_t'(b);
    assign push[b][1] = lane_lk_valid_i && lane_lk_bank == bank_t'(b);
    assign push[b][2] = relk_fire && relk_bank == bank_t'(b);
    assign push[b][3] = vic_fire && vic_bank == bank_t'(b);
  end

  assign relk_fire = relk_buf_valid_q && init_done && relk_room[relk_bank];
  assign relk_ready_o = init_done && (!relk_buf_valid_q || relk_fire);
  assign vic_fire = vic_buf_valid_q && init_done && vic_room[vic_bank];
  assign vic_ready_o = init_done && (!vic_buf_valid_q || vic_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relk_buf_valid_q <= 1'b0;
      vic_buf_valid_q  <= 1'b0;
      relk_wait_q      <= '0;
      relk_urgent_q    <= 1'b0;
    end else begin
      if (relk_ready_o) begin
        relk_buf_valid_q <= relk_valid_i;
      end
      if (!relk_buf_valid_q || relk_fire) begin
        relk_wait_q   <= '0;
        relk_urgent_q <= 1'b0;
      end else if (!relk_urgent_q) begin
        relk_wait_q   <= relk_wait_q + 1'b1;
        relk_urgent_q <= relk_wait_q == RELOOK_WAIT_W'(RELOOK_PATIENCE - 1);
      end
      if (vic_ready_o) begin
        vic_buf_valid_q <= vic_valid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (relk_ready_o && relk_valid_i) begin
      relk_buf_q <= relk_i;
    end
    if (vic_ready_o && vic_valid_i) begin
      vic_buf_q <= vic_i;
    end
  end
  assign wr_ready_o = init_done && (!wr_i.write || !wr_full[wr_bank]);
  assign wr_fire = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_ready_q   <= 1'b0;
      lane_allowed_q <= 1'b0;
    end else begin
      lane_ready_q   <= init_done && (lane_room == '1);
      lane_allowed_q <= lane_ready_q;
    end
  end

  assign lane_ready_o = lane_ready_q;

  // Busy records
  logic [SF_BANKS-1:0] query;
  bank_set_t [SF_BANKS-1:0] query_set;
  way_mask_t [SF_BANKS-1:0] busy;
  way_mask_t [SF_BANKS-1:0] live;
  logic record_set;
  hid_t record_hid;
  bank_t record_bank;
  bank_set_t record_bank_set;
  way_t record_way;
  logic clear_found;
  bank_t clear_bank;
  bank_set_t clear_bank_set;
  way_t clear_way;

  sph_sf_busy u_busy (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .set_valid_i     (record_set),
      .set_hid_i       (record_hid),
      .set_bank_i      (record_bank),
      .set_bank_set_i  (record_bank_set),
      .set_way_i       (record_way),
      .clear_valid_i   (wr_fire),
      .clear_hid_i     (wr_i.hid),
      .handoff_i       (wr_i.write && wr_i.handoff),
      .handoff_to_i    (wr_i.next_hid),
      .query_i         (query),
      .query_set_i     (query_set),
      .busy_o          (busy),
      .live_o          (live),
      .clear_found_o   (clear_found),
      .clear_bank_o    (clear_bank),
      .clear_bank_set_o(clear_bank_set),
      .clear_way_o     (clear_way)
  );

  // Wake: a busy record released in the bank, an eviction written, a slot
  // ended. A completion write with handoff set keeps its record busy, so it
  // wakes nothing.
  logic [SF_BANKS-1:0] wake_d;
  logic [SF_BANKS-1:0] wake_q;
  logic [SF_BANKS-1:0] evict_write;
  logic release_fire;

  assign release_fire = wr_fire && !(wr_i.write && wr_i.handoff) && clear_found;

  always_comb begin
    for (int b = 0; b < SF_BANKS; b++) begin
      wake_d[b] = slot_end_i || evict_write[b] || (release_fire && clear_bank == bank_t'(b));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else begin
      wake_q <= wake_d;
    end
  end

  assign wake_o = wake_q;

  // Result slot: one lookup read a cycle, lane lookups first unless others waited.
  // A replay's result comes a cycle later than a normal one, so no lookup read
  // starts in the cycle after a replay read.
  logic [SF_BANKS-1:0] lookup_req;
  logic [SF_BANKS-1:0] lookup_req_lane;
  logic [SF_BANKS-1:0] lookup_grant;
  logic [SF_BANKS-1:0] replay_req;
  logic [SF_BANKS-1:0] replay_grant;
  logic [SF_BANKS-1:0] other_grant;
  logic other_valid;
  logic replay_valid;
  logic replay_issued_q;
  logic lane_passed_q;
  logic lane_first;

  sph_rr_arb #(
      .N(SF_BANKS)
  ) u_lookup_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (lookup_req & ~lookup_req_lane),
      .update_i     (!replay_issued_q && !lane_first),
      .grant_o      (other_grant),
      .grant_index_o(),
      .grant_valid_o(other_valid)
  );

  sph_rr_arb #(
      .N(SF_BANKS)
  ) u_replay_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (replay_req),
      .update_i     (1'b1),
      .grant_o      (replay_grant),
      .grant_index_o(),
      .grant_valid_o(replay_valid)
  );

  assign lane_first = (lookup_req_lane != '0) && !(lane_passed_q && other_valid);

  always_comb begin
    lookup_grant = '0;
    if (!replay_issued_q) begin
      lookup_grant = lane_first ? lookup_req_lane : other_grant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_issued_q <= 1'b0;
      lane_passed_q   <= 1'b0;
    end else begin
      replay_issued_q <= replay_valid;
      if (!replay_issued_q) begin
        lane_passed_q <= lane_first && other_valid;
      end
    end
  end

  // Banks
  logic [SF_BANKS-1:0] rsp_valid;
  sf_lookup_rsp_t [SF_BANKS-1:0] rsp;
  logic [SF_BANKS-1:0] rsp_reserve;
  logic [SF_BANKS-1:0] rsp_hit_busy;
  bank_set_t [SF_BANKS-1:0] rsp_set;
  logic [SF_BANKS-1:0] proto_valid;
  err_event_t [SF_BANKS-1:0] proto_event;
  logic [SF_BANKS-1:0] ecc_valid;
  err_event_t [SF_BANKS-1:0] ecc_event;
  logic [SF_BANKS-1:0] ecc_retire;
  logic [ERR_SOURCES-1:0] err_grant;
  logic [SF_BANKS-1:0] inj_apply;
  logic [SF_BANKS-1:0] victim_done;
  sf_victim_rsp_t [SF_BANKS-1:0] victim_rsp;

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_bank
    sph_sf_bank #(
        .BANK(b)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .slice_id_i       (slice_id_i),
        .init_active_i    (init_active),
        .init_set_i       (init_set),
        .push_i           (push[b]),
        .push_op_i        ({vic_op, relk_op, lane_lk_op, lane_rmw_op}),
        .op_count_o       (op_count[b]),
        .wr_push_i        (wr_fire && wr_i.write && wr_bank == bank_t'(b)),
        .wr_i             (wr_i),
        .wr_full_o        (wr_full[b]),
        .lookup_req_o     (lookup_req[b]),
        .lookup_req_lane_o(lookup_req_lane[b]),
        .lookup_grant_i   (lookup_grant[b]),
        .replay_req_o     (replay_req[b]),
        .replay_grant_i   (replay_grant[b]),
        .query_o          (query[b]),
        .query_set_o      (query_set[b]),
        .busy_i           (busy[b]),
        .live_i           (live[b]),
        .rsp_valid_o      (rsp_valid[b]),
        .rsp_o            (rsp[b]),
        .rsp_reserve_o    (rsp_reserve[b]),
        .rsp_hit_busy_o   (rsp_hit_busy[b]),
        .rsp_set_o        (rsp_set[b]),
        .wake_i           (wake_q[b]),
        .wake_next_i      (wake_d[b]),
        .evict_write_o    (evict_write[b]),
        .victim_done_o    (victim_done[b]),
        .victim_rsp_o     (victim_rsp[b]),
        .proto_valid_o    (proto_valid[b]),
        .proto_o          (proto_event[b]),
        .proto_pop_i      (err_grant[b]),
        .ecc_valid_o      (ecc_valid[b]),
        .ecc_o            (ecc_event[b]),
        .ecc_retire_o     (ecc_retire[b]),
        .ecc_pop_i        (err_grant[SF_BANKS+b]),
        .inj_valid_i      (inj_valid_i),
        .inj_i            (inj_i),
        .inj_apply_o      (inj_apply[b])
    );
  end

  assign inj_ready_o = (inj_apply != '0);

  // Result register and record update
  sf_lookup_rsp_t rsp_d;
  sf_lookup_rsp_t rsp_q;
  logic rsp_valid_q;
  logic [NUM_TRACKERS-1:0] rsp_trackers_q;
  logic hit_reserved_d;
  logic hit_reserved_q;

  always_comb begin
    rsp_d = '0;
    hit_reserved_d = 1'b0;
    record_set = 1'b0;
    record_bank = '0;
    record_bank_set = '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (rsp_valid[b]) begin
        rsp_d = rsp[b];
        hit_reserved_d = rsp_hit_busy[b];
        record_set = rsp_reserve[b];
        record_bank = bank_t'(b);
        record_bank_set = rsp_set[b];
      end
    end
  end

  assign record_hid = rsp_d.hid;
  assign record_way = rsp_d.way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      rsp_trackers_q <= '0;
      hit_reserved_q <= 1'b0;
    end else begin
      rsp_valid_q <= (rsp_valid != '0);
      if (rsp_valid != '0) begin
        rsp_q <= rsp_d;
        hit_reserved_q <= hit_reserved_d;
        for (int t = 0; t < NUM_TRACKERS; t++) begin
          rsp_trackers_q[t] <= (rsp_d.hid == hid_t'(t));
        end
      end
    end
  end

  assign lk_rsp_valid_o = rsp_valid_q;
  assign lk_rsp_o = rsp_q;
  assign lk_rsp_trackers_o = rsp_trackers_q;
  assign lk_rsp_hit_reserved_o = hit_reserved_q;

  // Victim answers, one entry per slot from acceptance to answer. An answer
  // is taken from the entry in the cycle after the invalidating write.
  typedef struct packed {
    logic      outstanding;
    logic      done;
    bank_t     bank;
    bank_set_t set;
    way_t      way;
    logic      valid;
    sf_dir_t   dir;
  } victim_entry_t;

  victim_entry_t [NUM_BI_SLOTS-1:0] victim_q;
  logic [NUM_BI_SLOTS-1:0] victim_ready;
  logic [NUM_BI_SLOTS-1:0] victim_grant;
  logic victim_any;

  function automatic slot_t slot_of(hid_t hid);
    return slot_t'(hid - hid_t'(SLOT_HID_BASE));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_BI_SLOTS; slot++) begin
        if (victim_grant[slot]) begin
          victim_q[slot].outstanding <= 1'b0;
          victim_q[slot].done <= 1'b0;
        end
        if (vic_fire && slot_of(vic_buf_q.hid) == slot_t'(slot)) begin
          victim_q[slot] <= '{
              outstanding: 1'b1,
              done: 1'b0,
              bank: vic_bank,
              set: line_bank_set(vic_buf_q.line),
              way: vic_buf_q.way,
              valid: 1'b0,
              dir: '0
          };
        end
        for (int b = 0; b < SF_BANKS; b++) begin
          if (victim_done[b] && slot_of(victim_rsp[b].hid) == slot_t'(slot)) begin
            victim_q[slot].done  <= 1'b1;
            victim_q[slot].valid <= victim_rsp[b].valid;
            victim_q[slot].dir   <= victim_rsp[b].dir;
          end
        end
      end
    end
  end

  for (genvar slot = 0; slot < NUM_BI_SLOTS; slot++) begin : g_victim_ready
    assign victim_ready[slot] = victim_q[slot].done;
  end

  sph_rr_arb #(
      .N(NUM_BI_SLOTS)
  ) u_victim_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (victim_ready),
      .update_i     (1'b1),
      .grant_o      (victim_grant),
      .grant_index_o(),
      .grant_valid_o(victim_any)
  );

  always_comb begin
    vic_rsp_o = '0;
    for (int slot = 0; slot < NUM_BI_SLOTS; slot++) begin
      if (victim_grant[slot]) begin
        vic_rsp_o.hid   = hid_t'(SLOT_HID_BASE + slot);
        vic_rsp_o.valid = victim_q[slot].valid;
        vic_rsp_o.dir   = victim_q[slot].dir;
      end
    end
  end

  assign vic_rsp_valid_o = victim_any;

  // A completion write must not reach a way before its victim read has
  // written it invalid
  logic write_to_open_victim;

  always_comb begin
    write_to_open_victim = 1'b0;
    for (int slot = 0; slot < NUM_BI_SLOTS; slot++) begin
      if (victim_q[slot].outstanding && !victim_q[slot].done && victim_q[slot].bank == wr_bank
          && victim_q[slot].set == line_bank_set(
              wr_i.line
          ) && victim_q[slot].way == wr_i.way) begin
        write_to_open_victim = 1'b1;
      end
    end
  end

  // Error port
  logic [ERR_SOURCES-1:0] err_request;
  logic err_any;
  err_event_t err_d;
  err_event_t err_q;
  logic err_valid_q;
  logic retire_d;
  logic retire_q;

  assign err_request = {ecc_valid, proto_valid};

  sph_rr_arb #(
      .N(ERR_SOURCES)
  ) u_err_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (err_request),
      .update_i     (1'b1),
      .grant_o      (err_grant),
      .grant_index_o(),
      .grant_valid_o(err_any)
  );

  always_comb begin
    err_d = '0;
    retire_d = 1'b0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (err_grant[b]) begin
        err_d = proto_event[b];
      end
      if (err_grant[SF_BANKS+b]) begin
        err_d = ecc_event[b];
        retire_d = ecc_retire[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      retire_q <= 1'b0;
    end else begin
      err_valid_q <= err_any;
      retire_q <= err_any && retire_d;
      if (err_any) begin
        err_q <= err_d;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign retire_o = retire_q;

  /* verilator lint_on PINCONNECTEMPTY */

  // Assertions
  `SPH_ASSERT(lane_lookup_granted_a, !lane_lk_valid_i || lane_allowed_q, clk_i, rst_ni)
  `SPH_ASSERT(lane_evict_granted_a, !lane_rmw_valid_i || lane_allowed_q, clk_i, rst_ni)
  `SPH_ASSERT(lane_stash_no_alloc_a, !(lane_lk_valid_i && lane_lk_i.stash && lane_lk_i.alloc),
              clk_i, rst_ni)
  `SPH_ASSERT(relk_stash_no_alloc_a, !(relk_valid_i && relk_i.stash && relk_i.alloc), clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(one_result_a, rsp_valid, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(one_lookup_read_a, lookup_grant, clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(write_to_reserved_way_a,
              !(wr_fire && wr_i.write && clear_found) ||
                  (clear_bank == wr_bank && clear_bank_set == line_bank_set(wr_i.line) &&
                   clear_way == wr_i.way), clk_i, rst_ni)
  // verilog_format: on
  `SPH_ASSERT_STABLE(relk_stable_a, relk_valid_i, relk_ready_o, relk_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(wr_stable_a, wr_valid_i, wr_ready_o, wr_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(inj_stable_a, inj_valid_i, inj_ready_o, inj_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(rsp_valid_known_a, lk_rsp_valid_o, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(err_valid_known_a, err_valid_o, clk_i, rst_ni)
  // A bank keeps each event until its grant, and every grant reaches the port
  `SPH_ASSERT(err_grant_requested_a, (err_grant & ~err_request) == '0, clk_i, rst_ni)
  `SPH_ASSERT(err_grant_sent_a, err_any |=> err_valid_o, clk_i, rst_ni)
  `SPH_ASSERT(retire_with_event_a, !retire_o || (err_valid_o && err_o.class_ == ERR_SF_TAG_DOUBLE),
              clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(vic_rsp_valid_known_a, vic_rsp_valid_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(vic_stable_a, vic_valid_i, vic_ready_o, vic_i, clk_i, rst_ni)
  `SPH_ASSERT(vic_from_slot_a, !vic_valid_i || hid_is_slot(vic_i.hid), clk_i, rst_ni)
  `SPH_ASSERT(vic_one_per_slot_a, !vic_fire || !victim_q[slot_of(vic_buf_q.hid)].outstanding,
              clk_i, rst_ni)
  `SPH_ASSERT(no_write_to_open_victim_a, !(wr_fire && wr_i.write && write_to_open_victim), clk_i,
              rst_ni)
  `SPH_ASSERT(handoff_with_write_a, !(wr_valid_i && wr_i.handoff) || wr_i.write, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Queue room guarantees. A victim read that waits enters no later than the
  // cycle after its bank pops an operation, and so does an urgent relookup
  // while no victim read claims its bank. Only lane operations, victim reads
  // and urgent relookups can withhold the lane ready.
  logic [SF_BANKS-1:0] lane_fits;
  logic [SF_BANKS-1:0] popped;
  int unsigned expected_count_q[SF_BANKS];
  logic vic_waited_q;
  logic relk_waited_q;

  always_comb begin
    for (int b = 0; b < SF_BANKS; b++) begin
      lane_fits[b] = int'(op_count[b]) + $countones(push[b]) + int'(vic_claim[b] && !push[b][3]) +
          int'(relk_claim[b] && !push[b][2]) + (lane_ready_q ? LANE_OPS : 0) + LANE_OPS <=
          int'(OP_QUEUE_DEPTH);
      popped[b] = expected_count_q[b] == int'(op_count[b]) + 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vic_waited_q  <= 1'b0;
      relk_waited_q <= 1'b0;
      for (int b = 0; b < SF_BANKS; b++) begin
        expected_count_q[b] <= 0;
      end
    end else begin
      vic_waited_q  <= vic_buf_valid_q && !vic_fire;
      relk_waited_q <= relk_buf_valid_q && relk_urgent_q && !relk_fire && !vic_claim[relk_bank];
      for (int b = 0; b < SF_BANKS; b++) begin
        expected_count_q[b] <= int'(op_count[b]) + $countones(push[b]);
      end
    end
  end

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_room_check
    `SPH_ASSERT(lane_room_kept_a,
                int'(op_count[b]) + (lane_allowed_q ? LANE_OPS : 0) + (lane_ready_q ? LANE_OPS : 0)
                <= int'(OP_QUEUE_DEPTH),
                clk_i, rst_ni)
  end

  `SPH_ASSERT(victim_enters_after_pop_a, !(vic_waited_q && popped[vic_bank]) || vic_fire, clk_i,
              rst_ni)
  // verilog_format: off
  `SPH_ASSERT(urgent_relook_enters_after_pop_a,
              !(relk_waited_q && popped[relk_bank] && !vic_claim[relk_bank]) || relk_fire,
              clk_i, rst_ni)
  `SPH_ASSERT(relook_leaves_lane_room_a,
              !(relk_fire && !relk_urgent_q) || lane_fits[relk_bank], clk_i, rst_ni)
  `SPH_ASSERT(lane_ready_with_room_a, (init_done && lane_fits == '1) |=> lane_ready_q, clk_i,
              rst_ni)
  // verilog_format: on

  // Result-slot fairness. Counting the cycles that do not follow a replay
  // read, the lane never loses two in a row, and neither do the queued
  // lookups of the other banks. A bank whose lookup read waits without a
  // break is passed over by at most 2 * SF_BANKS grants: once as a lane
  // lookup, then SF_BANKS - 1 round-robin turns with a lane grant before
  // each, and one more lane grant.
  localparam int unsigned LOOKUP_PASS_LIMIT = 2 * SF_BANKS;
  // A bank whose replay waits without a break is passed over by at most
  // SF_BANKS - 1 replay grants, and the bank that took the last replay grant
  // loses every tie for the next one.
  localparam int unsigned REPLAY_PASS_LIMIT = SF_BANKS - 1;

  logic lookup_granting;
  logic lane_loses;
  logic others_lose;
  logic lane_lost_q;
  logic others_lost_q;
  logic [SF_BANKS-1:0] last_replay_q;
  int unsigned lookup_passed_q[SF_BANKS];
  int unsigned replay_passed_q[SF_BANKS];

  assign lookup_granting = lookup_grant != '0;
  assign lane_loses = lookup_granting && lookup_req_lane != '0 && !lane_first;
  assign others_lose = lookup_granting && other_valid && lane_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_lost_q   <= 1'b0;
      others_lost_q <= 1'b0;
      last_replay_q <= '0;
      for (int b = 0; b < SF_BANKS; b++) begin
        lookup_passed_q[b] <= 0;
        replay_passed_q[b] <= 0;
      end
    end else begin
      if (!replay_issued_q) begin
        lane_lost_q   <= lane_loses;
        others_lost_q <= others_lose;
      end
      if (replay_valid) begin
        last_replay_q <= replay_grant;
      end
      for (int b = 0; b < SF_BANKS; b++) begin
        if (!lookup_req[b] || lookup_grant[b]) begin
          lookup_passed_q[b] <= 0;
        end else if (lookup_granting) begin
          lookup_passed_q[b] <= lookup_passed_q[b] + 1;
        end
        if (!replay_req[b] || replay_grant[b]) begin
          replay_passed_q[b] <= 0;
        end else if (replay_valid) begin
          replay_passed_q[b] <= replay_passed_q[b] + 1;
        end
      end
    end
  end

  `SPH_ASSERT(lane_not_passed_twice_a, !(lane_loses && lane_lost_q), clk_i, rst_ni)
  `SPH_ASSERT(others_not_passed_twice_a, !(others_lose && others_lost_q), clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(replay_tie_to_other_bank_a,
              $countones(replay_req) < 2 || (replay_grant & last_replay_q) == '0, clk_i, rst_ni)
  // verilog_format: on

  for (genvar b = 0; b < SF_BANKS; b++) begin : g_fairness
    `SPH_ASSERT(lookup_pass_limit_a, lookup_passed_q[b] <= LOOKUP_PASS_LIMIT, clk_i, rst_ni)
    `SPH_ASSERT(replay_pass_limit_a, replay_passed_q[b] <= REPLAY_PASS_LIMIT, clk_i, rst_ni)
  end
`endif

endmodule
