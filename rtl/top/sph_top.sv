// Home slice top level
module sph_top
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    // Slice number, stable while out of reset
    input  slice_t slice_id_i,
    output logic   link_up_o,

    // Request link
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_credit_o,

    // Snoop link
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_credit_i,

    // Response links
    input  logic          rsp_in_valid_i,
    input  rsp_in_flit_t  rsp_in_flit_i,
    output logic          rsp_in_credit_o,
    output logic          rsp_out_valid_o,
    output rsp_out_flit_t rsp_out_flit_o,
    input  logic          rsp_out_credit_i,

    // Data links
    input  logic          dat_in_valid_i,
    input  dat_in_flit_t  dat_in_flit_i,
    output logic          dat_in_credit_o,
    output logic          dat_out_valid_o,
    output dat_out_flit_t dat_out_flit_o,
    input  logic          dat_out_credit_i,

    // Memory, AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    // I/O masters, AXI4 slave
    input  logic       [   IO_ID_W-1:0] s_axi_awid_i,
    input  logic       [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic       [           7:0] s_axi_awlen_i,
    input  logic       [           2:0] s_axi_awsize_i,
    input  logic       [           1:0] s_axi_awburst_i,
    input  io_awuser_t                  s_axi_awuser_i,
    input  logic                        s_axi_awvalid_i,
    output logic                        s_axi_awready_o,
    input  logic       [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic       [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                        s_axi_wlast_i,
    input  logic                        s_axi_wvalid_i,
    output logic                        s_axi_wready_o,
    output logic       [   IO_ID_W-1:0] s_axi_bid_o,
    output logic       [           1:0] s_axi_bresp_o,
    output logic                        s_axi_bvalid_o,
    input  logic                        s_axi_bready_i,
    input  logic       [   IO_ID_W-1:0] s_axi_arid_i,
    input  logic       [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic       [           7:0] s_axi_arlen_i,
    input  logic       [           2:0] s_axi_arsize_i,
    input  logic       [           1:0] s_axi_arburst_i,
    input  logic                        s_axi_arvalid_i,
    output logic                        s_axi_arready_o,
    output logic       [   IO_ID_W-1:0] s_axi_rid_o,
    output logic       [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic       [           1:0] s_axi_rresp_o,
    output logic                        s_axi_rlast_o,
    output logic                        s_axi_rvalid_o,
    input  logic                        s_axi_rready_i,

    // Registers, APB4
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic                  apb_pready_o,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    output logic irq_o
);

  `include "sph_assert.svh"

  logic rst_n;
  logic link_up;

  // Front end to engine
  logic [NUM_TRACKERS-1:0] trk_free;
  agent_vec_t [NUM_TRACKERS-1:0] trk_data_owed;
  line_addr_t [NUM_TRACKERS-1:0] trk_line;
  line_addr_t [NUM_DONE_ACKS-1:0] done_ack_line;
  logic alloc_valid;
  tracker_t alloc_tracker;
  trk_req_t alloc_req;
  logic alloc_active;
  logic spec_issued_valid;
  tracker_t spec_issued_tracker;
  logic absorb_valid;
  absorb_t absorb;
  logic rsp_in_valid;
  rsp_in_flit_t rsp_in;
  logic [NUM_TRACKERS-1:0] rsp_in_trackers;
  logic [NUM_TRACKERS-1:0] snoop_data_trackers;
  logic snoop_data_valid;
  snoop_data_t snoop_data;
  line_addr_t snoop_slot_line;

  // Request and eviction lanes to the snoop filter
  logic lane_ready;
  logic lane_lk_valid;
  sf_lookup_t lane_lk;
  logic lane_rmw_valid;
  sf_rmw_t lane_rmw;

  // Hazard unit
  logic hz_r_search_valid;
  line_addr_t hz_r_search_line;
  logic hz_r_busy;
  logic hz_r_insert_valid;
  hid_t hz_r_insert_hid;
  logic hz_e_search_valid;
  line_addr_t hz_e_search_line;
  logic hz_e_busy;
  hid_t hz_e_hid;
  logic [NUM_TRACKERS-1:0] hz_e_trackers;
  logic wake_valid;
  hid_t wake_hid;
  logic release_valid;
  hid_t release_hid;
  logic hz_r_stall;
  logic handoff_valid;
  hid_t handoff_hid;
  logic [NUM_TRACKERS-1:0] handoff_trackers;
  hid_t handoff_to;

  // Back-invalidation engine
  logic bi_slot_free;
  logic bi_go_valid;
  tracker_t bi_go_tracker;
  logic bi_go_refused;
  logic bi_done_valid;
  tracker_t bi_done_tracker;
  logic claim_valid;
  logic claim_ready;
  hid_t claim_hid;
  line_addr_t claim_line;
  logic claim_done_valid;
  logic claim_done_busy;
  hid_t claim_done_hid;
  logic slot_release_valid;
  hid_t slot_release_hid;
  logic vic_valid;
  logic vic_ready;
  sf_victim_t vic;
  logic vic_rsp_valid;
  sf_victim_rsp_t vic_rsp;
  logic slot_end;
  logic wb_rsv_valid;
  logic wb_rsv_ready;
  line_addr_t wb_rsv_line;
  wb_t wb_rsv_entry;
  logic wb_cancel_valid;
  wb_t wb_cancel_entry;
  wb_t [NUM_BI_SLOTS-1:0] slot_wb_entry;
  agent_vec_t [NUM_BI_SLOTS-1:0] slot_data_owed;
  line_addr_t [NUM_BI_SLOTS-1:0] slot_line;
  logic bi_job_valid;
  logic bi_job_ready;
  snp_job_t bi_job;

  // Snoop filter and engine
  logic relk_valid;
  logic relk_ready;
  sf_lookup_t relk;
  logic sf_wr_valid;
  logic sf_wr_ready;
  sf_write_t sf_wr;
  logic lk_rsp_valid;
  sf_lookup_rsp_t lk_rsp;
  logic [NUM_TRACKERS-1:0] lk_rsp_trackers;
  logic [SF_BANKS-1:0] sf_wake;

  // Memory master
  logic spec_valid;
  logic spec_ready;
  mem_rd_t spec;
  logic rd_valid;
  logic rd_ready;
  mem_rd_t rd;
  logic rd_done_valid;
  tracker_t rd_done_tracker;
  logic rd_done_error;
  logic [NUM_TRACKERS-1:0] rd_drop;
  logic wb_free_valid;
  wb_t wb_free_entry;
  logic wb_alloc_valid;
  line_addr_t wb_alloc_line;
  logic wb_data_valid;
  wb_t wb_data_entry;
  logic wb_data_beat;
  data_t wb_data;
  logic mw_valid;
  logic mw_ready;
  mem_wr_t mw;
  logic mw_done_valid;
  tracker_t mw_done_tracker;
  wb_t mw_done_entry;
  logic stash_end_valid;
  wb_t stash_end_entry;
  logic wb_rd_valid;
  logic wb_rd_ready;
  wb_t wb_rd_entry;
  logic wb_rd_data_valid;
  logic wb_rd_data_beat;
  data_t wb_rd_data;
  logic [NUM_TRACKERS-1:0] slot_wait;
  logic rd_last_valid;
  tracker_t rd_last_tracker;

  // Data buffer ports
  logic link_wr_valid;
  tracker_t link_wr_slot;
  logic link_wr_beat;
  data_t link_wr_data;
  logic dbuf_wr_valid;
  logic dbuf_wr_drop;
  logic dbuf_wr_ready;
  tracker_t dbuf_wr_slot;
  logic dbuf_wr_beat;
  data_t dbuf_wr_data;
  logic dbuf_rd_valid;
  logic dbuf_rd_ready;
  tracker_t dbuf_rd_slot;
  logic dbuf_rd_data_valid;
  logic dbuf_rd_data_beat;
  data_t dbuf_rd_data;
  logic fill_rd_valid;
  logic fill_rd_ready;
  tracker_t fill_rd_slot;
  logic fill_data_valid;
  logic fill_data_beat;
  data_t fill_data;

  // Response router
  logic ctl_valid;
  logic ctl_ready;
  rsp_out_flit_t ctl;
  logic comp_valid;
  logic comp_ready;
  comp_req_t comp;
  logic fill_done_valid;
  tracker_t fill_done_tracker;
  logic [NUM_TRACKERS-1:0] slot_locked;
  logic comp_named;
  logic [NUM_TRACKERS-1:0] comp_trackers;
  logic dat_name_valid;
  done_ack_t dat_name;
  logic dat_name_send;
  tracker_t dat_name_tracker;
  logic rsp_name_valid;
  done_ack_t rsp_name;
  logic rsp_name_send;
  tracker_t rsp_name_tracker;

  // Atomics and the I/O bridge
  atomic_args_t alloc_args;
  logic io_req_valid;
  logic io_req_ready;
  trk_req_t io_req;
  logic io_done_valid;
  txn_t io_done_txn;
  logic io_rd_valid;
  logic [IO_TXN_W-1:0] io_rd_txn;
  logic io_rd_beat;
  data_t io_rd_data;
  logic [IO_TXN_W-1:0] io_line_txn;
  io_line_t io_line;

  // Registers, error events and counters. The error log ranks the records of
  // a cycle by source, in this order.
  localparam int unsigned ERR_INGRESS = 0;
  localparam int unsigned ERR_SF = 1;
  localparam int unsigned ERR_ENGINE = 2;
  localparam int unsigned ERR_MEMORY = ERR_ENGINE + ENGINE_ERR_SOURCES;
  localparam int unsigned ERR_BI = ERR_MEMORY + 1;
  localparam int unsigned ERR_IO = ERR_BI + BI_ERR_SOURCES;
  localparam int unsigned NUM_ERR_SOURCES = ERR_IO + 1;
  logic [NUM_ERR_SOURCES-1:0] err_valid;
  err_event_t [NUM_ERR_SOURCES-1:0] err;
  logic spec_enable;
  logic stash_enable;
  logic stash_accepted;
  logic stash_declined;
  logic stash_dropped;
  logic sf_retire;
  logic inj_valid;
  logic inj_ready;
  sph_sf_pkg::sf_inject_t inj;
  logic evict_event;
  logic [SPEC_DROP_COUNT_W-1:0] spec_dropped_count;
  perf_event_t perf_event;

  // The snoop filter's hit-on-reserved flag is for its testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic sf_hit_reserved;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset
  sph_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign link_up_o = link_up;

  // Front end
  sph_ingress u_ingress (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .link_up_i            (link_up),
      .spec_enable_i        (spec_enable),
      .req_valid_i          (req_valid_i),
      .req_flit_i           (req_flit_i),
      .req_credit_o         (req_credit_o),
      .rsp_in_valid_i       (rsp_in_valid_i),
      .rsp_in_flit_i        (rsp_in_flit_i),
      .rsp_in_credit_o      (rsp_in_credit_o),
      .dat_in_valid_i       (dat_in_valid_i),
      .dat_in_flit_i        (dat_in_flit_i),
      .dat_in_credit_o      (dat_in_credit_o),
      .trk_free_i           (trk_free),
      .trk_data_owed_i      (trk_data_owed),
      .trk_line_i           (trk_line),
      .done_ack_line_i      (done_ack_line),
      .alloc_valid_o        (alloc_valid),
      .alloc_tracker_o      (alloc_tracker),
      .alloc_req_o          (alloc_req),
      .alloc_args_o         (alloc_args),
      .alloc_active_o       (alloc_active),
      .spec_issued_valid_o  (spec_issued_valid),
      .spec_issued_tracker_o(spec_issued_tracker),
      .absorb_valid_o       (absorb_valid),
      .absorb_o             (absorb),
      .rsp_in_valid_o       (rsp_in_valid),
      .rsp_in_o             (rsp_in),
      .rsp_in_trackers_o    (rsp_in_trackers),
      .snoop_data_valid_o   (snoop_data_valid),
      .snoop_data_o         (snoop_data),
      .snoop_data_trackers_o(snoop_data_trackers),
      .snoop_slot_line_o    (snoop_slot_line),
      .lane_ready_i         (lane_ready),
      .lane_lk_valid_o      (lane_lk_valid),
      .lane_lk_o            (lane_lk),
      .lane_rmw_valid_o     (lane_rmw_valid),
      .lane_rmw_o           (lane_rmw),
      .spec_valid_o         (spec_valid),
      .spec_o               (spec),
      .spec_ready_i         (spec_ready),
      .wb_free_valid_i      (wb_free_valid),
      .wb_free_entry_i      (wb_free_entry),
      .wb_alloc_valid_o     (wb_alloc_valid),
      .wb_alloc_line_o      (wb_alloc_line),
      .wb_data_valid_o      (wb_data_valid),
      .wb_data_entry_o      (wb_data_entry),
      .wb_data_beat_o       (wb_data_beat),
      .wb_data_o            (wb_data),
      .slot_wb_entry_i      (slot_wb_entry),
      .slot_data_owed_i     (slot_data_owed),
      .slot_line_i          (slot_line),
      .link_wr_valid_o      (link_wr_valid),
      .link_wr_slot_o       (link_wr_slot),
      .link_wr_beat_o       (link_wr_beat),
      .link_wr_data_o       (link_wr_data),
      .hz_r_search_valid_o  (hz_r_search_valid),
      .hz_r_search_line_o   (hz_r_search_line),
      .hz_r_busy_i          (hz_r_busy),
      .hz_r_insert_valid_o  (hz_r_insert_valid),
      .hz_r_insert_hid_o    (hz_r_insert_hid),
      .r_stall_i            (hz_r_stall),
      .hz_e_search_valid_o  (hz_e_search_valid),
      .hz_e_search_line_o   (hz_e_search_line),
      .hz_e_busy_i          (hz_e_busy),
      .hz_e_hid_i           (hz_e_hid),
      .wake_valid_i         (wake_valid),
      .wake_hid_i           (wake_hid),
      .io_valid_i           (io_req_valid),
      .io_ready_o           (io_req_ready),
      .io_i                 (io_req),
      .evict_event_o        (evict_event),
      .ctl_valid_o          (ctl_valid),
      .ctl_ready_i          (ctl_ready),
      .ctl_o                (ctl),
      .err_valid_o          (err_valid[ERR_INGRESS]),
      .err_o                (err[ERR_INGRESS]),
      // The park counts are for the testbench's occupancy probe
      /* verilator lint_off PINCONNECTEMPTY */
      .park_used_o          (),
      .park_kept_o          ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hazard unit
  sph_hazard u_hazard (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .r_search_valid_i    (hz_r_search_valid),
      .r_search_line_i     (hz_r_search_line),
      .r_busy_o            (hz_r_busy),
      .r_insert_valid_i    (hz_r_insert_valid),
      .r_insert_hid_i      (hz_r_insert_hid),
      .r_stall_o           (hz_r_stall),
      .e_search_valid_i    (hz_e_search_valid),
      .e_search_line_i     (hz_e_search_line),
      .e_busy_o            (hz_e_busy),
      .e_active_hid_o      (hz_e_hid),
      .e_active_trackers_o (hz_e_trackers),
      .claim_valid_i       (claim_valid),
      .claim_ready_o       (claim_ready),
      .claim_hid_i         (claim_hid),
      .claim_line_i        (claim_line),
      .claim_done_valid_o  (claim_done_valid),
      .claim_done_busy_o   (claim_done_busy),
      .claim_done_hid_o    (claim_done_hid),
      .release_valid_i     (release_valid),
      .release_hid_i       (release_hid),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_hid_i  (slot_release_hid),
      .handoff_valid_i     (handoff_valid),
      .handoff_hid_i       (handoff_hid),
      .handoff_trackers_i  (handoff_trackers),
      .handoff_to_i        (handoff_to),
      .wake_valid_o        (wake_valid),
      .wake_hid_o          (wake_hid)
  );

  // Snoop filter
  sph_sf_pipe u_sf_pipe (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .slice_id_i           (slice_id_i),
      .lane_ready_o         (lane_ready),
      .lane_lk_valid_i      (lane_lk_valid),
      .lane_lk_i            (lane_lk),
      .lane_rmw_valid_i     (lane_rmw_valid),
      .lane_rmw_i           (lane_rmw),
      .relk_valid_i         (relk_valid),
      .relk_ready_o         (relk_ready),
      .relk_i               (relk),
      .wr_valid_i           (sf_wr_valid),
      .wr_ready_o           (sf_wr_ready),
      .wr_i                 (sf_wr),
      .vic_valid_i          (vic_valid),
      .vic_ready_o          (vic_ready),
      .vic_i                (vic),
      .vic_rsp_valid_o      (vic_rsp_valid),
      .vic_rsp_o            (vic_rsp),
      .lk_rsp_valid_o       (lk_rsp_valid),
      .lk_rsp_o             (lk_rsp),
      .lk_rsp_trackers_o    (lk_rsp_trackers),
      .lk_rsp_hit_reserved_o(sf_hit_reserved),
      .wake_o               (sf_wake),
      .slot_end_i           (slot_end),
      .init_done_o          (link_up),
      .retire_o             (sf_retire),
      .err_valid_o          (err_valid[ERR_SF]),
      .err_o                (err[ERR_SF]),
      .inj_valid_i          (inj_valid),
      .inj_ready_o          (inj_ready),
      .inj_i                (inj)
  );

  // Protocol engine
  sph_tracker_array u_tracker_array (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .link_up_i            (link_up),
      .trk_free_o           (trk_free),
      .alloc_valid_i        (alloc_valid),
      .alloc_tracker_i      (alloc_tracker),
      .alloc_req_i          (alloc_req),
      .alloc_active_i       (alloc_active),
      .spec_issued_valid_i  (spec_issued_valid),
      .spec_issued_tracker_i(spec_issued_tracker),
      .absorb_valid_i       (absorb_valid),
      .absorb_i             (absorb),
      .rsp_in_valid_i       (rsp_in_valid),
      .rsp_in_i             (rsp_in),
      .snoop_data_valid_i   (snoop_data_valid),
      .snoop_data_i         (snoop_data),
      .absorb_trackers_i    (hz_e_trackers),
      .rsp_in_trackers_i    (rsp_in_trackers),
      .snoop_data_trackers_i(snoop_data_trackers),
      .trk_data_owed_o      (trk_data_owed),
      .trk_line_o           (trk_line),
      .done_ack_line_o      (done_ack_line),
      .handoff_valid_o      (handoff_valid),
      .handoff_hid_o        (handoff_hid),
      .handoff_trackers_o   (handoff_trackers),
      .handoff_to_o         (handoff_to),
      .lk_rsp_valid_i       (lk_rsp_valid),
      .lk_rsp_i             (lk_rsp),
      .lk_rsp_trackers_i    (lk_rsp_trackers),
      .relk_valid_o         (relk_valid),
      .relk_ready_i         (relk_ready),
      .relk_o               (relk),
      .wr_valid_o           (sf_wr_valid),
      .wr_ready_i           (sf_wr_ready),
      .wr_o                 (sf_wr),
      .wake_i               (sf_wake),
      .release_valid_o      (release_valid),
      .release_hid_o        (release_hid),
      .rd_valid_o           (rd_valid),
      .rd_ready_i           (rd_ready),
      .rd_o                 (rd),
      .rd_done_valid_i      (rd_done_valid),
      .rd_done_tracker_i    (rd_done_tracker),
      .rd_done_error_i      (rd_done_error),
      .rd_drop_o            (rd_drop),
      .mw_valid_o           (mw_valid),
      .mw_ready_i           (mw_ready),
      .mw_o                 (mw),
      .mw_done_valid_i      (mw_done_valid),
      .mw_done_tracker_i    (mw_done_tracker),
      .mw_done_entry_i      (mw_done_entry),
      .stash_end_valid_o    (stash_end_valid),
      .stash_end_entry_o    (stash_end_entry),
      .comp_valid_o         (comp_valid),
      .comp_ready_i         (comp_ready),
      .comp_o               (comp),
      .comp_named_o         (comp_named),
      .comp_trackers_o      (comp_trackers),
      .dat_name_valid_o     (dat_name_valid),
      .dat_name_o           (dat_name),
      .dat_name_send_i      (dat_name_send),
      .dat_name_tracker_i   (dat_name_tracker),
      .rsp_name_valid_o     (rsp_name_valid),
      .rsp_name_o           (rsp_name),
      .rsp_name_send_i      (rsp_name_send),
      .rsp_name_tracker_i   (rsp_name_tracker),
      .fill_done_valid_i    (fill_done_valid),
      .fill_done_tracker_i  (fill_done_tracker),
      .bi_job_valid_i       (bi_job_valid),
      .bi_job_ready_o       (bi_job_ready),
      .bi_job_i             (bi_job),
      .bi_slot_free_i       (bi_slot_free),
      .bi_go_valid_i        (bi_go_valid),
      .bi_go_tracker_i      (bi_go_tracker),
      .bi_go_refused_i      (bi_go_refused),
      .bi_done_valid_i      (bi_done_valid),
      .bi_done_tracker_i    (bi_done_tracker),
      .snp_valid_o          (snp_valid_o),
      .snp_flit_o           (snp_flit_o),
      .snp_credit_i         (snp_credit_i),
      .io_done_valid_o      (io_done_valid),
      .io_done_txn_o        (io_done_txn),
      .err_valid_o          (err_valid[ERR_ENGINE+:ENGINE_ERR_SOURCES]),
      .err_o                (err[ERR_ENGINE+:ENGINE_ERR_SOURCES]),
      .spec_dropped_count_o (spec_dropped_count),
      .stash_accepted_o     (stash_accepted),
      .stash_declined_o     (stash_declined),
      .stash_dropped_o      (stash_dropped)
  );

  // Back-invalidation engine
  sph_bi_engine u_bi_engine (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .slice_id_i          (slice_id_i),
      .lk_rsp_valid_i      (lk_rsp_valid),
      .lk_rsp_i            (lk_rsp),
      .slot_free_o         (bi_slot_free),
      .go_valid_o          (bi_go_valid),
      .go_tracker_o        (bi_go_tracker),
      .go_refused_o        (bi_go_refused),
      .done_valid_o        (bi_done_valid),
      .done_tracker_o      (bi_done_tracker),
      .claim_valid_o       (claim_valid),
      .claim_ready_i       (claim_ready),
      .claim_hid_o         (claim_hid),
      .claim_line_o        (claim_line),
      .claim_done_valid_i  (claim_done_valid),
      .claim_done_busy_i   (claim_done_busy),
      .claim_done_hid_i    (claim_done_hid),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_hid_o  (slot_release_hid),
      .vic_valid_o         (vic_valid),
      .vic_ready_i         (vic_ready),
      .vic_o               (vic),
      .vic_rsp_valid_i     (vic_rsp_valid),
      .vic_rsp_i           (vic_rsp),
      .slot_end_o          (slot_end),
      .wb_rsv_valid_o      (wb_rsv_valid),
      .wb_rsv_ready_i      (wb_rsv_ready),
      .wb_rsv_line_o       (wb_rsv_line),
      .wb_rsv_entry_i      (wb_rsv_entry),
      .wb_cancel_valid_o   (wb_cancel_valid),
      .wb_cancel_entry_o   (wb_cancel_entry),
      .slot_wb_entry_o     (slot_wb_entry),
      .slot_data_owed_o    (slot_data_owed),
      .slot_line_o         (slot_line),
      .snp_job_valid_o     (bi_job_valid),
      .snp_job_ready_i     (bi_job_ready),
      .snp_job_o           (bi_job),
      .rsp_in_valid_i      (rsp_in_valid),
      .rsp_in_i            (rsp_in),
      .snoop_data_valid_i  (snoop_data_valid),
      .snoop_data_i        (snoop_data),
      .snoop_data_line_i   (snoop_slot_line),
      .absorb_valid_i      (absorb_valid),
      .absorb_i            (absorb),
      .err_valid_o         (err_valid[ERR_BI+:BI_ERR_SOURCES]),
      .err_o               (err[ERR_BI+:BI_ERR_SOURCES])
  );

  // Memory master
  sph_mem_axi u_mem_axi (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .spec_valid_i        (spec_valid),
      .spec_ready_o        (spec_ready),
      .spec_i              (spec),
      .rd_valid_i          (rd_valid),
      .rd_ready_o          (rd_ready),
      .rd_i                (rd),
      .rd_done_valid_o     (rd_done_valid),
      .rd_done_tracker_o   (rd_done_tracker),
      .rd_done_error_o     (rd_done_error),
      .rd_drop_i           (rd_drop),
      .slot_wait_o         (slot_wait),
      .rd_last_valid_o     (rd_last_valid),
      .rd_last_tracker_o   (rd_last_tracker),
      .wb_free_valid_o     (wb_free_valid),
      .wb_free_entry_o     (wb_free_entry),
      .wb_alloc_valid_i    (wb_alloc_valid),
      .wb_alloc_line_i     (wb_alloc_line),
      .wb_data_valid_i     (wb_data_valid),
      .wb_data_entry_i     (wb_data_entry),
      .wb_data_beat_i      (wb_data_beat),
      .wb_data_i           (wb_data),
      .mw_valid_i          (mw_valid),
      .mw_ready_o          (mw_ready),
      .mw_i                (mw),
      .mw_done_valid_o     (mw_done_valid),
      .mw_done_tracker_o   (mw_done_tracker),
      .mw_done_entry_o     (mw_done_entry),
      .stash_end_valid_i   (stash_end_valid),
      .stash_end_entry_i   (stash_end_entry),
      .wb_rd_valid_i       (wb_rd_valid),
      .wb_rd_ready_o       (wb_rd_ready),
      .wb_rd_entry_i       (wb_rd_entry),
      .wb_rd_data_valid_o  (wb_rd_data_valid),
      .wb_rd_data_beat_o   (wb_rd_data_beat),
      .wb_rd_data_o        (wb_rd_data),
      .wb_rsv_valid_i      (wb_rsv_valid),
      .wb_rsv_ready_o      (wb_rsv_ready),
      .wb_rsv_line_i       (wb_rsv_line),
      .wb_rsv_entry_o      (wb_rsv_entry),
      .wb_cancel_valid_i   (wb_cancel_valid),
      .wb_cancel_entry_i   (wb_cancel_entry),
      .err_valid_o         (err_valid[ERR_MEMORY]),
      .err_o               (err[ERR_MEMORY]),
      .alloc_valid_i       (alloc_valid),
      .alloc_tracker_i     (alloc_tracker),
      .alloc_op_i          (alloc_req.op),
      .alloc_args_i        (alloc_args),
      .io_line_txn_o       (io_line_txn),
      .io_line_i           (io_line),
      .dbuf_wr_valid_o     (dbuf_wr_valid),
      .dbuf_wr_drop_o      (dbuf_wr_drop),
      .dbuf_wr_ready_i     (dbuf_wr_ready),
      .dbuf_wr_slot_o      (dbuf_wr_slot),
      .dbuf_wr_beat_o      (dbuf_wr_beat),
      .dbuf_wr_data_o      (dbuf_wr_data),
      .dbuf_rd_valid_o     (dbuf_rd_valid),
      .dbuf_rd_ready_i     (dbuf_rd_ready),
      .dbuf_rd_slot_o      (dbuf_rd_slot),
      .dbuf_rd_data_valid_i(dbuf_rd_data_valid),
      .dbuf_rd_data_beat_i (dbuf_rd_data_beat),
      .dbuf_rd_data_i      (dbuf_rd_data),
      .m_axi_awid_o        (m_axi_awid_o),
      .m_axi_awaddr_o      (m_axi_awaddr_o),
      .m_axi_awlen_o       (m_axi_awlen_o),
      .m_axi_awsize_o      (m_axi_awsize_o),
      .m_axi_awburst_o     (m_axi_awburst_o),
      .m_axi_awcache_o     (m_axi_awcache_o),
      .m_axi_awprot_o      (m_axi_awprot_o),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_wdata_o       (m_axi_wdata_o),
      .m_axi_wstrb_o       (m_axi_wstrb_o),
      .m_axi_wlast_o       (m_axi_wlast_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_bid_i         (m_axi_bid_i),
      .m_axi_bresp_i       (m_axi_bresp_i),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_arcache_o     (m_axi_arcache_o),
      .m_axi_arprot_o      (m_axi_arprot_o),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o)
  );

  // Data buffer
  sph_data_buf u_data_buf (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .link_wr_valid_i  (link_wr_valid),
      .link_wr_slot_i   (link_wr_slot),
      .link_wr_beat_i   (link_wr_beat),
      .link_wr_data_i   (link_wr_data),
      .slot_locked_i    (slot_locked),
      .mem_wr_valid_i   (dbuf_wr_valid),
      .mem_wr_drop_i    (dbuf_wr_drop),
      .mem_wr_ready_o   (dbuf_wr_ready),
      .mem_wr_slot_i    (dbuf_wr_slot),
      .mem_wr_beat_i    (dbuf_wr_beat),
      .mem_wr_data_i    (dbuf_wr_data),
      .fill_rd_valid_i  (fill_rd_valid),
      .fill_rd_ready_o  (fill_rd_ready),
      .fill_rd_slot_i   (fill_rd_slot),
      .fill_data_valid_o(fill_data_valid),
      .fill_data_beat_o (fill_data_beat),
      .fill_data_o      (fill_data),
      .mw_rd_valid_i    (dbuf_rd_valid),
      .mw_rd_ready_o    (dbuf_rd_ready),
      .mw_rd_slot_i     (dbuf_rd_slot),
      .mw_data_valid_o  (dbuf_rd_data_valid),
      .mw_data_beat_o   (dbuf_rd_data_beat),
      .mw_data_o        (dbuf_rd_data)
  );

  // Outbound responses and data
  sph_rsp_router u_rsp_router (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .link_up_i          (link_up),
      .ctl_valid_i        (ctl_valid),
      .ctl_ready_o        (ctl_ready),
      .ctl_i              (ctl),
      .comp_valid_i       (comp_valid),
      .comp_ready_o       (comp_ready),
      .comp_i             (comp),
      .comp_named_i       (comp_named),
      .comp_trackers_i    (comp_trackers),
      .dat_name_valid_i   (dat_name_valid),
      .dat_name_i         (dat_name),
      .dat_name_send_o    (dat_name_send),
      .dat_name_tracker_o (dat_name_tracker),
      .rsp_name_valid_i   (rsp_name_valid),
      .rsp_name_i         (rsp_name),
      .rsp_name_send_o    (rsp_name_send),
      .rsp_name_tracker_o (rsp_name_tracker),
      .slot_wait_i        (slot_wait),
      .rd_last_valid_i    (rd_last_valid),
      .rd_last_tracker_i  (rd_last_tracker),
      .fill_done_valid_o  (fill_done_valid),
      .fill_done_tracker_o(fill_done_tracker),
      .slot_locked_o      (slot_locked),
      .fill_rd_valid_o    (fill_rd_valid),
      .fill_rd_ready_i    (fill_rd_ready),
      .fill_rd_slot_o     (fill_rd_slot),
      .fill_data_valid_i  (fill_data_valid),
      .fill_data_beat_i   (fill_data_beat),
      .fill_data_i        (fill_data),
      .wb_rd_valid_o      (wb_rd_valid),
      .wb_rd_ready_i      (wb_rd_ready),
      .wb_rd_entry_o      (wb_rd_entry),
      .wb_rd_data_valid_i (wb_rd_data_valid),
      .wb_rd_data_beat_i  (wb_rd_data_beat),
      .wb_rd_data_i       (wb_rd_data),
      .io_rd_valid_o      (io_rd_valid),
      .io_rd_txn_o        (io_rd_txn),
      .io_rd_beat_o       (io_rd_beat),
      .io_rd_data_o       (io_rd_data),
      .rsp_out_valid_o    (rsp_out_valid_o),
      .rsp_out_flit_o     (rsp_out_flit_o),
      .rsp_out_credit_i   (rsp_out_credit_i),
      .dat_out_valid_o    (dat_out_valid_o),
      .dat_out_flit_o     (dat_out_flit_o),
      .dat_out_credit_i   (dat_out_credit_i)
  );

  // I/O bridge
  sph_io_bridge u_io_bridge (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .link_up_i      (link_up),
      .stash_enable_i (stash_enable),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awuser_i (s_axi_awuser_i),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_rid_o    (s_axi_rid_o),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .s_axi_rlast_o  (s_axi_rlast_o),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .req_valid_o    (io_req_valid),
      .req_ready_i    (io_req_ready),
      .req_o          (io_req),
      .rd_valid_i     (io_rd_valid),
      .rd_txn_i       (io_rd_txn),
      .rd_beat_i      (io_rd_beat),
      .rd_data_i      (io_rd_data),
      .done_valid_i   (io_done_valid),
      .done_txn_i     (io_done_txn),
      .line_txn_i     (io_line_txn),
      .line_o         (io_line),
      .err_valid_o    (err_valid[ERR_IO]),
      .err_o          (err[ERR_IO])
  );

  // Event counter increments
  assign perf_event = '{
          request: alloc_valid,
          retry: rsp_out_valid_o && rsp_out_flit_o.op == ROUT_RETRY,
          snoop: snp_valid_o,
          mem_read: m_axi_arvalid_o && m_axi_arready_i,
          spec_dropped: spec_dropped_count,
          mem_write: m_axi_awvalid_o && m_axi_awready_i,
          eviction: evict_event,
          back_inval: bi_go_valid && !bi_go_refused,
          stash_accepted: stash_accepted,
          stash_declined: stash_declined,
          stash_dropped: stash_dropped
      };

  // Registers and error log
  sph_regs #(
      .NUM_ERR_SOURCES(NUM_ERR_SOURCES)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .apb_paddr_i   (apb_paddr_i),
      .apb_psel_i    (apb_psel_i),
      .apb_penable_i (apb_penable_i),
      .apb_pwrite_i  (apb_pwrite_i),
      .apb_pwdata_i  (apb_pwdata_i),
      .apb_pstrb_i   (apb_pstrb_i),
      .apb_pprot_i   (apb_pprot_i),
      .apb_pready_o  (apb_pready_o),
      .apb_prdata_o  (apb_prdata_o),
      .apb_pslverr_o (apb_pslverr_o),
      .init_done_i   (link_up),
      .retire_i      (sf_retire),
      .err_valid_i   (err_valid),
      .err_i         (err),
      .event_i       (perf_event),
      .spec_enable_o (spec_enable),
      .stash_enable_o(stash_enable),
      .inj_valid_o   (inj_valid),
      .inj_ready_i   (inj_ready),
      .inj_o         (inj),
      .irq_o         (irq_o)
  );

  // The strap is checked from the reset input, which releases ahead of the
  // synchronized reset
  `SPH_ASSERT(slice_stable_a, $past(rst_ni) |-> $stable(slice_id_i), clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(slice_known_a, slice_id_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(link_up_known_a, link_up_o, clk_i, rst_n)

endmodule
