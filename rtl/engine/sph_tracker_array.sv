// Protocol engine: the trackers, their shared decision logic and the snoop unit.
// Events from the front end, snoop filter and memory master are steered to the
// tracker named by their id, and round-robin arbiters share every outbound port.
// The tracker decided in the last cycle has priority on the snoop job and read
// ports, so a cycle 4 decision puts its first snoop or read request out in cycle 5.
module sph_tracker_array
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_engine_pkg::*;
#(
    parameter int unsigned FREE_BOUND = 50000,
    parameter int unsigned SNOOP_QUEUE_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // Front end
    output logic         [NUM_TRACKERS-1:0] trk_free_o,
    input  logic                            alloc_valid_i,
    input  tracker_t                        alloc_tracker_i,
    input  trk_req_t                        alloc_req_i,
    input  logic                            alloc_active_i,
    input  logic                            spec_issued_valid_i,
    input  tracker_t                        spec_issued_tracker_i,
    input  logic                            absorb_valid_i,
    // Trackers need neither the evicting agent's state nor the write-back entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  absorb_t                         absorb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            rsp_in_valid_i,
    input  rsp_in_flit_t                    rsp_in_i,
    input  logic                            snoop_data_valid_i,
    input  snoop_data_t                     snoop_data_i,

    // Snoop filter
    input  logic                          lk_rsp_valid_i,
    input  sf_lookup_rsp_t                lk_rsp_i,
    output logic                          relk_valid_o,
    input  logic                          relk_ready_i,
    output sf_lookup_t                    relk_o,
    output logic                          wr_valid_o,
    input  logic                          wr_ready_i,
    output sf_write_t                     wr_o,
    input  logic           [SF_BANKS-1:0] wake_i,

    // Hazard unit
    output logic release_valid_o,
    output hid_t release_hid_o,

    // Memory master
    output logic                        rd_valid_o,
    input  logic                        rd_ready_i,
    output mem_rd_t                     rd_o,
    input  logic                        rd_done_valid_i,
    input  tracker_t                    rd_done_tracker_i,
    input  logic                        rd_done_error_i,
    output logic     [NUM_TRACKERS-1:0] rd_drop_o,
    output logic                        mw_valid_o,
    input  logic                        mw_ready_i,
    output mem_wr_t                     mw_o,
    input  logic                        mw_done_valid_i,
    input  tracker_t                    mw_done_tracker_i,

    // Response router
    output logic      comp_valid_o,
    input  logic      comp_ready_i,
    output comp_req_t comp_o,

    // Snoop link
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_credit_i,

    output logic       err_valid_o,
    output err_event_t err_o
);

  `include "sph_assert.svh"

  localparam int unsigned N = NUM_TRACKERS;

  // Per-tracker signals
  decide_in_t         decide_in   [N];
  line_addr_t         line        [N];
  dir_live_t          live        [N];
  way_t               way         [N];
  snp_job_t           job         [N];
  comp_req_t          comp        [N];
  err_event_t         err         [N];

  logic       [N-1:0] alloc_hit;
  logic       [N-1:0] spec_hit;
  logic       [N-1:0] lookup_hit;
  logic       [N-1:0] absorb_hit;
  logic       [N-1:0] rsp_hit;
  logic       [N-1:0] data_hit;
  logic       [N-1:0] rd_done_hit;
  logic       [N-1:0] mw_done_hit;
  logic       [N-1:0] wr_done_hit;

  logic [N-1:0] relk_req, relk_accept;
  logic [N-1:0] wr_req, wr_accept, wr_write;
  logic [N-1:0] release_req, release_accept;
  logic [N-1:0] rd_req, rd_accept;
  logic [N-1:0] mw_req, mw_accept;
  logic [N-1:0] job_req, job_accept;
  logic [N-1:0] comp_req, comp_accept;
  logic [N-1:0] err_req, err_accept;

  tracker_t relk_index, wr_index, release_index, rd_index, mw_index, job_index, comp_index;
  tracker_t err_index;
  logic wr_grant_valid, release_grant_valid, job_valid, err_grant_valid;
  logic      job_ready;

  logic      lookup_ours;
  tracker_t  lookup_index;
  decision_t decision;
  logic      fresh_valid_q;
  tracker_t  fresh_index_q;

  typedef struct packed {
    hid_t       hid;
    logic       write;
    line_addr_t line;
    way_t       way;
    dir_live_t  live;
  } write_stage_t;

  logic         stage_valid_q;
  write_stage_t stage_q;
  logic         stage_load;
  logic         wr_valid_q;
  sf_write_t    wr_q;
  logic         release_valid_q;
  hid_t         release_hid_q;
  logic         wr_load;

  // Lookup results for trackers go through the shared decision
  assign lookup_ours  = lk_rsp_valid_i && (lk_rsp_i.hid < hid_t'(N));
  assign lookup_index = tracker_t'(lk_rsp_i.hid);

  sph_decide u_decide (
      .lk_rsp_i  (lk_rsp_i),
      .tracker_i (decide_in[lookup_index]),
      .decision_o(decision)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_valid_q <= 1'b0;
      fresh_index_q <= '0;
    end else begin
      fresh_valid_q <= lookup_ours && !decision.park;
      fresh_index_q <= lookup_index;
    end
  end

  // Event steering
  always_comb begin
    for (int t = 0; t < N; t++) begin
      alloc_hit[t] = alloc_valid_i && (alloc_tracker_i == tracker_t'(t));
      spec_hit[t] = spec_issued_valid_i && (spec_issued_tracker_i == tracker_t'(t));
      lookup_hit[t] = lookup_ours && (lookup_index == tracker_t'(t));
      absorb_hit[t] = absorb_valid_i && (absorb_i.hid == hid_t'(t));
      rsp_hit[t] = rsp_in_valid_i && (rsp_in_i.hid == hid_t'(t));
      data_hit[t] = snoop_data_valid_i && (snoop_data_i.hid == hid_t'(t));
      rd_done_hit[t] = rd_done_valid_i && (rd_done_tracker_i == tracker_t'(t));
      mw_done_hit[t] = mw_done_valid_i && (mw_done_tracker_i == tracker_t'(t));
      wr_done_hit[t] = wr_valid_q && wr_ready_i && (wr_q.hid == hid_t'(t));
    end
  end

  // Trackers
  for (genvar t = 0; t < N; t++) begin : g_tracker
    sph_tracker #(
        .ID        (t),
        .FREE_BOUND(FREE_BOUND)
    ) u_tracker (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .alloc_valid_i     (alloc_hit[t]),
        .alloc_req_i       (alloc_req_i),
        .spec_issued_i     (spec_hit[t]),
        .decide_o          (decide_in[t]),
        .lookup_valid_i    (lookup_hit[t]),
        .decision_i        (decision),
        .wake_i            (wake_i),
        .absorb_valid_i    (absorb_hit[t]),
        .absorb_agent_i    (absorb_i.agent),
        .absorb_flush_i    (absorb_i.flush),
        .rsp_valid_i       (rsp_hit[t]),
        .rsp_op_i          (rsp_in_i.op),
        .rsp_agent_i       (rsp_in_i.src),
        .rsp_state_i       (rsp_in_i.state),
        .snoop_data_valid_i(data_hit[t]),
        .snoop_data_agent_i(snoop_data_i.agent),
        .snoop_data_state_i(snoop_data_i.state),
        .rd_done_i         (rd_done_hit[t]),
        .relk_req_o        (relk_req[t]),
        .relk_accept_i     (relk_accept[t]),
        .wr_req_o          (wr_req[t]),
        .wr_write_o        (wr_write[t]),
        .live_o            (live[t]),
        .way_o             (way[t]),
        .wr_accept_i       (wr_accept[t]),
        .wr_done_i         (wr_done_hit[t]),
        .release_req_o     (release_req[t]),
        .release_accept_i  (release_accept[t]),
        .rd_req_o          (rd_req[t]),
        .rd_accept_i       (rd_accept[t]),
        .rd_drop_o         (rd_drop_o[t]),
        .mw_req_o          (mw_req[t]),
        .mw_accept_i       (mw_accept[t]),
        .mw_done_i         (mw_done_hit[t]),
        .job_req_o         (job_req[t]),
        .job_o             (job[t]),
        .job_accept_i      (job_accept[t]),
        .comp_req_o        (comp_req[t]),
        .comp_o            (comp[t]),
        .comp_accept_i     (comp_accept[t]),
        .err_req_o         (err_req[t]),
        .err_o             (err[t]),
        .err_accept_i      (err_accept[t]),
        .line_o            (line[t]),
        .free_o            (trk_free_o[t])
    );
  end

  // Lookup again
  sph_engine_arb #(
      .N(N)
  ) u_relk_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (relk_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (relk_ready_i),
      .valid_o         (relk_valid_o),
      .index_o         (relk_index),
      .accept_o        (relk_accept)
  );

  assign relk_o = '{hid: hid_t'(relk_index), line: line[relk_index], alloc: 1'b1};

  // Snoop filter write. The winner's live state is registered first and
  // encoded in the next stage, because the encoder is too deep to follow the
  // arbiter and its 64-way mux in one cycle.
  sph_engine_arb #(
      .N(N)
  ) u_wr_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (wr_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (stage_load),
      .valid_o         (wr_grant_valid),
      .index_o         (wr_index),
      .accept_o        (wr_accept)
  );

  assign wr_load = !wr_valid_q || wr_ready_i;
  assign stage_load = !stage_valid_q || wr_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q <= '0;
    end else if (stage_load) begin
      stage_valid_q <= wr_grant_valid;
      if (wr_grant_valid) begin
        stage_q <= '{
            hid: hid_t'(wr_index),
            write: wr_write[wr_index],
            line: line[wr_index],
            way: way[wr_index],
            live: live[wr_index]
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_q <= '0;
    end else if (wr_load) begin
      wr_valid_q <= stage_valid_q;
      if (stage_valid_q) begin
        wr_q <= '{
            hid: stage_q.hid,
            write: stage_q.write,
            line: stage_q.line,
            way: stage_q.way,
            dir: stage_q.write ? dir_pack(stage_q.live) : '0
        };
      end
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_o = wr_q;

  // Line release. The release is registered, and a release granted in the
  // cycle in which its tracker absorbs an eviction is dropped, because the
  // tracker must write the edited entry first.
  sph_engine_arb #(
      .N(N)
  ) u_release_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (release_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (1'b1),
      .valid_o         (release_grant_valid),
      .index_o         (release_index),
      .accept_o        (release_accept)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_hid_q   <= '0;
    end else begin
      release_valid_q <= release_grant_valid && !absorb_hit[release_index];
      release_hid_q   <= hid_t'(release_index);
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_hid_o   = release_hid_q;

  // Memory reads and writes
  sph_engine_arb #(
      .N(N)
  ) u_rd_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (rd_req),
      .priority_valid_i(fresh_valid_q),
      .priority_index_i(fresh_index_q),
      .ready_i         (rd_ready_i),
      .valid_o         (rd_valid_o),
      .index_o         (rd_index),
      .accept_o        (rd_accept)
  );

  assign rd_o = '{tracker: rd_index, line: line[rd_index]};

  sph_engine_arb #(
      .N(N)
  ) u_mw_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (mw_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (mw_ready_i),
      .valid_o         (mw_valid_o),
      .index_o         (mw_index),
      .accept_o        (mw_accept)
  );

  assign mw_o = '{tracker: mw_index, line: line[mw_index], strobe: '1};

  // Snoop jobs
  sph_engine_arb #(
      .N(N)
  ) u_job_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (job_req),
      .priority_valid_i(fresh_valid_q),
      .priority_index_i(fresh_index_q),
      .ready_i         (job_ready),
      .valid_o         (job_valid),
      .index_o         (job_index),
      .accept_o        (job_accept)
  );

  sph_snoop #(
      .QUEUE_DEPTH(SNOOP_QUEUE_DEPTH)
  ) u_snoop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_i),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job[job_index]),
      .snp_valid_o (snp_valid_o),
      .snp_flit_o  (snp_flit_o),
      .snp_credit_i(snp_credit_i)
  );

  // Completions
  sph_engine_arb #(
      .N(N)
  ) u_comp_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (comp_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (comp_ready_i),
      .valid_o         (comp_valid_o),
      .index_o         (comp_index),
      .accept_o        (comp_accept)
  );

  assign comp_o = comp[comp_index];

  // Error events
  sph_engine_arb #(
      .N(N)
  ) u_err_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_i       (err_req),
      .priority_valid_i(1'b0),
      .priority_index_i('0),
      .ready_i         (1'b1),
      .valid_o         (err_grant_valid),
      .index_o         (err_index),
      .accept_o        (err_accept)
  );

  assign err_valid_o = err_grant_valid;
  assign err_o = err[err_index];

  // Handshakes and invariants
  `SPH_ASSERT_STABLE(relk_stable_a, relk_valid_o, relk_ready_i, relk_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(wr_stable_a, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(rd_stable_a, rd_valid_o, rd_ready_i, rd_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(mw_stable_a, mw_valid_o, mw_ready_i, mw_o, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(comp_stable_a, comp_valid_o, comp_ready_i, comp_o, clk_i, rst_ni)
  `SPH_ASSERT(job_not_free_a, job_valid |-> !trk_free_o[job_index], clk_i, rst_ni)
  `SPH_ASSERT(alloc_free_a, alloc_valid_i |-> trk_free_o[alloc_tracker_i], clk_i, rst_ni)
  `SPH_ASSERT(active_alloc_known_a, alloc_valid_i |-> !$isunknown(alloc_active_i), clk_i, rst_ni)
  `SPH_ASSERT(read_error_known_a, rd_done_valid_i |-> !$isunknown(rd_done_error_i), clk_i, rst_ni)
  `SPH_ASSERT(lookup_in_range_a, lk_rsp_valid_i |-> lk_rsp_i.hid < hid_t'(NUM_HOME_IDS), clk_i,
              rst_ni)
  `SPH_ASSERT_KNOWN(free_known_a, trk_free_o, clk_i, rst_ni)
  `SPH_ASSERT(pack_matches_encode_a, stage_valid_q |-> dir_pack(stage_q.live) == dir_encode(
                                     stage_q.live), clk_i, rst_ni)

endmodule
