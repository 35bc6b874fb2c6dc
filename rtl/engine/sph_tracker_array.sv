// Protocol engine: the trackers, their decision stage, their ports, the done-ack
// table and the snoop unit. Events from the front end, snoop filter and memory
// master are steered to the tracker or done-ack entry named by their id. The
// decision stage is in sph_engine_decide, the arbiters of the outbound ports in
// sph_engine_ports and the protocol error records in sph_engine_err.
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
    // The absorb's home id decoded to the trackers, and the trackers that
    // this cycle's answer and snoop-data are for
    input  logic         [NUM_TRACKERS-1:0] absorb_trackers_i,
    input  logic         [NUM_TRACKERS-1:0] rsp_in_trackers_i,
    input  logic         [NUM_TRACKERS-1:0] snoop_data_trackers_i,
    // Snoop-data each tracker takes, by agent, and each busy tracker's line
    output agent_vec_t   [NUM_TRACKERS-1:0] trk_data_owed_o,
    output line_addr_t   [NUM_TRACKERS-1:0] trk_line_o,
    output logic                            handoff_valid_o,
    output hid_t                            handoff_hid_o,
    output logic         [NUM_TRACKERS-1:0] handoff_trackers_o,
    output hid_t                            handoff_to_o,

    // Line of each done-ack entry, zero while the entry is free
    output line_addr_t [NUM_DONE_ACKS-1:0] done_ack_line_o,

    // Snoop filter
    input  logic                              lk_rsp_valid_i,
    input  sf_lookup_rsp_t                    lk_rsp_i,
    input  logic           [NUM_TRACKERS-1:0] lk_rsp_trackers_i,
    output logic                              relk_valid_o,
    input  logic                              relk_ready_i,
    output sf_lookup_t                        relk_o,
    output logic                              wr_valid_o,
    input  logic                              wr_ready_i,
    output sf_write_t                         wr_o,
    input  logic           [    SF_BANKS-1:0] wake_i,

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
    input  wb_t                         mw_done_entry_i,
    output logic                        stash_end_valid_o,
    output wb_t                         stash_end_entry_o,

    // I/O bridge: a write's response may go
    output logic io_done_valid_o,
    output txn_t io_done_txn_o,

    // Response router. The done-ack name of a completion that has none yet
    // is taken from the table's offer for its link as the packet starts.
    output logic                         comp_valid_o,
    input  logic                         comp_ready_i,
    output comp_req_t                    comp_o,
    output logic                         comp_named_o,
    output logic      [NUM_TRACKERS-1:0] comp_trackers_o,
    input  logic                         fill_done_valid_i,
    input  tracker_t                     fill_done_tracker_i,
    output logic                         dat_name_valid_o,
    output done_ack_t                    dat_name_o,
    input  logic                         dat_name_send_i,
    input  tracker_t                     dat_name_tracker_i,
    output logic                         rsp_name_valid_o,
    output done_ack_t                    rsp_name_o,
    input  logic                         rsp_name_send_i,
    input  tracker_t                     rsp_name_tracker_i,

    // Back-invalidation engine
    input  logic     bi_job_valid_i,
    output logic     bi_job_ready_o,
    input  snp_job_t bi_job_i,
    input  logic     bi_slot_free_i,
    input  logic     bi_go_valid_i,
    input  tracker_t bi_go_tracker_i,
    input  logic     bi_go_refused_i,
    input  logic     bi_done_valid_i,
    input  tracker_t bi_done_tracker_i,

    // Snoop link
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_credit_i,

    // Protocol errors, one log source per cause
    output logic       [ENGINE_ERR_SOURCES-1:0] err_valid_o,
    output err_event_t [ENGINE_ERR_SOURCES-1:0] err_o,

    output logic [SPEC_DROP_COUNT_W-1:0] spec_dropped_count_o,
    output logic                         stash_accepted_o,
    output logic                         stash_declined_o,
    output logic                         stash_dropped_o
);

  `include "sph_assert.svh"

  localparam int unsigned N = NUM_TRACKERS;

  // Per-tracker signals
  decide_in_t           decide_in        [N];
  line_addr_t           line             [N];
  dir_live_t            live             [N];
  way_t                 way              [N];
  snp_job_t             job              [N];
  comp_req_t            comp             [N];
  trk_err_t             err_cause        [N];
  txn_t                 txn              [N];
  agent_t               owing_agent      [N];
  line_modify_e         mw_modify        [N];

  logic         [N-1:0] alloc_hit;
  logic         [N-1:0] spec_hit;
  logic         [N-1:0] lookup_hit;
  logic         [N-1:0] absorb_hit;
  logic         [N-1:0] rsp_hit;
  logic         [N-1:0] data_hit;
  logic         [N-1:0] rd_done_hit;
  logic         [N-1:0] mw_done_hit;
  logic         [N-1:0] wr_done_hit;
  logic         [N-1:0] fill_done_hit;
  logic         [N-1:0] go_hit;
  logic         [N-1:0] refused_hit;
  logic         [N-1:0] victim_done_hit;
  logic         [N-1:0] wr_handoff;
  logic         [N-1:0] way_valid;
  logic         [N-1:0] mw_full;
  logic         [N-1:0] mw_stash;
  logic         [N-1:0] stash_end_req;
  logic         [N-1:0] stash_end_accept;
  wb_t                  stash_end_entry  [N];
  logic         [N-1:0] stash_accepted;
  logic         [N-1:0] stash_declined;
  logic         [N-1:0] io_write;
  logic         [N-1:0] ack_named;
  logic         [N-1:0] name_send;
  logic         [N-1:0] bind_valid;
  done_ack_t            bind_entry       [N];
  logic         [N-1:0] spec_dropped;
  done_ack_t            entry            [N];

  logic [N-1:0] relk_req, relk_accept;
  logic [N-1:0] wr_req, wr_accept, wr_write;
  logic [N-1:0] release_req, release_accept;
  logic [N-1:0] rd_req, rd_accept;
  logic [N-1:0] mw_req, mw_accept;
  logic [N-1:0] job_req, job_accept;
  logic [N-1:0] comp_req, comp_accept;
  logic [N-1:0] handoff_req, handoff_accept;

  logic                           job_valid;
  logic                           job_ready;
  snp_job_t                       job_base;
  logic                           job_name_due;

  logic                           decision_victim;
  decision_t                      decision;
  logic       [            N-1:0] decision_hit;
  tracker_t                       decision_tracker;
  logic                           direct_job_valid;
  snp_job_t                       direct_job;
  logic                           direct_read_valid;
  mem_rd_t                        direct_read;

  // Done-ack table and hand-off
  logic                           snp_name_valid;
  done_ack_t                      snp_name;
  logic                           snp_name_send;
  logic                           snp_name_bind;
  tracker_t                       snp_name_tracker;
  line_addr_t                     snp_name_line;
  logic                           dat_name_bind;
  logic                           rsp_name_bind;
  logic                           ack_valid;
  logic                           ack_unused;
  done_ack_t                      ack_entry;
  logic                           table_wr_valid;
  logic                           table_wr_ready;
  done_ack_t                      table_wr_entry;
  line_addr_t                     table_wr_line;
  way_t                           table_wr_way;
  logic                           table_wr_done;
  done_ack_t                      table_wr_done_entry;
  logic                           table_release_valid;
  logic                           table_release_ready;
  done_ack_t                      table_release_entry;
  logic                           table_err_valid;
  err_event_t                     table_err;
  // Occupancy is read only by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_DONE_ACKS-1:0] done_ack_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                           handoff_valid_q;
  tracker_t                       handoff_tracker_q;
  done_ack_t                      handoff_entry_q;
  logic                           handoff_way_valid_q;
  way_t                           handoff_way_q;

  // Decision stage
  sph_engine_decide u_decide_stage (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lk_rsp_valid_i     (lk_rsp_valid_i),
      .lk_rsp_i           (lk_rsp_i),
      .lk_rsp_trackers_i  (lk_rsp_trackers_i),
      .bi_slot_free_i     (bi_slot_free_i),
      .trackers_i         (decide_in),
      .absorb_valid_i     (absorb_valid_i),
      .absorb_trackers_i  (absorb_trackers_i),
      .absorb_agent_i     (absorb_i.agent),
      .absorb_flush_i     (absorb_i.flush),
      .wake_i             (wake_i),
      .decision_hit_o     (decision_hit),
      .decision_tracker_o (decision_tracker),
      .decision_victim_o  (decision_victim),
      .decision_o         (decision),
      .direct_job_valid_o (direct_job_valid),
      .direct_job_o       (direct_job),
      .direct_read_valid_o(direct_read_valid),
      .direct_read_o      (direct_read)
  );

  // Event steering
  always_comb begin
    for (int t = 0; t < N; t++) begin
      alloc_hit[t] = alloc_valid_i && (alloc_tracker_i == tracker_t'(t));
      spec_hit[t] = spec_issued_valid_i && (spec_issued_tracker_i == tracker_t'(t));
      lookup_hit[t] = decision_hit[t];
      absorb_hit[t] = absorb_valid_i && absorb_trackers_i[t];
      rsp_hit[t] = rsp_in_trackers_i[t];
      data_hit[t] = snoop_data_trackers_i[t];
      rd_done_hit[t] = rd_done_valid_i && (rd_done_tracker_i == tracker_t'(t));
      mw_done_hit[t] = mw_done_valid_i && (mw_done_tracker_i == tracker_t'(t));
      wr_done_hit[t] = wr_valid_o && wr_ready_i && (wr_o.hid == hid_t'(t));
      fill_done_hit[t] = fill_done_valid_i && (fill_done_tracker_i == tracker_t'(t));
      go_hit[t] = bi_go_valid_i && !bi_go_refused_i && (bi_go_tracker_i == tracker_t'(t));
      refused_hit[t] = bi_go_valid_i && bi_go_refused_i && (bi_go_tracker_i == tracker_t'(t));
      victim_done_hit[t] = bi_done_valid_i && (bi_done_tracker_i == tracker_t'(t));
      name_send[t] = (dat_name_send_i && dat_name_tracker_i == tracker_t'(t)) ||
          (rsp_name_send_i && rsp_name_tracker_i == tracker_t'(t)) ||
          (snp_name_send && snp_name_tracker == tracker_t'(t));
      bind_valid[t] = (dat_name_bind && dat_name_tracker_i == tracker_t'(t)) ||
          (rsp_name_bind && rsp_name_tracker_i == tracker_t'(t)) ||
          (snp_name_bind && snp_name_tracker == tracker_t'(t));
      if (dat_name_send_i && dat_name_tracker_i == tracker_t'(t)) begin
        bind_entry[t] = dat_name_o;
      end else if (rsp_name_send_i && rsp_name_tracker_i == tracker_t'(t)) begin
        bind_entry[t] = rsp_name_o;
      end else begin
        bind_entry[t] = snp_name;
      end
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
        .lookup_victim_i   (decision_victim),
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
        .fill_done_i       (fill_done_hit[t]),
        .victim_go_i       (go_hit[t]),
        .victim_refused_i  (refused_hit[t]),
        .victim_done_i     (victim_done_hit[t]),
        .relk_req_o        (relk_req[t]),
        .relk_accept_i     (relk_accept[t]),
        .wr_req_o          (wr_req[t]),
        .wr_write_o        (wr_write[t]),
        .live_o            (live[t]),
        .way_o             (way[t]),
        .wr_accept_i       (wr_accept[t]),
        .wr_done_i         (wr_done_hit[t]),
        .wr_handoff_o      (wr_handoff[t]),
        .way_valid_o       (way_valid[t]),
        .release_req_o     (release_req[t]),
        .release_accept_i  (release_accept[t]),
        .ack_named_o       (ack_named[t]),
        .name_send_i       (name_send[t]),
        .bind_valid_i      (bind_valid[t]),
        .bind_entry_i      (bind_entry[t]),
        .entry_o           (entry[t]),
        .handoff_req_o     (handoff_req[t]),
        .handoff_accept_i  (handoff_accept[t]),
        .rd_req_o          (rd_req[t]),
        .rd_accept_i       (rd_accept[t]),
        .rd_drop_o         (rd_drop_o[t]),
        .mw_req_o          (mw_req[t]),
        .mw_modify_o       (mw_modify[t]),
        .mw_full_o         (mw_full[t]),
        .mw_accept_i       (mw_accept[t]),
        .mw_done_i         (mw_done_hit[t]),
        .mw_done_entry_i   (mw_done_entry_i),
        .io_write_o        (io_write[t]),
        .mw_stash_o        (mw_stash[t]),
        .stash_end_req_o   (stash_end_req[t]),
        .stash_end_accept_i(stash_end_accept[t]),
        .stash_end_entry_o (stash_end_entry[t]),
        .stash_accepted_o  (stash_accepted[t]),
        .stash_declined_o  (stash_declined[t]),
        .job_req_o         (job_req[t]),
        .job_o             (job[t]),
        .job_accept_i      (job_accept[t]),
        .comp_req_o        (comp_req[t]),
        .comp_o            (comp[t]),
        .comp_accept_i     (comp_accept[t]),
        .err_o             (err_cause[t]),
        .line_o            (line[t]),
        .txn_o             (txn[t]),
        .owing_agent_o     (owing_agent[t]),
        .data_owed_o       (trk_data_owed_o[t]),
        .free_o            (trk_free_o[t]),
        .spec_dropped_o    (spec_dropped[t])
    );

    assign trk_line_o[t] = trk_free_o[t] ? '0 : line[t];
  end

  // Done-ack table
  function automatic hid_t done_ack_hid(done_ack_t index);
    return hid_t'(DONE_ACK_HID_BASE + int'(index));
  endfunction

  // The table also answers for the home ids past its last entry, which name
  // nothing, so that every answer there is logged
  assign ack_valid = rsp_in_valid_i && rsp_in_i.hid >= hid_t'(DONE_ACK_HID_BASE);
  assign ack_unused = !hid_is_done_ack(rsp_in_i.hid);
  assign ack_entry = done_ack_t'(rsp_in_i.hid - hid_t'(DONE_ACK_HID_BASE));
  assign table_wr_done = wr_valid_o && wr_ready_i && hid_is_done_ack(wr_o.hid);
  assign table_wr_done_entry = done_ack_t'(wr_o.hid - hid_t'(DONE_ACK_HID_BASE));

  assign dat_name_bind = dat_name_send_i && dat_name_valid_o;
  assign rsp_name_bind = rsp_name_send_i && rsp_name_valid_o;

  sph_done_ack u_done_ack (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dat_name_valid_o   (dat_name_valid_o),
      .dat_name_o         (dat_name_o),
      .dat_bind_i         (dat_name_bind),
      .dat_tracker_i      (dat_name_tracker_i),
      .dat_line_i         (line[dat_name_tracker_i]),
      .dat_agent_i        (owing_agent[dat_name_tracker_i]),
      .rsp_name_valid_o   (rsp_name_valid_o),
      .rsp_name_o         (rsp_name_o),
      .rsp_bind_i         (rsp_name_bind),
      .rsp_tracker_i      (rsp_name_tracker_i),
      .rsp_line_i         (line[rsp_name_tracker_i]),
      .rsp_agent_i        (owing_agent[rsp_name_tracker_i]),
      .snp_name_valid_o   (snp_name_valid),
      .snp_name_o         (snp_name),
      .snp_bind_i         (snp_name_bind),
      .snp_tracker_i      (snp_name_tracker),
      .snp_line_i         (snp_name_line),
      .snp_agent_i        (owing_agent[snp_name_tracker]),
      .handoff_valid_i    (handoff_valid_q),
      .handoff_entry_i    (handoff_entry_q),
      .handoff_tracker_i  (handoff_tracker_q),
      .handoff_way_valid_i(handoff_way_valid_q),
      .handoff_way_i      (handoff_way_q),
      .ack_valid_i        (ack_valid),
      .ack_unused_i       (ack_unused),
      .ack_entry_i        (ack_entry),
      .ack_op_i           (rsp_in_i.op),
      .ack_agent_i        (rsp_in_i.src),
      .wr_valid_o         (table_wr_valid),
      .wr_ready_i         (table_wr_ready),
      .wr_entry_o         (table_wr_entry),
      .wr_line_o          (table_wr_line),
      .wr_way_o           (table_wr_way),
      .wr_done_i          (table_wr_done),
      .wr_done_entry_i    (table_wr_done_entry),
      .release_valid_o    (table_release_valid),
      .release_ready_i    (table_release_ready),
      .release_entry_o    (table_release_entry),
      .err_valid_o        (table_err_valid),
      .err_o              (table_err),
      .busy_o             (done_ack_busy),
      .line_o             (done_ack_line_o)
  );

  // Snoop filter writes and line releases
  sph_engine_release u_release (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .wr_req_i             (wr_req),
      .wr_accept_o          (wr_accept),
      .wr_write_i           (wr_write),
      .wr_handoff_i         (wr_handoff),
      .entry_i              (entry),
      .line_i               (line),
      .way_i                (way),
      .live_i               (live),
      .table_wr_valid_i     (table_wr_valid),
      .table_wr_ready_o     (table_wr_ready),
      .table_wr_entry_i     (table_wr_entry),
      .table_wr_line_i      (table_wr_line),
      .table_wr_way_i       (table_wr_way),
      .wr_valid_o           (wr_valid_o),
      .wr_ready_i           (wr_ready_i),
      .wr_o                 (wr_o),
      .release_req_i        (release_req),
      .release_accept_o     (release_accept),
      .absorb_hit_i         (absorb_hit),
      .table_release_valid_i(table_release_valid),
      .table_release_ready_o(table_release_ready),
      .table_release_entry_i(table_release_entry),
      .release_valid_o      (release_valid_o),
      .release_hid_o        (release_hid_o)
  );

  // Outbound ports
  sph_engine_ports u_ports (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .line_i              (line),
      .way_i               (way),
      .way_valid_i         (way_valid),
      .entry_i             (entry),
      .txn_i               (txn),
      .ack_named_i         (ack_named),
      .absorb_hit_i        (absorb_hit),
      .decision_tracker_i  (decision_tracker),
      .direct_job_valid_i  (direct_job_valid),
      .direct_job_i        (direct_job),
      .direct_read_valid_i (direct_read_valid),
      .direct_read_i       (direct_read),
      .relk_req_i          (relk_req),
      .relk_accept_o       (relk_accept),
      .relk_valid_o        (relk_valid_o),
      .relk_ready_i        (relk_ready_i),
      .relk_o              (relk_o),
      .handoff_req_i       (handoff_req),
      .handoff_accept_o    (handoff_accept),
      .handoff_valid_o     (handoff_valid_q),
      .handoff_tracker_o   (handoff_tracker_q),
      .handoff_trackers_o  (handoff_trackers_o),
      .handoff_entry_o     (handoff_entry_q),
      .handoff_way_valid_o (handoff_way_valid_q),
      .handoff_way_o       (handoff_way_q),
      .rd_req_i            (rd_req),
      .rd_accept_o         (rd_accept),
      .rd_valid_o          (rd_valid_o),
      .rd_ready_i          (rd_ready_i),
      .rd_o                (rd_o),
      .mw_req_i            (mw_req),
      .mw_modify_i         (mw_modify),
      .mw_full_i           (mw_full),
      .mw_stash_i          (mw_stash),
      .mw_accept_o         (mw_accept),
      .mw_valid_o          (mw_valid_o),
      .mw_ready_i          (mw_ready_i),
      .mw_o                (mw_o),
      .mw_done_valid_i     (mw_done_valid_i),
      .mw_done_tracker_i   (mw_done_tracker_i),
      .io_write_i          (io_write),
      .io_done_valid_o     (io_done_valid_o),
      .io_done_txn_o       (io_done_txn_o),
      .job_req_i           (job_req),
      .job_i               (job),
      .job_accept_o        (job_accept),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_o               (job_base),
      .job_name_due_o      (job_name_due),
      .free_i              (trk_free_o),
      .comp_req_i          (comp_req),
      .comp_i              (comp),
      .comp_accept_o       (comp_accept),
      .comp_valid_o        (comp_valid_o),
      .comp_ready_i        (comp_ready_i),
      .comp_o              (comp_o),
      .comp_named_o        (comp_named_o),
      .comp_trackers_o     (comp_trackers_o),
      .spec_dropped_i      (spec_dropped),
      .release_accept_i    (release_accept),
      .spec_dropped_count_o(spec_dropped_count_o),
      .stash_end_req_i     (stash_end_req),
      .stash_end_accept_o  (stash_end_accept),
      .stash_end_entry_i   (stash_end_entry),
      .stash_end_valid_o   (stash_end_valid_o),
      .stash_end_entry_o   (stash_end_entry_o),
      .stash_accepted_i    (stash_accepted),
      .stash_declined_i    (stash_declined),
      .stash_dropped_i     ((decision_hit != '0) && decision.stash_dropped),
      .stash_accepted_o    (stash_accepted_o),
      .stash_declined_o    (stash_declined_o),
      .stash_dropped_o     (stash_dropped_o)
  );

  assign handoff_valid_o = handoff_valid_q;
  assign handoff_hid_o = hid_t'(handoff_tracker_q);
  assign handoff_to_o = done_ack_hid(handoff_entry_q);

  // Protocol error records
  agent_t requester[N];

  always_comb begin
    for (int t = 0; t < N; t++) begin
      requester[t] = decide_in[t].agent;
    end
  end

  sph_engine_err u_err (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rsp_agent_i       (rsp_in_i.src),
      .snoop_data_agent_i(snoop_data_i.agent),
      .absorb_agent_i    (absorb_i.agent),
      .cause_i           (err_cause),
      .line_i            (line),
      .agent_i           (requester),
      .table_err_valid_i (table_err_valid),
      .table_err_i       (table_err),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o)
  );

  // Snoop jobs. A forward from a tracker that has not yet named its done-ack
  // target names a free entry as it is sent, or the tracker when none is free.
  sph_snoop #(
      .QUEUE_DEPTH(SNOOP_QUEUE_DEPTH)
  ) u_snoop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_up_i     (link_up_i),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job_base),
      .job_name_due_i(job_name_due),
      .bi_job_valid_i(bi_job_valid_i),
      .bi_job_ready_o(bi_job_ready_o),
      .bi_job_i      (bi_job_i),
      .name_valid_i  (snp_name_valid),
      .name_i        (snp_name),
      .name_send_o   (snp_name_send),
      .name_bind_o   (snp_name_bind),
      .name_tracker_o(snp_name_tracker),
      .name_line_o   (snp_name_line),
      .snp_valid_o   (snp_valid_o),
      .snp_flit_o    (snp_flit_o),
      .snp_credit_i  (snp_credit_i)
  );

  // Handshakes and invariants
`ifndef SYNTHESIS
  logic [N-1:0] absorb_bits;
  logic [N-1:0] rsp_bits;
  logic [N-1:0] data_bits;

  always_comb begin
    for (int t = 0; t < N; t++) begin
      absorb_bits[t] = (absorb_i.hid == hid_t'(t));
      rsp_bits[t] = rsp_in_valid_i && (rsp_in_i.hid == hid_t'(t));
      data_bits[t] = snoop_data_valid_i && (snoop_data_i.hid == hid_t'(t));
    end
  end

  `SPH_ASSERT(absorb_trackers_a, absorb_valid_i |-> absorb_trackers_i == absorb_bits, clk_i, rst_ni)
  `SPH_ASSERT(rsp_trackers_a, rsp_in_trackers_i == rsp_bits, clk_i, rst_ni)
  `SPH_ASSERT(data_trackers_a, snoop_data_trackers_i == data_bits, clk_i, rst_ni)
`endif
  `SPH_ASSERT(alloc_free_a, alloc_valid_i |-> trk_free_o[alloc_tracker_i], clk_i, rst_ni)
  `SPH_ASSERT(active_alloc_known_a, alloc_valid_i |-> !$isunknown(alloc_active_i), clk_i, rst_ni)
  `SPH_ASSERT(read_error_known_a, rd_done_valid_i |-> !$isunknown(rd_done_error_i), clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(free_known_a, trk_free_o, clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(one_name_per_tracker_a,
              !((dat_name_send_i && rsp_name_send_i && dat_name_tracker_i == rsp_name_tracker_i) ||
                (dat_name_send_i && snp_name_send && dat_name_tracker_i == snp_name_tracker) ||
                (rsp_name_send_i && snp_name_send && rsp_name_tracker_i == snp_name_tracker)),
              clk_i, rst_ni)
  // verilog_format: on
  `SPH_ASSERT(handoff_not_with_release_a,
              !(handoff_valid_o && release_valid_o && handoff_hid_o == release_hid_o), clk_i,
              rst_ni)
  `SPH_ASSERT_KNOWN(handoff_known_a, handoff_valid_o, clk_i, rst_ni)

endmodule
