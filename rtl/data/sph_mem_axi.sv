// Memory AXI4 master: the read side and the write-back buffer, with their
// error events merged. Reads of a line wait for every write-back of that line
// allocated or reserved before them, so a read never passes a write to its line.
// Tracker slots reach the buffer through the modify stage, which applies
// atomics and merges I/O writes.
module sph_mem_axi
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Speculative reads, cycle 2
    input  logic    spec_valid_i,
    output logic    spec_ready_o,
    input  mem_rd_t spec_i,

    // Normal reads
    input  logic    rd_valid_i,
    output logic    rd_ready_o,
    input  mem_rd_t rd_i,

    output logic     rd_done_valid_o,
    output tracker_t rd_done_tracker_o,
    output logic     rd_done_error_o,

    input  logic     [NUM_TRACKERS-1:0] rd_drop_i,
    output logic     [NUM_TRACKERS-1:0] slot_wait_o,
    output logic                        rd_last_valid_o,
    output tracker_t                    rd_last_tracker_o,

    // Write-back entries for lane E
    output logic       wb_free_valid_o,
    output wb_t        wb_free_entry_o,
    input  logic       wb_alloc_valid_i,
    input  line_addr_t wb_alloc_line_i,

    input logic  wb_data_valid_i,
    input wb_t   wb_data_entry_i,
    input logic  wb_data_beat_i,
    input data_t wb_data_i,

    // Tracker-sourced writes
    input  logic     mw_valid_i,
    output logic     mw_ready_o,
    input  mem_wr_t  mw_i,
    output logic     mw_done_valid_o,
    output tracker_t mw_done_tracker_o,
    output wb_t      mw_done_entry_o,

    // End of a declined stash, which frees its entry after its B
    input logic stash_end_valid_i,
    input wb_t  stash_end_entry_i,

    // Stash fill reads of the buffer, both beats of one entry per grant
    input  logic  wb_rd_valid_i,
    output logic  wb_rd_ready_o,
    input  wb_t   wb_rd_entry_i,
    output logic  wb_rd_data_valid_o,
    output logic  wb_rd_data_beat_o,
    output data_t wb_rd_data_o,

    // Atomic arguments, written at allocation
    input logic         alloc_valid_i,
    input tracker_t     alloc_tracker_i,
    input home_op_e     alloc_op_i,
    input atomic_args_t alloc_args_i,

    // I/O write bytes, read from the bridge during a merge
    output logic     [IO_TXN_W-1:0] io_line_txn_o,
    input  io_line_t                io_line_i,

    // Entries reserved for back-invalidation slots
    input  logic       wb_rsv_valid_i,
    output logic       wb_rsv_ready_o,
    input  line_addr_t wb_rsv_line_i,
    output wb_t        wb_rsv_entry_o,
    input  logic       wb_cancel_valid_i,
    input  wb_t        wb_cancel_entry_i,

    output logic       err_valid_o,
    output err_event_t err_o,

    // Data buffer, memory write port
    output logic     dbuf_wr_valid_o,
    output logic     dbuf_wr_drop_o,
    input  logic     dbuf_wr_ready_i,
    output tracker_t dbuf_wr_slot_o,
    output logic     dbuf_wr_beat_o,
    output data_t    dbuf_wr_data_o,

    // Data buffer, memory master read port
    output logic     dbuf_rd_valid_o,
    input  logic     dbuf_rd_ready_i,
    output tracker_t dbuf_rd_slot_o,
    input  logic     dbuf_rd_data_valid_i,
    input  logic     dbuf_rd_data_beat_i,
    input  data_t    dbuf_rd_data_i,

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
    output logic                  m_axi_rready_o
);

  `include "sph_assert.svh"

  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned FLIGHT_READS = AR_DEPTH;

  line_addr_t wb_line[WB_ENTRIES];
  line_addr_t flight_line[FLIGHT_READS];
  logic [FLIGHT_READS-1:0] flight_valid;
  logic [$clog2(AR_DEPTH+1)-1:0] ar_backlog;
  logic ar_pop;
  logic [WB_ENTRIES-1:0] wb_pending;
  logic [WB_ENTRIES-1:0] wb_done;

  // Write side of the buffer
  logic [WB_ENTRIES-1:0] wb_ready;
  logic [WB_ENTRIES-1:0] wb_fill;
  logic wb_issue;
  logic [WB_ENTRIES-1:0] wb_issue_grant;
  logic wb_ram_rd_en;
  wb_t wb_ram_rd_entry;
  logic wb_ram_rd_beat;
  data_t wb_ram_rd_data;
  logic [AXI_STRB_W-1:0] wb_ram_rd_strobe;
  logic [WB_ENTRIES-1:0] wb_b_done;
  logic [WB_ENTRIES-1:0] wb_stash_ready;
  logic wb_fill_end_valid;
  wb_t wb_fill_end_entry;

  logic rd_err_valid;
  err_event_t rd_err;
  logic wb_err_valid;
  err_event_t wb_err;
  logic rd_err_ready;
  logic wb_err_ready;
  logic wb_err_first_q;

  // Copies between the buffer and the modify stage
  logic copy_rd_valid;
  logic copy_rd_ready;
  tracker_t copy_rd_slot;
  line_modify_e copy_rd_modify;
  txn_t copy_rd_txn;
  logic [AXI_STRB_W*BEATS_PER_LINE-1:0] copy_rd_strobe;
  logic copy_data_valid;
  logic copy_data_beat;
  data_t copy_data;
  logic [AXI_STRB_W-1:0] copy_strobe;

  sph_mem_rd #(
      .AR_DEPTH(AR_DEPTH)
  ) u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .spec_valid_i     (spec_valid_i),
      .spec_ready_o     (spec_ready_o),
      .spec_i           (spec_i),
      .rd_valid_i       (rd_valid_i),
      .rd_ready_o       (rd_ready_o),
      .rd_i             (rd_i),
      .rd_done_valid_o  (rd_done_valid_o),
      .rd_done_tracker_o(rd_done_tracker_o),
      .rd_done_error_o  (rd_done_error_o),
      .rd_drop_i        (rd_drop_i),
      .slot_wait_o      (slot_wait_o),
      .rd_last_valid_o  (rd_last_valid_o),
      .rd_last_tracker_o(rd_last_tracker_o),
      .wb_line_i        (wb_line),
      .wb_pending_i     (wb_pending),
      .wb_done_i        (wb_done),
      .flight_line_o    (flight_line),
      .flight_valid_o   (flight_valid),
      .ar_backlog_o     (ar_backlog),
      .ar_pop_o         (ar_pop),
      .dbuf_wr_valid_o  (dbuf_wr_valid_o),
      .dbuf_wr_drop_o   (dbuf_wr_drop_o),
      .dbuf_wr_ready_i  (dbuf_wr_ready_i),
      .dbuf_wr_slot_o   (dbuf_wr_slot_o),
      .dbuf_wr_beat_o   (dbuf_wr_beat_o),
      .dbuf_wr_data_o   (dbuf_wr_data_o),
      .err_valid_o      (rd_err_valid),
      .err_ready_i      (rd_err_ready),
      .err_o            (rd_err),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o)
  );

  sph_mem_wb #(
      .AR_DEPTH(AR_DEPTH)
  ) u_wb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .wb_free_valid_o      (wb_free_valid_o),
      .wb_free_entry_o      (wb_free_entry_o),
      .wb_alloc_valid_i     (wb_alloc_valid_i),
      .wb_alloc_line_i      (wb_alloc_line_i),
      .wb_data_valid_i      (wb_data_valid_i),
      .wb_data_entry_i      (wb_data_entry_i),
      .wb_data_beat_i       (wb_data_beat_i),
      .wb_data_i            (wb_data_i),
      .mw_valid_i           (mw_valid_i),
      .mw_ready_o           (mw_ready_o),
      .mw_i                 (mw_i),
      .mw_done_valid_o      (mw_done_valid_o),
      .mw_done_tracker_o    (mw_done_tracker_o),
      .mw_done_entry_o      (mw_done_entry_o),
      .stash_end_valid_i    (stash_end_valid_i),
      .stash_end_entry_i    (stash_end_entry_i),
      .fill_end_valid_i     (wb_fill_end_valid),
      .fill_end_entry_i     (wb_fill_end_entry),
      .wb_rsv_valid_i       (wb_rsv_valid_i),
      .wb_rsv_ready_o       (wb_rsv_ready_o),
      .wb_rsv_line_i        (wb_rsv_line_i),
      .wb_rsv_entry_o       (wb_rsv_entry_o),
      .wb_cancel_valid_i    (wb_cancel_valid_i),
      .wb_cancel_entry_i    (wb_cancel_entry_i),
      .dbuf_rd_valid_o      (copy_rd_valid),
      .dbuf_rd_ready_i      (copy_rd_ready),
      .dbuf_rd_slot_o       (copy_rd_slot),
      .dbuf_rd_modify_o     (copy_rd_modify),
      .dbuf_rd_txn_o        (copy_rd_txn),
      .dbuf_rd_strobe_o     (copy_rd_strobe),
      .dbuf_rd_data_valid_i (copy_data_valid),
      .dbuf_rd_data_beat_i  (copy_data_beat),
      .dbuf_rd_data_i       (copy_data),
      .dbuf_rd_data_strobe_i(copy_strobe),
      .flight_line_i        (flight_line),
      .flight_valid_i       (flight_valid),
      .ar_backlog_i         (ar_backlog),
      .ar_pop_i             (ar_pop),
      .wb_line_o            (wb_line),
      .wb_pending_o         (wb_pending),
      .wb_done_o            (wb_done),
      .wb_ready_o           (wb_ready),
      .wb_fill_o            (wb_fill),
      .issue_i              (wb_issue),
      .issue_grant_i        (wb_issue_grant),
      .ram_rd_en_i          (wb_ram_rd_en),
      .ram_rd_entry_i       (wb_ram_rd_entry),
      .ram_rd_beat_i        (wb_ram_rd_beat),
      .ram_rd_data_o        (wb_ram_rd_data),
      .ram_rd_strobe_o      (wb_ram_rd_strobe),
      .stash_ready_o        (wb_stash_ready),
      .b_done_i             (wb_b_done)
  );

  sph_mem_wb_issue u_wb_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (wb_ready),
      .fill_i           (wb_fill),
      .done_i           (wb_done),
      .line_i           (wb_line),
      .issue_o          (wb_issue),
      .issue_grant_o    (wb_issue_grant),
      .ram_rd_en_o      (wb_ram_rd_en),
      .ram_rd_entry_o   (wb_ram_rd_entry),
      .ram_rd_beat_o    (wb_ram_rd_beat),
      .ram_rd_data_i    (wb_ram_rd_data),
      .ram_rd_strobe_i  (wb_ram_rd_strobe),
      .fill_rd_valid_i  (wb_rd_valid_i),
      .fill_rd_ready_o  (wb_rd_ready_o),
      .fill_rd_entry_i  (wb_rd_entry_i),
      .fill_data_valid_o(wb_rd_data_valid_o),
      .fill_data_beat_o (wb_rd_data_beat_o),
      .fill_data_o      (wb_rd_data_o),
      .fill_end_valid_o (wb_fill_end_valid),
      .fill_end_entry_o (wb_fill_end_entry),
      .stash_ready_i    (wb_stash_ready),
      .b_done_o         (wb_b_done),
      .err_valid_o      (wb_err_valid),
      .err_ready_i      (wb_err_ready),
      .err_o            (wb_err),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_awcache_o  (m_axi_awcache_o),
      .m_axi_awprot_o   (m_axi_awprot_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o)
  );

  sph_mem_modify u_modify (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_tracker_i     (alloc_tracker_i),
      .alloc_op_i          (alloc_op_i),
      .alloc_args_i        (alloc_args_i),
      .copy_rd_valid_i     (copy_rd_valid),
      .copy_rd_ready_o     (copy_rd_ready),
      .copy_rd_slot_i      (copy_rd_slot),
      .copy_rd_modify_i    (copy_rd_modify),
      .copy_rd_txn_i       (copy_rd_txn),
      .copy_rd_strobe_i    (copy_rd_strobe),
      .copy_data_valid_o   (copy_data_valid),
      .copy_data_beat_o    (copy_data_beat),
      .copy_data_o         (copy_data),
      .copy_strobe_o       (copy_strobe),
      .dbuf_rd_valid_o     (dbuf_rd_valid_o),
      .dbuf_rd_ready_i     (dbuf_rd_ready_i),
      .dbuf_rd_slot_o      (dbuf_rd_slot_o),
      .dbuf_rd_data_valid_i(dbuf_rd_data_valid_i),
      .dbuf_rd_data_beat_i (dbuf_rd_data_beat_i),
      .dbuf_rd_data_i      (dbuf_rd_data_i),
      .io_line_txn_o       (io_line_txn_o),
      .io_line_i           (io_line_i)
  );

  // Error events, taking turns when both wait
  assign rd_err_ready = !(wb_err_valid && wb_err_first_q);
  assign wb_err_ready = !(rd_err_valid && !wb_err_first_q);
  assign err_valid_o = rd_err_valid || wb_err_valid;
  assign err_o = (rd_err_valid && rd_err_ready) ? rd_err : wb_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_err_first_q <= 1'b0;
    end else if (rd_err_valid && wb_err_valid) begin
      wb_err_first_q <= !wb_err_first_q;
    end
  end

  `SPH_ASSERT_KNOWN(err_valid_known_a, err_valid_o, clk_i, rst_ni)
  `SPH_ASSERT(one_err_taken_a, err_valid_o |-> $onehot({rd_err_valid && rd_err_ready,
                                                        wb_err_valid && wb_err_ready}), clk_i,
              rst_ni)

endmodule
