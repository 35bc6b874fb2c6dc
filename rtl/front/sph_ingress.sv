// Front end of the home slice. It buffers the three inbound links and returns
// their credits, feeds requests through lane R and evictions through lane E,
// parks requests that find no tracker, and passes responses on to the engine.
// Snoop data goes to the data slot of a tracker, or to the write-back entry of
// a back-invalidation slot, that owes the agent's answer. Retry, resend and
// drop-ack flits leave through one control stream.
module sph_ingress
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    localparam int unsigned PARK_COUNT_W = $clog2(PARK_ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    input logic spec_enable_i,

    // Request link
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_credit_o,

    // Response link in
    input  logic         rsp_in_valid_i,
    input  rsp_in_flit_t rsp_in_flit_i,
    output logic         rsp_in_credit_o,

    // Data link in
    input  logic         dat_in_valid_i,
    input  dat_in_flit_t dat_in_flit_i,
    output logic         dat_in_credit_o,

    // Protocol engine
    input  logic         [NUM_TRACKERS-1:0] trk_free_i,
    input  agent_vec_t   [NUM_TRACKERS-1:0] trk_data_owed_i,
    input  line_addr_t   [NUM_TRACKERS-1:0] trk_line_i,
    output logic                            alloc_valid_o,
    output tracker_t                        alloc_tracker_o,
    output trk_req_t                        alloc_req_o,
    output atomic_args_t                    alloc_args_o,
    output logic                            alloc_active_o,
    output logic                            spec_issued_valid_o,
    output tracker_t                        spec_issued_tracker_o,
    output logic                            absorb_valid_o,
    output absorb_t                         absorb_o,
    output logic                            rsp_in_valid_o,
    output rsp_in_flit_t                    rsp_in_o,
    output logic         [NUM_TRACKERS-1:0] rsp_in_trackers_o,
    output logic                            snoop_data_valid_o,
    output snoop_data_t                     snoop_data_o,
    output logic         [NUM_TRACKERS-1:0] snoop_data_trackers_o,
    // Line of the packet's back-invalidation slot when the packet started
    output line_addr_t                      snoop_slot_line_o,

    // Line of each done-ack entry, zero while the entry is free
    input line_addr_t [NUM_DONE_ACKS-1:0] done_ack_line_i,

    // Snoop filter
    input  logic       lane_ready_i,
    output logic       lane_lk_valid_o,
    output sf_lookup_t lane_lk_o,
    output logic       lane_rmw_valid_o,
    output sf_rmw_t    lane_rmw_o,

    // Memory master
    output logic       spec_valid_o,
    output mem_rd_t    spec_o,
    input  logic       spec_ready_i,
    input  logic       wb_free_valid_i,
    input  wb_t        wb_free_entry_i,
    output logic       wb_alloc_valid_o,
    output line_addr_t wb_alloc_line_o,
    output logic       wb_data_valid_o,
    output wb_t        wb_data_entry_o,
    output logic       wb_data_beat_o,
    output data_t      wb_data_o,

    // Back-invalidation slots: reserved write-back entries, agents whose
    // snoop data each slot takes, and active lines
    input wb_t        [NUM_BI_SLOTS-1:0] slot_wb_entry_i,
    input agent_vec_t [NUM_BI_SLOTS-1:0] slot_data_owed_i,
    input line_addr_t [NUM_BI_SLOTS-1:0] slot_line_i,

    // Data buffer link write port
    output logic     link_wr_valid_o,
    output tracker_t link_wr_slot_o,
    output logic     link_wr_beat_o,
    output data_t    link_wr_data_o,

    // Hazard unit
    output logic       hz_r_search_valid_o,
    output line_addr_t hz_r_search_line_o,
    input  logic       hz_r_busy_i,
    output logic       hz_r_insert_valid_o,
    output hid_t       hz_r_insert_hid_o,
    input  logic       r_stall_i,
    output logic       hz_e_search_valid_o,
    output line_addr_t hz_e_search_line_o,
    input  logic       hz_e_busy_i,
    input  hid_t       hz_e_hid_i,
    input  logic       wake_valid_i,
    input  hid_t       wake_hid_i,

    // I/O bridge
    input  logic     io_valid_i,
    output logic     io_ready_o,
    input  trk_req_t io_i,

    // Control stream to the response router
    output logic          ctl_valid_o,
    input  logic          ctl_ready_i,
    output rsp_out_flit_t ctl_o,

    // One pulse per drop or flush received
    output logic evict_event_o,

    output logic       err_valid_o,
    output err_event_t err_o,

    // Park entries holding a request, and entries kept for owed grants
    output logic [PARK_COUNT_W-1:0] park_used_o,
    output logic [PARK_COUNT_W-1:0] park_kept_o
);

  `include "sph_assert.svh"

  localparam int unsigned REQ_COUNT_W = $clog2(REQ_LINK_DEPTH + 1);
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_LINK_DEPTH + 1);
  localparam int unsigned DAT_COUNT_W = $clog2(DAT_LINK_DEPTH + 1);
  localparam int unsigned NUM_CTL_SOURCES = 3;
  localparam int unsigned NUM_ERR_SOURCES = 3;

  // Link buffers
  logic req_full, req_empty, req_pop;
  req_flit_t req_head;
  logic [REQ_COUNT_W-1:0] req_count;
  logic rsp_full, rsp_empty;
  logic rsp_valid_q;
  logic [RSP_COUNT_W-1:0] rsp_count;
  logic dat_full, dat_empty, dat_pop;
  dat_in_flit_t dat_head;
  logic [DAT_COUNT_W-1:0] dat_count;
  logic dat_two;

  // Lanes, park and grants
  logic lane_r_pop, lane_e_pop;
  logic new_avail, take_new;
  tracker_t new_tracker;
  logic retry_sent;
  logic park_push, park_pop, park_valid, park_room;
  park_req_t park_push_req, park_head;
  agent_vec_t held;
  logic kept_use_valid;
  agent_t kept_use_agent;

  logic lane_e_dat_pop;
  logic dbuf_busy;
  logic slot_wr_valid;
  tracker_t slot_wr_tracker;
  logic slot_wr_beat;
  data_t slot_wr_data;

  // Lane E's write-back beats
  logic lane_e_wb_valid;
  wb_t lane_e_wb_entry;
  logic lane_e_wb_beat;

  // Snoop data
  logic snp_start;
  logic snp_to_buffer;
  logic snp_to_wb;
  slot_t snp_slot;
  tracker_t snp_tracker;
  line_addr_t [2**HID_W-1:0] home_line;
  logic snp_in_flight;
  logic snp_answer_now;
  logic snp_answer_next;
  logic snp_slot_owed;
  logic snp_slot_stray;
  logic snp_tracker_owed;
  logic snp_tracker_stray;
  logic snp_dirty;
  line_addr_t snp_err_line;
  wb_t snp_wb_entry;
  logic snp_wb_write;
  logic snp_beat1_q;
  logic snp_answer_q;
  logic snp_to_buffer_q;
  logic snp_to_wb_q;
  wb_t snp_wb_entry_q;
  snoop_data_t snp_header_q;
  line_addr_t snp_slot_line_q;
  logic snp_done_q;
  logic stray_beat;
  logic snp_error;
  logic snp_start_error;
  logic snp_start_error_q;
  logic snp_hold;
  logic snp_ready;

  // Control stream
  logic retry_valid, dropack_valid, resend_valid;
  rsp_out_flit_t retry_flit, dropack_flit;
  agent_t resend_agent;
  logic [NUM_CTL_SOURCES-1:0] ctl_request, ctl_grant;
  logic [$clog2(NUM_CTL_SOURCES)-1:0] ctl_index;
  logic ctl_any;
  logic ctl_load;
  rsp_out_flit_t ctl_next;

  // Errors
  logic r_err_valid, e_err_valid;
  err_event_t r_err, e_err;
  logic [NUM_ERR_SOURCES-1:0] err_new_valid;
  logic [NUM_ERR_SOURCES-1:0] err_pending_q;
  logic [NUM_ERR_SOURCES-1:0] err_drain;
  logic r_err_hold;
  err_event_t err_new[NUM_ERR_SOURCES];
  err_event_t err_held_q[NUM_ERR_SOURCES];

  // Request link buffer
  sph_fifo #(
      .WIDTH($bits(req_flit_t)),
      .DEPTH(REQ_LINK_DEPTH)
  ) u_req_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (req_valid_i && link_up_i),
      .data_i (req_flit_i),
      .full_o (req_full),
      .pop_i  (req_pop),
      .data_o (req_head),
      .empty_o(req_empty),
      .count_o(req_count)
  );

  sph_ingress_credit #(
      .DEPTH(REQ_LINK_DEPTH)
  ) u_req_credit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_i),
      .slot_freed_i(req_pop),
      .credit_o    (req_credit_o)
  );

  assign req_pop = lane_r_pop || lane_e_pop;

  // Response link buffer, drained one flit a cycle
  sph_fifo #(
      .WIDTH($bits(rsp_in_flit_t)),
      .DEPTH(RSP_LINK_DEPTH)
  ) u_rsp_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_in_valid_i && link_up_i),
      .data_i (rsp_in_flit_i),
      .full_o (rsp_full),
      .pop_i  (!rsp_empty),
      .data_o (rsp_in_o),
      .empty_o(rsp_empty),
      .count_o(rsp_count)
  );

  // A flit leaves in the cycle after it arrives, so the buffer holds one flit
  // at most. The answer's valid and the trackers it names are registered from
  // the link beside it, so the trackers' steering starts at flops.
  function automatic logic [NUM_TRACKERS-1:0] tracker_bits(hid_t hid);
    logic [NUM_TRACKERS-1:0] bits;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      bits[t] = (hid == hid_t'(t));
    end
    return bits;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_in_trackers_o <= '0;
    end else begin
      rsp_valid_q <= rsp_in_valid_i && link_up_i;
      rsp_in_trackers_o <= (rsp_in_valid_i && link_up_i) ? tracker_bits(rsp_in_flit_i.hid) : '0;
    end
  end

  sph_ingress_credit #(
      .DEPTH(RSP_LINK_DEPTH)
  ) u_rsp_credit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_i),
      .slot_freed_i(!rsp_empty),
      .credit_o    (rsp_in_credit_o)
  );

  assign rsp_in_valid_o = rsp_valid_q;

  // Data link buffer
  sph_fifo #(
      .WIDTH($bits(dat_in_flit_t)),
      .DEPTH(DAT_LINK_DEPTH)
  ) u_dat_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dat_in_valid_i && link_up_i),
      .data_i (dat_in_flit_i),
      .full_o (dat_full),
      .pop_i  (dat_pop),
      .data_o (dat_head),
      .empty_o(dat_empty),
      .count_o(dat_count)
  );

  sph_ingress_credit #(
      .DEPTH(DAT_LINK_DEPTH)
  ) u_dat_credit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_i),
      .slot_freed_i(dat_pop),
      .credit_o    (dat_in_credit_o)
  );

  // A packet is only started once both of its beats are queued
  assign dat_two = dat_count >= DAT_COUNT_W'(2);

  // Request lane
  sph_ingress_lane_r u_lane_r (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .spec_enable_i        (spec_enable_i),
      .lane_ready_i         (lane_ready_i),
      .stall_i              (r_stall_i),
      .head_valid_i         (!req_empty && req_head.op != REQ_DROP),
      .head_i               (req_head),
      .head_pop_o           (lane_r_pop),
      .err_hold_i           (r_err_hold),
      .io_valid_i           (io_valid_i),
      .io_ready_o           (io_ready_o),
      .io_i                 (io_i),
      .wake_valid_i         (wake_valid_i),
      .wake_hid_i           (wake_hid_i),
      .new_avail_i          (new_avail),
      .new_tracker_i        (new_tracker),
      .take_new_o           (take_new),
      .park_push_o          (park_push),
      .park_push_req_o      (park_push_req),
      .park_valid_i         (park_valid),
      .park_head_i          (park_head),
      .park_pop_o           (park_pop),
      .park_room_i          (park_room),
      .held_i               (held),
      .kept_use_valid_o     (kept_use_valid),
      .kept_use_agent_o     (kept_use_agent),
      .hz_search_valid_o    (hz_r_search_valid_o),
      .hz_search_line_o     (hz_r_search_line_o),
      .hz_busy_i            (hz_r_busy_i),
      .hz_insert_valid_o    (hz_r_insert_valid_o),
      .hz_insert_hid_o      (hz_r_insert_hid_o),
      .alloc_valid_o        (alloc_valid_o),
      .alloc_tracker_o      (alloc_tracker_o),
      .alloc_req_o          (alloc_req_o),
      .alloc_args_o         (alloc_args_o),
      .alloc_active_o       (alloc_active_o),
      .spec_issued_valid_o  (spec_issued_valid_o),
      .spec_issued_tracker_o(spec_issued_tracker_o),
      .lane_lk_valid_o      (lane_lk_valid_o),
      .lane_lk_o            (lane_lk_o),
      .spec_valid_o         (spec_valid_o),
      .spec_o               (spec_o),
      .spec_ready_i         (spec_ready_i),
      .retry_valid_o        (retry_valid),
      .retry_o              (retry_flit),
      .retry_pop_i          (retry_sent),
      .err_valid_o          (r_err_valid),
      .err_o                (r_err)
  );

  sph_ingress_park u_park (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (park_push),
      .push_req_i  (park_push_req),
      .pop_i       (park_pop),
      .head_valid_o(park_valid),
      .head_o      (park_head),
      .used_o      (park_used_o)
  );

  sph_ingress_grant u_grant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .trk_free_i      (trk_free_i),
      .new_avail_o     (new_avail),
      .new_tracker_o   (new_tracker),
      .take_new_i      (take_new),
      .park_used_i     (park_used_o),
      .park_kept_o     (park_kept_o),
      .park_room_o     (park_room),
      .refuse_valid_i  (retry_sent),
      .refuse_agent_i  (retry_flit.dst),
      .held_o          (held),
      .kept_use_valid_i(kept_use_valid),
      .kept_use_agent_i(kept_use_agent),
      .resend_valid_o  (resend_valid),
      .resend_agent_o  (resend_agent),
      .resend_pop_i    (ctl_load && ctl_grant[2])
  );

  // Eviction lane
  sph_ingress_lane_e u_lane_e (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lane_ready_i     (lane_ready_i),
      .drop_valid_i     (!req_empty && req_head.op == REQ_DROP),
      .drop_i           (req_head),
      .drop_pop_o       (lane_e_pop),
      .flush_valid_i    (!dat_empty && dat_head.op == DIN_FLUSH && !dat_head.beat && dat_two),
      .dat_head_i       (dat_head),
      .dat_pop_o        (lane_e_dat_pop),
      .dbuf_busy_o      (dbuf_busy),
      .wb_free_valid_i  (wb_free_valid_i),
      .wb_free_entry_i  (wb_free_entry_i),
      .wb_alloc_valid_o (wb_alloc_valid_o),
      .wb_alloc_line_o  (wb_alloc_line_o),
      .wb_data_valid_o  (lane_e_wb_valid),
      .wb_data_entry_o  (lane_e_wb_entry),
      .wb_data_beat_o   (lane_e_wb_beat),
      .wb_data_o        (wb_data_o),
      .hz_search_valid_o(hz_e_search_valid_o),
      .hz_search_line_o (hz_e_search_line_o),
      .hz_busy_i        (hz_e_busy_i),
      .hz_hid_i         (hz_e_hid_i),
      .absorb_valid_o   (absorb_valid_o),
      .absorb_o         (absorb_o),
      .lane_rmw_valid_o (lane_rmw_valid_o),
      .lane_rmw_o       (lane_rmw_o),
      .slot_wr_valid_o  (slot_wr_valid),
      .slot_wr_tracker_o(slot_wr_tracker),
      .slot_wr_beat_o   (slot_wr_beat),
      .slot_wr_data_o   (slot_wr_data),
      .dropack_valid_o  (dropack_valid),
      .dropack_o        (dropack_flit),
      .dropack_pop_i    (ctl_load && ctl_grant[1]),
      .err_valid_o      (e_err_valid),
      .err_o            (e_err)
  );

  // Snoop data goes to the data slot of its tracker, or to its
  // back-invalidation slot, which writes M or O data to its write-back entry.
  // Any other home id is an error, and so is a tracker or slot that does not
  // owe the agent's data. Link data wins over memory data in a tracker's slot,
  // and a free slot's entry number may belong to another write-back by now,
  // so such a packet must not be written. A packet logs at most one error, and
  // none starts while the last one waits for the error output, so no record is
  // overwritten.
  assign snp_hold = err_pending_q[2];
  assign snp_ready = dat_two && !snp_hold;
  assign snp_start = !dat_empty && dat_head.op == DIN_SNOOP_DATA && !dat_head.beat && snp_ready &&
      !snp_beat1_q && !lane_e_dat_pop && !dbuf_busy;
  assign stray_beat = !dat_empty && dat_head.beat && !snp_beat1_q && !lane_e_dat_pop && !snp_hold;
  assign dat_pop = lane_e_dat_pop || snp_start || snp_beat1_q || stray_beat;

  // The owner's vector shows a passed answer only from the fourth cycle after
  // its start, so a second packet of the same agent in that time is a repeat.
  // The last packet passed on is the only one that can be in those stages.
  assign snp_slot = slot_t'(dat_head.hid - hid_t'(SLOT_HID_BASE));
  assign snp_tracker = tracker_t'(dat_head.hid);
  assign snp_in_flight = (snp_done_q || snoop_data_valid_o) && snp_header_q.hid == dat_head.hid &&
      snp_header_q.agent == dat_head.src;

  // A tracker counts the agent's snoop-ack or forward-done in the cycle it
  // leaves the response buffer, and its vector shows it a cycle later. The
  // packet only reaches the tracker three cycles after its start, when its
  // beats are already in the data slot, so we drop it if that answer leaves
  // now or arrives now and leaves next cycle. The port compare goes only
  // into flops. Slots keep such a packet, because a slot treats its entry as
  // written by any M or O packet of a recall or recover target and sends it
  // to memory once.
  assign snp_answer_now = rsp_in_valid_o && rsp_in_o.op inside {RIN_SNOOP_ACK, RIN_FWD_DONE} &&
      rsp_in_o.hid == dat_head.hid && rsp_in_o.src == dat_head.src;
  assign snp_answer_next = rsp_in_valid_i && link_up_i &&
      rsp_in_flit_i.op inside {RIN_SNOOP_ACK, RIN_FWD_DONE} &&
      rsp_in_flit_i.hid == dat_head.hid && rsp_in_flit_i.src == dat_head.src;

  assign snp_slot_owed = slot_data_owed_i[snp_slot][dat_head.src] && !snp_in_flight;
  assign snp_slot_stray = hid_is_slot(dat_head.hid) && !snp_slot_owed;
  assign snp_tracker_owed = trk_data_owed_i[snp_tracker][dat_head.src] && !snp_in_flight &&
      !snp_answer_now && !snp_answer_next;
  assign snp_tracker_stray = hid_is_tracker(dat_head.hid) && !snp_tracker_owed;

  assign snp_start_error = snp_start && (dat_head.hid >= hid_t'(DONE_ACK_HID_BASE) ||
                                         snp_slot_stray || snp_tracker_stray);
  assign snp_error = snp_start_error ||
      (snp_beat1_q && !snp_start_error_q && (dat_head.op != DIN_SNOOP_DATA || !dat_head.beat)) ||
      stray_beat;

  assign snp_to_buffer = hid_is_tracker(dat_head.hid) && snp_tracker_owed;
  assign snp_dirty = dat_head.state inside {ST_M, ST_O};
  assign snp_to_wb = hid_is_slot(dat_head.hid) && snp_slot_owed && snp_dirty;
  assign snp_wb_entry = slot_wb_entry_i[snp_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_beat1_q <= 1'b0;
      snp_start_error_q <= 1'b0;
      snp_done_q <= 1'b0;
      snoop_data_valid_o <= 1'b0;
      snoop_data_trackers_o <= '0;
      link_wr_valid_o <= 1'b0;
    end else begin
      snp_beat1_q <= snp_start;
      snp_start_error_q <= snp_start_error;
      snp_done_q <= snp_beat1_q && snp_answer_q;
      snoop_data_valid_o <= snp_done_q;
      snoop_data_trackers_o <= snp_done_q ? tracker_bits(snp_header_q.hid) : '0;
      link_wr_valid_o <= slot_wr_valid || (snp_start && snp_to_buffer) ||
          (snp_beat1_q && snp_to_buffer_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_start) begin
      snp_header_q <= '{hid: dat_head.hid, agent: dat_head.src, state: dat_head.state};
      snp_answer_q    <= dat_head.hid < hid_t'(DONE_ACK_HID_BASE) && !snp_slot_stray &&
          !snp_tracker_stray;
      snp_to_buffer_q <= snp_to_buffer;
      snp_to_wb_q <= snp_to_wb;
      snp_wb_entry_q <= snp_wb_entry;
    end
    snoop_data_o <= snp_header_q;
    snoop_slot_line_o <= snp_slot_line_q;
    if (slot_wr_valid) begin
      link_wr_slot_o <= slot_wr_tracker;
      link_wr_beat_o <= slot_wr_beat;
      link_wr_data_o <= slot_wr_data;
    end else begin
      link_wr_slot_o <= tracker_t'(snp_start ? dat_head.hid : snp_header_q.hid);
      link_wr_beat_o <= snp_beat1_q;
      link_wr_data_o <= dat_head.data;
    end
  end

  // A slot can end, and be taken again, before the packet reaches it, so its
  // line goes along with the packet for the engine's record. It is loaded in
  // every cycle that can start a packet, which keeps the start off its enable.
  always_ff @(posedge clk_i) begin
    if (!snp_beat1_q) begin
      snp_slot_line_q <= slot_line_i[snp_slot];
    end
  end

  // Write-back beats. Lane E and slot snoop data both take their beats from the
  // data link head, which serves one packet at a time, so they never collide.
  assign snp_wb_write = (snp_start && snp_to_wb) || (snp_beat1_q && snp_to_wb_q);
  assign wb_data_valid_o = lane_e_wb_valid || snp_wb_write;
  assign wb_data_entry_o = snp_wb_write ? (snp_beat1_q ? snp_wb_entry_q : snp_wb_entry) :
      lane_e_wb_entry;
  assign wb_data_beat_o = snp_wb_write ? snp_beat1_q : lane_e_wb_beat;

  // Control stream
  assign ctl_request = {resend_valid, dropack_valid, retry_valid};
  assign ctl_load = ctl_any && (!ctl_valid_o || ctl_ready_i);

  // A refusal counts towards a resend grant only once its retry has left, so
  // the grant never goes out ahead of the retry it answers
  assign retry_sent = ctl_load && ctl_grant[0];

  sph_rr_arb #(
      .N(NUM_CTL_SOURCES)
  ) u_ctl_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (ctl_request),
      .update_i     (ctl_load),
      .grant_o      (ctl_grant),
      .grant_index_o(ctl_index),
      .grant_valid_o(ctl_any)
  );

  always_comb begin
    unique case (ctl_index)
      2'd0: ctl_next = retry_flit;
      2'd1: ctl_next = dropack_flit;
      default: ctl_next = '{op: ROUT_RESEND, dst: resend_agent, txn: '0, hid: '0, line: '0};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_valid_o <= 1'b0;
    end else if (ctl_load) begin
      ctl_valid_o <= 1'b1;
    end else if (ctl_ready_i) begin
      ctl_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_load) begin
      ctl_o <= ctl_next;
    end
  end

  // Eviction count
  assign evict_event_o = absorb_valid_o || lane_rmw_valid_o;

  // Errors. Each source holds one event until the output takes it, so events
  // that meet in a cycle go out one after the other. Lane E cannot wait and
  // logs at most every other cycle, so it goes first. Snoop data and lane R
  // hold back their next error while one is still held.
  assign err_new_valid = {snp_error, e_err_valid, r_err_valid};
  assign r_err_hold = r_err_valid || err_pending_q[0];
  assign err_new[0] = r_err;
  assign err_new[1] = e_err;

  // A dropped answer gives the line of its home id, which is zero for a free
  // tracker, slot or done-ack entry and for an unused id. A lone or wrong
  // second beat gives its own line.
  for (genvar h = 0; h < 2 ** HID_W; h++) begin : g_home_line
    if (h < SLOT_HID_BASE) begin : g_tracker
      assign home_line[h] = trk_line_i[h];
    end else if (h < DONE_ACK_HID_BASE) begin : g_slot
      assign home_line[h] = slot_line_i[h-SLOT_HID_BASE];
    end else if (h < NUM_HOME_IDS) begin : g_done_ack
      assign home_line[h] = done_ack_line_i[h-DONE_ACK_HID_BASE];
    end else begin : g_unused
      assign home_line[h] = '0;
    end
  end

  assign snp_err_line = (dat_head.beat || snp_beat1_q) ? dat_head.line : home_line[dat_head.hid];
  assign err_new[2] = '{
          class_: ERR_PROTOCOL,
          set: line_index(snp_err_line),
          way: '0,
          line: snp_err_line,
          agent: dat_head.src
      };
  always_comb begin
    err_drain = '0;
    if (err_pending_q[1]) begin
      err_drain[1] = 1'b1;
    end else if (err_pending_q[2]) begin
      err_drain[2] = 1'b1;
    end else if (err_pending_q[0]) begin
      err_drain[0] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= '0;
      err_valid_o   <= 1'b0;
    end else begin
      err_pending_q <= (err_pending_q & ~err_drain) | err_new_valid;
      err_valid_o   <= (err_pending_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_ERR_SOURCES; i++) begin
      if (err_new_valid[i]) begin
        err_held_q[i] <= err_new[i];
      end
      if (err_drain[i]) begin
        err_o <= err_held_q[i];
      end
    end
  end

  `SPH_ASSERT(no_req_while_down_a, !(req_valid_i && !link_up_i), clk_i, rst_ni)
  `SPH_ASSERT(no_rsp_while_down_a, !(rsp_in_valid_i && !link_up_i), clk_i, rst_ni)
  `SPH_ASSERT(no_dat_while_down_a, !(dat_in_valid_i && !link_up_i), clk_i, rst_ni)
  `SPH_ASSERT(req_credit_respected_a, !(req_valid_i && req_full), clk_i, rst_ni)
  `SPH_ASSERT(rsp_credit_respected_a, !(rsp_in_valid_i && rsp_full), clk_i, rst_ni)
  `SPH_ASSERT(dat_credit_respected_a, !(dat_in_valid_i && dat_full), clk_i, rst_ni)
  `SPH_ASSERT(buffer_only_trackers_a, link_wr_valid_o |-> (int'(link_wr_slot_o) < NUM_TRACKERS),
              clk_i, rst_ni)
  `SPH_ASSERT(one_wb_writer_a, !(lane_e_wb_valid && snp_wb_write), clk_i, rst_ni)
  `SPH_ASSERT(tracker_data_owed_a,
              (snp_start && snp_to_buffer) |-> trk_data_owed_i[snp_tracker][dat_head.src], clk_i,
              rst_ni)
  `SPH_ASSERT(tracker_data_beats_paired_a,
              (snp_start && snp_to_buffer) |=> (link_wr_valid_o && !link_wr_beat_o), clk_i, rst_ni)
  `SPH_ASSERT(slot_data_beats_paired_a,
              (snp_start && snp_to_wb) |=> (snp_wb_write && wb_data_beat_o), clk_i, rst_ni)
  `SPH_ASSERT(r_stall_honoured_a, r_stall_i |-> !hz_r_search_valid_o, clk_i, rst_ni)
  `SPH_ASSERT(dbuf_port_free_a, !(slot_wr_valid && (snp_start || snp_beat1_q)), clk_i, rst_ni)
  `SPH_ASSERT(one_data_owner_a, !(lane_e_dat_pop && (snp_start || snp_beat1_q)), clk_i, rst_ni)
  `SPH_ASSERT(req_count_range_a, req_count <= REQ_COUNT_W'(REQ_LINK_DEPTH), clk_i, rst_ni)
  `SPH_ASSERT(rsp_never_full_a, rsp_count <= RSP_COUNT_W'(1), clk_i, rst_ni)
  `SPH_ASSERT(rsp_valid_a, rsp_valid_q == !rsp_empty, clk_i, rst_ni)
`ifndef SYNTHESIS
  logic [NUM_TRACKERS-1:0] rsp_bits;
  logic [NUM_TRACKERS-1:0] data_bits;

  assign rsp_bits  = rsp_in_valid_o ? tracker_bits(rsp_in_o.hid) : '0;
  assign data_bits = snoop_data_valid_o ? tracker_bits(snoop_data_o.hid) : '0;

  `SPH_ASSERT(rsp_trackers_a, rsp_in_trackers_o == rsp_bits, clk_i, rst_ni)
  `SPH_ASSERT(snoop_data_trackers_a, snoop_data_trackers_o == data_bits, clk_i, rst_ni)
`endif
  `SPH_ASSERT_STABLE(ctl_stable_a, ctl_valid_o, ctl_ready_i, ctl_o, clk_i, rst_ni)
  `SPH_ASSERT(no_error_overwritten_a, (err_new_valid & err_pending_q & ~err_drain) == '0, clk_i,
              rst_ni)
  // Lane R and the snoop data path hold their erring flit while their event waits
  `SPH_ASSERT(lane_r_error_not_held_a, r_err_valid |-> !err_pending_q[0], clk_i, rst_ni)
  `SPH_ASSERT(snoop_error_not_held_a, snp_error |-> !err_pending_q[2], clk_i, rst_ni)
  // Lane E drains first and logs at most every other cycle, so it never waits
  `SPH_ASSERT(lane_e_error_drained_a, err_pending_q[1] |-> err_drain[1], clk_i, rst_ni)
  `SPH_ASSERT(lane_e_error_spaced_a, e_err_valid |=> !e_err_valid, clk_i, rst_ni)
  `SPH_ASSERT(one_evict_event_a, !(absorb_valid_o && lane_rmw_valid_o), clk_i, rst_ni)

endmodule
