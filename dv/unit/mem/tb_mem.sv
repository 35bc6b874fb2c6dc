// Memory master, data buffer and response router against a reference of memory versions
module tb_mem;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam longint MAX_CYCLES = 600_000;
  localparam int unsigned STALL_LIMIT = 20_000;
  localparam int unsigned POOL_MAX = 16;

  typedef logic [2*DATA_W-1:0] line_data_t;
  typedef logic [AXI_STRB_W*BEATS_PER_LINE-1:0] line_strobe_t;

  typedef struct {
    longint     cycle;
    line_data_t value;
  } version_t;

  typedef enum int {
    T_IDLE,
    T_SPEC,
    T_READ,
    T_CHECK,
    T_COMP,
    T_MW_FILL,
    T_MW_SEND,
    T_MW_WAIT,
    T_STASH
  } tracker_state_e;

  typedef struct {
    tracker_state_e state;
    line_addr_t     line;
    longint         accept;
    bit             accepted;
    bit             ar_seen;
    int             drop_mode;
    bit             dropped;
    int             beats;
    bit             error;
    line_data_t     rdata;
    line_data_t     slot;
    int             links;
    bit             comp_pushed;
    bit             fill_done;
    logic [1:0]     mem_beats_in;
    bit             speculative;
    bit             drop_seen;
    bit             read_out;
    int             drop_pulse;
    line_modify_e   modify;
    atomic_args_t   args;
    bit             alloc_pending;
    line_strobe_t   mw_strobe;
    int             io_txn;
    bit             atomic_old;
    bit             stash;
    line_data_t     stash_data;
    int             stash_entry;
  } tracker_rec_t;

  // A write-back as the reference sees it
  typedef struct {
    line_addr_t   line;
    longint       alloc;
    bit           copy;
    bit           reserved;
    int           entry;
    bit           filled;
    bit           issued;
    line_data_t   data;
    line_strobe_t strobe;
    int           tracker;
    int           done_entry;
  } write_rec_t;

  // A write-back entry held for its stash, from the copy's mw_done until
  // both its B and the end of the stash are in
  typedef struct {
    int         tracker;
    line_data_t data;
    bit         b_done;
    bit         ended;
  } stash_rec_t;

  // A reservation made for a back-invalidation slot, which later gets its
  // data or is cancelled
  typedef struct {
    line_addr_t line;
    bit         cancel;
    line_data_t data;
    longint     due;
    int         entry;
  } reservation_t;

  typedef struct {
    longint due;
    wb_t    entry;
    logic   beat;
    data_t  data;
  } wb_beat_t;

  typedef struct {
    tracker_t slot;
    logic     beat;
    data_t    data;
  } link_beat_t;

  typedef struct {
    tracker_t     tracker;
    home_op_e     op;
    atomic_args_t args;
  } alloc_rec_t;

  // A fill, atomic-old or I/O read the router holds. A fill from memory
  // takes its data from the tracker's read when its packet leaves.
  typedef struct {
    comp_req_t  comp;
    line_data_t data;
    bit         from_memory;
    longint     read_cycle;
    bit         named;
  } fill_exp_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // DUT signals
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
  logic dat_name_send;
  tracker_t dat_name_tracker;
  logic comp_named;
  logic dat_name_valid;
  done_ack_t dat_name;
  logic wb_rsv_valid;
  logic wb_rsv_ready;
  line_addr_t wb_rsv_line;
  wb_t wb_rsv_entry;
  logic wb_cancel_valid;
  wb_t wb_cancel_entry;
  logic [NUM_TRACKERS-1:0] slot_wait;
  logic rd_last_valid;
  tracker_t rd_last_tracker;
  logic fill_done_valid;
  tracker_t fill_done_tracker;
  logic err_valid;
  err_event_t err;
  logic alloc_valid;
  tracker_t alloc_tracker;
  home_op_e alloc_op;
  atomic_args_t alloc_args;
  logic [IO_TXN_W-1:0] io_line_txn;
  io_line_t io_line;
  logic io_rd_valid;
  logic [IO_TXN_W-1:0] io_rd_txn;
  logic io_rd_beat;
  data_t io_rd_data;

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

  logic link_wr_valid;
  logic [NUM_TRACKERS-1:0] slot_locked;
  tracker_t link_wr_slot;
  logic link_wr_beat;
  data_t link_wr_data;
  logic fill_rd_valid;
  logic fill_rd_ready;
  tracker_t fill_rd_slot;
  logic fill_data_valid;
  logic fill_data_beat;
  data_t fill_data;

  logic link_up;
  logic ctl_valid;
  logic ctl_ready;
  rsp_out_flit_t ctl;
  logic comp_valid;
  logic comp_ready;
  comp_req_t comp;
  logic rsp_out_valid;
  rsp_out_flit_t rsp_out_flit;
  logic rsp_out_credit;
  logic dat_out_valid;
  dat_out_flit_t dat_out_flit;
  logic dat_out_credit;

  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  sph_mem_axi u_mem (
      .clk_i               (clk),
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
      .alloc_valid_i       (alloc_valid),
      .alloc_tracker_i     (alloc_tracker),
      .alloc_op_i          (alloc_op),
      .alloc_args_i        (alloc_args),
      .io_line_txn_o       (io_line_txn),
      .io_line_i           (io_line),
      .wb_rsv_valid_i      (wb_rsv_valid),
      .wb_rsv_ready_o      (wb_rsv_ready),
      .wb_rsv_line_i       (wb_rsv_line),
      .wb_rsv_entry_o      (wb_rsv_entry),
      .wb_cancel_valid_i   (wb_cancel_valid),
      .wb_cancel_entry_i   (wb_cancel_entry),
      .err_valid_o         (err_valid),
      .err_o               (err),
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
      .m_axi_awid_o        (awid),
      .m_axi_awaddr_o      (awaddr),
      .m_axi_awlen_o       (awlen),
      .m_axi_awsize_o      (awsize),
      .m_axi_awburst_o     (awburst),
      .m_axi_awcache_o     (awcache),
      .m_axi_awprot_o      (awprot),
      .m_axi_awvalid_o     (awvalid),
      .m_axi_awready_i     (awready),
      .m_axi_wdata_o       (wdata),
      .m_axi_wstrb_o       (wstrb),
      .m_axi_wlast_o       (wlast),
      .m_axi_wvalid_o      (wvalid),
      .m_axi_wready_i      (wready),
      .m_axi_bid_i         (bid),
      .m_axi_bresp_i       (bresp),
      .m_axi_bvalid_i      (bvalid),
      .m_axi_bready_o      (bready),
      .m_axi_arid_o        (arid),
      .m_axi_araddr_o      (araddr),
      .m_axi_arlen_o       (arlen),
      .m_axi_arsize_o      (arsize),
      .m_axi_arburst_o     (arburst),
      .m_axi_arcache_o     (arcache),
      .m_axi_arprot_o      (arprot),
      .m_axi_arvalid_o     (arvalid),
      .m_axi_arready_i     (arready),
      .m_axi_rid_i         (rid),
      .m_axi_rdata_i       (rdata),
      .m_axi_rresp_i       (rresp),
      .m_axi_rlast_i       (rlast),
      .m_axi_rvalid_i      (rvalid),
      .m_axi_rready_o      (rready)
  );

  sph_data_buf u_buf (
      .clk_i            (clk),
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

  sph_rsp_router u_router (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .link_up_i          (link_up),
      .ctl_valid_i        (ctl_valid),
      .ctl_ready_o        (ctl_ready),
      .ctl_i              (ctl),
      .comp_valid_i       (comp_valid),
      .comp_ready_o       (comp_ready),
      .comp_i             (comp),
      .comp_named_i       (comp_named),
      .comp_trackers_i    (NUM_TRACKERS'(1) << comp.tracker),
      .dat_name_valid_i   (dat_name_valid),
      .dat_name_i         (dat_name),
      .dat_name_send_o    (dat_name_send),
      .dat_name_tracker_o (dat_name_tracker),
      .rsp_name_valid_i   (1'b0),
      .rsp_name_i         ('0),
      .rsp_name_send_o    (),
      .rsp_name_tracker_o (),
      .slot_wait_i        (slot_wait),
      .rd_last_valid_i    (rd_last_valid),
      .rd_last_tracker_i  (rd_last_tracker),
      .fill_done_valid_o  (fill_done_valid),
      .fill_done_tracker_o(fill_done_tracker),
      .slot_locked_o      (slot_locked),
      .wb_rd_valid_o      (wb_rd_valid),
      .wb_rd_ready_i      (wb_rd_ready),
      .wb_rd_entry_o      (wb_rd_entry),
      .wb_rd_data_valid_i (wb_rd_data_valid),
      .wb_rd_data_beat_i  (wb_rd_data_beat),
      .wb_rd_data_i       (wb_rd_data),
      .fill_rd_valid_o    (fill_rd_valid),
      .fill_rd_ready_i    (fill_rd_ready),
      .fill_rd_slot_o     (fill_rd_slot),
      .fill_data_valid_i  (fill_data_valid),
      .fill_data_beat_i   (fill_data_beat),
      .fill_data_i        (fill_data),
      .rsp_out_valid_o    (rsp_out_valid),
      .rsp_out_flit_o     (rsp_out_flit),
      .rsp_out_credit_i   (rsp_out_credit),
      .dat_out_valid_o    (dat_out_valid),
      .dat_out_flit_o     (dat_out_flit),
      .dat_out_credit_i   (dat_out_credit),
      .io_rd_valid_o      (io_rd_valid),
      .io_rd_txn_o        (io_rd_txn),
      .io_rd_beat_o       (io_rd_beat),
      .io_rd_data_o       (io_rd_data)
  );

  tb_mem_slave u_slave (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // Reference state

  tracker_rec_t trackers[NUM_TRACKERS];
  version_t versions[line_addr_t][$];
  write_rec_t writes[$];
  int aw_order[$];
  int w_beat;

  line_addr_t pool[POOL_MAX];
  int pool_size;

  mem_rd_t rd_q[$];
  tracker_t spec_q[$];
  line_addr_t flush_line_q[$];
  line_data_t flush_data_q[$];
  wb_beat_t wb_beat_q[$];
  link_beat_t link_q[$];
  mem_wr_t mw_q[$];
  comp_req_t comp_q[$];
  rsp_out_flit_t ctl_q[$];

  // Fills waiting in the router by ack_hid, which the testbench keeps unique
  fill_exp_t fills[int];
  int fill_hid_of[int];

  // The I/O bridge: written bytes by transaction, and I/O reads by transaction
  io_line_t io_lines[IO_TXNS];
  bit io_busy[IO_TXNS];

  assign io_line = io_lines[io_line_txn];

  fill_exp_t io_reads[int];
  int io_of[int];
  int io_txn_now;
  int io_beat_seen;
  alloc_rec_t alloc_q[$];
  int dat_hid;
  int last_cut_latency;
  comp_req_t upg_exp[$];
  rsp_out_flit_t ctl_exp[$];
  int dat_beat_seen;

  reservation_t rsv_req_q[$];
  reservation_t rsv_open[$];
  int rsv_active;
  int lane_e_grants;
  longint alloc_cycles[$];
  int rsv_grants;
  int fill_dones;
  int cut_fills;
  int reset_cycles;
  bit first_after_reset;
  int quiet_checks;
  longint last_beat_write[NUM_TRACKERS];
  int cancel_now;
  int expect_ar;
  bit ar_waiting;
  bit beat0_with_alloc;
  int r_stalls;
  int latency_checks;
  logic [NUM_TRACKERS-1:0] drop_bits;
  longint dat_first;
  longint dat_last;
  line_addr_t aw_lines[$];

  // Stashes: entries held for them, names sent with the completions, and
  // the router's data-link starts for the credit check
  stash_rec_t stash_held[int];
  bit comp_named_q[$];
  int stash_end_now;
  int dat_starts;
  int stash_fills;
  int stash_declines;
  int stash_asks;
  int stash_refused;
  int name_sends;
  // First stash fill request and first AW since reset
  longint first_ask_cycle;
  bit first_ask_granted;
  longint first_aw_cycle;
  int w_beats;
  longint last_normal_beat;
  longint flit_cycles[$];

  err_event_t err_exp[$];
  err_event_t err_seen[$];

  // Last read beats held at the R queue head while a read event waits
  int held_last_beats;

  always @(posedge clk) begin
    if (rst_n && !u_mem.u_rd.r_empty && u_mem.u_rd.r_done && u_mem.u_rd.err_valid_o &&
        !u_mem.u_rd.err_ready_i) begin
      held_last_beats++;
    end
  end

  // Credits the link partners have handed out and owe
  int rsp_credit_init;
  int dat_credit_init;
  int rsp_credit_given;
  int dat_credit_given;
  int rsp_flits;
  int dat_flits;
  int rsp_owed;
  int dat_owed;
  int credit_delay_max;

  // Traffic knobs
  bit traffic;
  int start_pct;
  int spec_pct;
  int read_pct;
  int drop_pct;
  int flush_pct;
  int ctl_pct;
  int upgraded_pct;
  int partial_pct;
  bit overwrite_after_mw;
  int cut_pct;
  int rsv_pct;
  int rsv_cancel_pct;
  int rsv_max;
  int rsv_delay_min;
  int rsv_delay_max;
  int lane_e_take_pct;
  bit hold_dat_credits;
  bit hold_copies;
  bit hold_wb_beats;
  bit stray_on_copy;
  int atomic_pct;
  int io_write_pct;
  int io_read_pct;
  int io_full_pct;
  int cas_match_pct;
  int stash_pct;
  int stash_decline_pct;
  bit name_offer;
  done_ack_t name_value;
  int dat_credit_extra;
  bit flush_flood;

  int reads_done;
  int fills_checked;
  int io_reads_checked;
  int atomics_done;
  int io_writes_done;
  int spec_drops;
  int mw_done_count;
  int flushes_done;
  longint last_progress;

  // Side-port entry on offer at the last falling edge, and second packets sent
  wb_t side_offer;
  int second_packets;
  int data_cancels;

  function automatic line_data_t random_line_data();
    line_data_t data;
    for (int w = 0; w < 2 * DATA_W / 32; w++) begin
      data[w*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic line_addr_t random_line();
    line_addr_t line;
    line = {$urandom(), $urandom()};
    return line;
  endfunction

  function automatic line_strobe_t random_strobe();
    line_strobe_t strobe;
    if ($urandom_range(99) < partial_pct) begin
      strobe = {$urandom(), $urandom()};
    end else begin
      strobe = '1;
    end
    return strobe;
  endfunction

  function automatic line_data_t merge(line_data_t old, line_data_t data, line_strobe_t strobe);
    line_data_t result;
    result = old;
    for (int b = 0; b < AXI_STRB_W * BEATS_PER_LINE; b++) begin
      if (strobe[b]) result[b*8+:8] = data[b*8+:8];
    end
    return result;
  endfunction

  // Atomic result from the specification: add wraps at the operand size,
  // swap stores the operand, compare-swap stores it only on a match
  function automatic line_data_t atomic_model(line_data_t old, atomic_args_t args);
    line_data_t result;
    int bits;
    int offset;
    logic [63:0] mask;
    logic [63:0] value;
    logic [63:0] operand;
    logic [63:0] updated;
    bits   = args.wide ? 64 : 32;
    offset = int'(args.word) * 32;
    mask   = args.wide ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
    value  = '0;
    for (int i = 0; i < bits; i++) value[i] = old[offset+i];
    operand = args.operand & mask;
    case (args.op)
      ATOMIC_ADD: updated = (value + operand) & mask;
      ATOMIC_SWAP: updated = operand;
      ATOMIC_CAS: updated = (value == (args.compare & mask)) ? operand : value;
      default: updated = value;
    endcase
    result = old;
    for (int i = 0; i < bits; i++) result[offset+i] = updated[i];
    return result;
  endfunction

  function automatic logic [63:0] value_at(line_data_t data, atomic_args_t args);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < (args.wide ? 64 : 32); i++) value[i] = data[int'(args.word)*32+i];
    return value;
  endfunction

  function automatic atomic_args_t random_args(line_data_t slot);
    atomic_args_t args;
    args.op   = atomic_op_e'($urandom_range(2));
    args.wide = $urandom_range(1);
    args.word = 4'($urandom_range(15));
    if (args.wide) args.word[0] = 1'b0;
    args.operand = {$urandom(), $urandom()};
    args.compare = {$urandom(), $urandom()};
    if ($urandom_range(99) < cas_match_pct) begin
      args.compare = value_at(slot, args);
      // The half the narrow compare ignores still holds junk
      if (!args.wide) args.compare[63:32] = $urandom();
    end
    return args;
  endfunction

  function automatic io_line_t random_io_line(bit full);
    io_line_t line;
    line.data[0] = data_t'(random_line_data());
    line.data[1] = data_t'(random_line_data());
    case (full ? 3 : $urandom_range(
        2
    ))
      0: line.strobe = {$urandom(), $urandom()};
      1: line.strobe = line_strobe_t'(32'hff) << (8 * $urandom_range(7));
      2: line.strobe = line_strobe_t'({$urandom(), $urandom()}) << (AXI_STRB_W * $urandom_range(1));
      default: line.strobe = '1;
    endcase
    return line;
  endfunction

  // Bridge transactions: a free one, or -1
  function automatic int take_io_txn();
    int free[$];
    int txn;
    for (int i = 0; i < IO_TXNS; i++) if (!io_busy[i]) free.push_back(i);
    if (free.size() == 0) return -1;
    txn = free[$urandom_range(free.size()-1)];
    io_busy[txn] = 1'b1;
    return txn;
  endfunction

  function automatic void free_io_txn(int txn);
    io_busy[txn] = 1'b0;
  endfunction

  // What a copy puts in the write-back buffer
  function automatic void expected_copy(tracker_t t, mem_wr_t request, output line_data_t data,
                                        output line_strobe_t strobe);
    data   = trackers[t].slot;
    strobe = request.strobe;
    case (request.modify)
      MODIFY_ATOMIC: data = atomic_model(trackers[t].slot, trackers[t].args);
      MODIFY_IO: begin
        io_line_t bytes;
        bytes  = io_lines[int'(request.txn)];
        data   = merge(trackers[t].slot, {bytes.data[1], bytes.data[0]}, bytes.strobe);
        strobe = request.strobe | bytes.strobe;
      end
      default: ;
    endcase
  endfunction

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic void note_version(line_addr_t line, line_data_t value);
    version_t version;
    if (!versions.exists(line)) begin
      version.cycle = -1;
      version.value = u_slave.initial_data(line);
      versions[line].push_back(version);
    end
    version.cycle = cycle;
    version.value = value;
    versions[line].push_back(version);
  endfunction

  function automatic line_data_t last_value(line_addr_t line);
    if (!versions.exists(line)) return u_slave.initial_data(line);
    return versions[line][versions[line].size()-1].value;
  endfunction

  // Index of the newest version a read accepted in this cycle must see
  function automatic int first_visible(line_addr_t line, longint accept);
    int index;
    index = 0;
    if (!versions.exists(line)) return 0;
    for (int v = 0; v < versions[line].size(); v++) begin
      if (versions[line][v].cycle < accept) index = v;
    end
    return index;
  endfunction

  function automatic int version_index(line_addr_t line, line_data_t value);
    if (!versions.exists(line)) return -1;
    for (int v = 0; v < versions[line].size(); v++) begin
      if (versions[line][v].value == value) return v;
    end
    return -1;
  endfunction

  function automatic bit version_ok(line_addr_t line, longint accept, line_data_t value);
    if (!versions.exists(line)) return value == u_slave.initial_data(line);
    for (int v = first_visible(line, accept); v < versions[line].size(); v++) begin
      if (versions[line][v].value == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void reset_reference();
    drop_bits  = '0;
    expect_ar  = -1;
    ar_waiting = 1'b0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      trackers[t] = '{state: T_IDLE, modify: MODIFY_NONE, default: 0};
    end
    versions.delete();
    writes.delete();
    aw_order.delete();
    w_beat = 0;
    rd_q.delete();
    spec_q.delete();
    flush_line_q.delete();
    flush_data_q.delete();
    wb_beat_q.delete();
    link_q.delete();
    mw_q.delete();
    comp_q.delete();
    ctl_q.delete();
    fills.delete();
    fill_hid_of.delete();
    io_reads.delete();
    io_of.delete();
    io_beat_seen = 0;
    io_txn_now   = -1;
    for (int i = 0; i < IO_TXNS; i++) io_busy[i] = 1'b0;
    alloc_q.delete();
    dat_hid = -1;
    cancel_now = -1;
    upg_exp.delete();
    ctl_exp.delete();
    dat_beat_seen = 0;
    rsv_req_q.delete();
    rsv_open.delete();
    rsv_active = 0;
    err_exp.delete();
    err_seen.delete();
    stash_held.delete();
    comp_named_q.delete();
    stash_end_now = -1;
    dat_starts = 0;
    first_ask_cycle = -1;
    first_ask_granted = 1'b0;
    first_aw_cycle = -1;
    rsp_credit_given = 0;
    dat_credit_given = 0;
    rsp_flits = 0;
    dat_flits = 0;
    rsp_owed = 0;
    dat_owed = 0;
    u_slave.clear();
  endfunction

  function automatic err_event_t axi_error(err_class_e class_, line_addr_t line);
    err_event_t event_;
    event_ = '{class_: class_, set: line_index(line), way: '0, line: line, agent: '0};
    return event_;
  endfunction

  // Monitors, on the rising edge

  always @(posedge clk) begin
    if (rst_n) begin
      if (first_after_reset) check_quiet("in the first cycle after reset");
      first_after_reset = 1'b0;
      reset_cycles = 0;
      monitor_latency();
      monitor_inputs();
      monitor_axi();
      monitor_outputs();
    end else begin
      // The first edge of a reset may still see values from before it
      if (reset_cycles > 0) check_quiet("in reset");
      reset_cycles++;
      first_after_reset = 1'b1;
    end
  end

  // In reset and in the first cycle after it, no port offers or accepts a transfer
  function automatic void check_quiet(string when);
    logic [20:0] outputs;
    outputs = {
      io_rd_valid,
      spec_ready,
      rd_ready,
      mw_ready,
      wb_rsv_ready,
      wb_free_valid,
      rd_done_valid,
      mw_done_valid,
      err_valid,
      arvalid,
      awvalid,
      wvalid,
      rready,
      bready,
      comp_ready,
      ctl_ready,
      rsp_out_valid,
      dat_out_valid,
      fill_done_valid,
      fill_rd_valid,
      dbuf_rd_valid
    };
    if (outputs != '0) fail($sformatf("outputs %b high %s", outputs, when));
    quiet_checks++;
  endfunction

  task automatic monitor_inputs();
    // A read counts as dropped when the drop flag meets it while out
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (trackers[t].read_out && rd_drop[t]) trackers[t].drop_seen = 1'b1;
    end

    // A speculative offer lasts one cycle, and a refused one becomes a normal read
    if (spec_valid) begin
      tracker_t t;
      t = spec.tracker;
      if (spec_ready) begin
        trackers[t].accepted = 1'b1;
        trackers[t].speculative = 1'b1;
        trackers[t].accept = cycle;
        trackers[t].mem_beats_in = '0;
        trackers[t].state = T_READ;
      end else begin
        rd_q.push_back(spec);
        trackers[t].state = T_READ;
      end
    end
    if (rd_valid && rd_ready) begin
      trackers[rd.tracker].accepted = 1'b1;
      trackers[rd.tracker].accept = cycle;
      trackers[rd.tracker].mem_beats_in = '0;
      void'(rd_q.pop_front());
    end
    if (spec_valid && spec_ready) trackers[spec.tracker].read_out = 1'b1;
    if (rd_valid && rd_ready) trackers[rd.tracker].read_out = 1'b1;
    if ((spec_valid && spec_ready) || (rd_valid && rd_ready)) begin
      tracker_t t;
      t = (spec_valid && spec_ready) ? spec.tracker : rd.tracker;
      if (trackers[t].drop_mode == 3) start_drop(t);
      if (trackers[t].drop_mode == 4) begin
        trackers[t].dropped = 1'b1;
        drop_bits[t] = 1'b1;
      end
      if (spec_valid && spec_ready && rd_valid && rd_ready && trackers[rd.tracker].drop_mode == 3) begin
        start_drop(rd.tracker);
      end
      if (spec_valid && spec_ready && rd_valid && rd_ready && trackers[rd.tracker].drop_mode == 4) begin
        trackers[rd.tracker].dropped = 1'b1;
        drop_bits[rd.tracker] = 1'b1;
      end
    end

    // Write-back allocation by lane E, flushes before copies in one cycle
    if (wb_alloc_valid) begin
      write_rec_t write;
      line_data_t data;
      longint due;
      data = flush_data_q.pop_front();
      void'(flush_line_q.pop_front());
      lane_e_grants++;
      alloc_cycles.push_back(cycle);
      write = '{
          line: wb_alloc_line,
          alloc: cycle,
          copy: 1'b0,
          reserved: 1'b0,
          entry: int'(wb_free_entry),
          filled: 1'b0,
          issued: 1'b0,
          data: data,
          strobe: '1,
          tracker: -1,
          done_entry: -1
      };
      if (find_entry(int'(wb_free_entry)) >= 0) begin
        fail($sformatf("entry %0d allocated twice", wb_free_entry));
      end
      if (stash_held.exists(int'(wb_free_entry))) begin
        fail($sformatf("entry %0d allocated while held for its stash", wb_free_entry));
      end
      writes.push_back(write);
      note_version(wb_alloc_line, data);
      due = cycle + 1 + $urandom_range(6);
      if (!beat0_with_alloc) begin
        wb_beat_q.push_back('{due: due, entry: wb_free_entry, beat: 1'b0, data: data[DATA_W-1:0]
                            });
      end
      wb_beat_q.push_back('{due: due + $urandom_range(3), entry: wb_free_entry, beat: 1'b1,
                          data: data[2*DATA_W-1:DATA_W]});
    end
    if (mw_valid && mw_ready) begin
      write_rec_t   write;
      tracker_t     t;
      line_data_t   data;
      line_strobe_t strobe;
      t = mw.tracker;
      expected_copy(t, mw, data, strobe);
      if (mw.stash != trackers[t].stash) fail($sformatf("stash flag of the copy of tracker %0d", t));
      if (trackers[t].stash) trackers[t].stash_data = merge(last_value(mw.line), data, strobe);
      write = '{
          line: mw.line,
          alloc: cycle,
          copy: 1'b1,
          reserved: 1'b0,
          entry: -1,
          filled: 1'b0,
          issued: 1'b0,
          data: data,
          strobe: strobe,
          tracker: int'(t),
          done_entry: -1
      };
      writes.push_back(write);
      note_version(mw.line, merge(last_value(mw.line), data, strobe));
      void'(mw_q.pop_front());
      trackers[t].state = T_MW_WAIT;
      if (stray_on_copy) begin
        queue_second_packet(int'(side_offer));
        stray_on_copy = 1'b0;
      end
    end
    // Reservations come after flushes and copies of the same cycle
    if (wb_rsv_valid && wb_rsv_ready) begin
      reservation_t reservation;
      reservation = rsv_req_q.pop_front();
      reservation.entry = int'(wb_rsv_entry);
      reservation.due = cycle + 1 + $urandom_range(rsv_delay_max, rsv_delay_min);
      if (find_entry(reservation.entry) >= 0) begin
        fail($sformatf("entry %0d reserved while in use", wb_rsv_entry));
      end
      if (stash_held.exists(reservation.entry)) begin
        fail($sformatf("entry %0d reserved while held for its stash", wb_rsv_entry));
      end
      if (mw_valid && mw_ready) fail("copy and reservation taken in one cycle");
      writes.push_back('{line: reservation.line, alloc: cycle, copy: 1'b0, reserved: 1'b1,
                       entry: reservation.entry, filled: 1'b0, issued: 1'b0,
                       data: reservation.data, strobe: '1, tracker: -1, done_entry: -1});
      if (!reservation.cancel) note_version(reservation.line, reservation.data);
      rsv_open.push_back(reservation);
      rsv_grants++;
    end
    if (wb_cancel_valid) begin
      int index;
      index = find_entry(int'(wb_cancel_entry));
      if (index < 0 || !writes[index].reserved) begin
        fail($sformatf("cancel of entry %0d that is not a reservation", wb_cancel_entry));
      end else if (writes[index].filled) begin
        // The data is in, so the write goes on and the entry frees at its B
        data_cancels++;
      end else begin
        writes.delete(index);
        rsv_active--;
        last_progress = cycle;
      end
    end
    if (wb_data_valid && !beat0_with_alloc) begin
      void'(wb_beat_q.pop_front());
    end
    // The first beat 1 into a reservation completes it, whichever packet it
    // belongs to
    if (wb_data_valid && wb_data_beat) begin
      int index;
      index = find_entry(int'(wb_data_entry));
      if (index >= 0 && writes[index].reserved) writes[index].filled = 1'b1;
    end
    if (alloc_valid && alloc_op == HOP_ATOMIC) begin
      trackers[alloc_tracker].alloc_pending = 1'b0;
    end
    if (link_wr_valid) begin
      trackers[link_wr_slot].links--;
      void'(link_q.pop_front());
    end
    if (comp_valid && comp_ready) begin
      void'(comp_q.pop_front());
      void'(comp_named_q.pop_front());
    end
    // A decline ends the stash of an entry whose copy is done
    if (stash_end_valid) begin
      int entry;
      entry = int'(stash_end_entry);
      if (!stash_held.exists(entry) || stash_held[entry].ended) begin
        fail($sformatf("stash end for entry %0d that holds no stash", entry));
      end else begin
        stash_held[entry].ended = 1'b1;
        release_stash(entry);
        stash_declines++;
      end
    end
    if (ctl_valid && ctl_ready) begin
      ctl_exp.push_back(ctl);
      void'(ctl_q.pop_front());
    end
  endtask

  function automatic int find_entry(int entry);
    for (int i = 0; i < writes.size(); i++) begin
      if (writes[i].entry == entry) return i;
    end
    return -1;
  endfunction

  function automatic int find_write(line_addr_t line, bit unissued);
    for (int i = 0; i < writes.size(); i++) begin
      if (writes[i].line == line && !(unissued && writes[i].issued)) return i;
    end
    return -1;
  endfunction

  // A held entry frees once its B and its stash end are both in
  function automatic void release_stash(int entry);
    if (stash_held[entry].b_done && stash_held[entry].ended) begin
      stash_held.delete(entry);
      last_progress = cycle;
    end
  endfunction

  // With the AR queue empty a read with no write ahead of it is on AR in
  // the next cycle
  task automatic monitor_latency();
    if (expect_ar >= 0) begin
      if (!arvalid || int'(arid) != expect_ar) begin
        fail($sformatf("read of tracker %0d not on AR one cycle after acceptance", expect_ar));
      end
      expect_ar = -1;
    end
    if (!arvalid && ((spec_valid && spec_ready) || (rd_valid && rd_ready))) begin
      tracker_t t;
      bit waiting;
      t = (spec_valid && spec_ready) ? spec.tracker : rd.tracker;
      waiting = (spec_valid && spec_ready && rd_valid && rd_ready);
      foreach (writes[i]) if (writes[i].line == trackers[t].line) waiting = 1'b1;
      for (int other = 0; other < NUM_TRACKERS; other++) begin
        if (other != int'(t) && trackers[other].accepted && !trackers[other].ar_seen) begin
          waiting = 1'b1;
        end
      end
      if (!waiting) begin
        expect_ar = int'(t);
        latency_checks++;
      end
    end
  endtask

  task automatic monitor_axi();
    // No read starts on AR while a write of its line is open on AXI
    if (arvalid && !ar_waiting) begin
      line_addr_t line;
      line = line_addr_t'(araddr >> LINE_OFFSET_W);
      foreach (writes[i]) begin
        if (writes[i].issued && writes[i].line == line) begin
          fail($sformatf("read of line %h starts while its write is open", line));
        end
      end
    end
    ar_waiting = arvalid && !arready;

    // A read must not pass a write of its line allocated before it
    if (arvalid && arready) begin
      tracker_t   t;
      line_addr_t line;
      t = tracker_t'(arid);
      line = line_addr_t'(araddr >> LINE_OFFSET_W);
      if (32'(arid) >= NUM_TRACKERS || !trackers[t].accepted || trackers[t].ar_seen) begin
        fail($sformatf("AR for tracker %0d without a read", arid));
      end else if (line != trackers[t].line) begin
        fail($sformatf("AR for tracker %0d line %h, expected %h", t, line, trackers[t].line));
      end
      trackers[t].ar_seen = 1'b1;
      for (int i = 0; i < writes.size(); i++) begin
        if (writes[i].line == line && writes[i].alloc < trackers[t].accept) begin
          fail($sformatf(
               "AR of tracker %0d passes the write of line %h allocated at %0d",
               t,
               line,
               writes[i].alloc
               ));
        end
      end
    end

    if (rvalid && !rready) r_stalls++;
    if (rvalid && rready) begin
      tracker_t t;
      t = tracker_t'(rid);
      if (32'(rid) >= NUM_TRACKERS || !trackers[t].ar_seen || trackers[t].beats > 1) begin
        fail($sformatf("R beat for tracker %0d without AR", rid));
      end else begin
        trackers[t].rdata[trackers[t].beats*DATA_W+:DATA_W] = rdata;
        if (rresp[1]) trackers[t].error = 1'b1;
        if (rlast != (trackers[t].beats == 1))
          fail($sformatf("RLAST on beat %0d", trackers[t].beats));
        trackers[t].beats++;
      end
    end

    // Drop between the two beats reaching the slot
    if (dbuf_wr_valid && dbuf_wr_ready && !dbuf_wr_drop && !dbuf_wr_beat &&
        trackers[dbuf_wr_slot].drop_mode == 2) begin
      start_drop(dbuf_wr_slot);
    end

    // A fill reads its slot only once no memory data is due there
    if (fill_rd_valid && fill_rd_ready) begin
      tracker_t t;
      bit writing_last;
      t = fill_rd_slot;
      writing_last = dbuf_wr_valid && dbuf_wr_ready && !dbuf_wr_drop && dbuf_wr_beat &&
          dbuf_wr_slot == t;
      if (io_of.exists(int'(t))) begin
        int txn;
        txn = io_of[int'(t)];
        if (io_reads[txn].read_cycle >= 0) fail($sformatf("I/O read of tracker %0d read twice", t));
        io_reads[txn].read_cycle = cycle;
        if (io_reads[txn].from_memory && !(trackers[t].mem_beats_in[0] &&
                                           (trackers[t].mem_beats_in[1] || writing_last))) begin
          fail($sformatf(
               "I/O read of tracker %0d read with memory beats %b in its slot",
               t,
               trackers[t].mem_beats_in
               ));
        end
      end else if (!fill_hid_of.exists(int'(t))) begin
        fail($sformatf("slot of tracker %0d read with no fill waiting", t));
      end else begin
        int hid;
        hid = fill_hid_of[int'(t)];
        dat_starts++;
        if (fills[hid].comp.from_wb) fail($sformatf("stash fill of tracker %0d read its slot", t));
        if (fills[hid].read_cycle >= 0) fail($sformatf("fill of tracker %0d read twice", t));
        fills[hid].read_cycle = cycle;
        // Beat 0 must be in already, and beat 1 may land in this cycle
        // because its row is read in the next
        if (fills[hid].from_memory && !(trackers[t].mem_beats_in[0] &&
                                        (trackers[t].mem_beats_in[1] || writing_last))) begin
          fail($sformatf(
               "fill of tracker %0d read with memory beats %b in its slot",
               t,
               trackers[t].mem_beats_in
               ));
        end
      end
    end

    // A read is out from the edge after its acceptance to its last beat
    if (dbuf_wr_valid && dbuf_wr_beat && (dbuf_wr_ready || dbuf_wr_drop)) begin
      trackers[dbuf_wr_slot].read_out = 1'b0;
    end

    // Memory beats landing in a slot
    if (dbuf_wr_valid && dbuf_wr_ready && !dbuf_wr_drop) begin
      trackers[dbuf_wr_slot].mem_beats_in[dbuf_wr_beat] = 1'b1;
      if (dbuf_wr_beat) last_beat_write[dbuf_wr_slot] = cycle;
    end


    // Stash fills read held entries whose copy is done, and start with two
    // credits in hand. The read of beat 1 ends the stash.
    if (wb_rd_valid) stash_asks++;
    if (wb_rd_valid && !wb_rd_ready) stash_refused++;
    if (wb_rd_valid && first_ask_cycle < 0) begin
      first_ask_cycle   = cycle;
      first_ask_granted = wb_rd_ready;
    end
    if (awvalid && first_aw_cycle < 0) first_aw_cycle = cycle;
    if (wb_rd_valid && wb_rd_ready) begin
      int entry;
      int usable;
      entry  = int'(wb_rd_entry);
      usable = dat_credit_given - int'(dat_out_credit) - 2 * dat_starts;
      if (usable < 2) begin
        fail($sformatf("stash fill started with %0d credits (given %0d, starts %0d, flits %0d, router %0d)", usable, dat_credit_given, dat_starts, dat_flits, u_router.dat_credit_q));
      end
      dat_starts++;
      if (!stash_held.exists(entry) || stash_held[entry].ended) begin
        fail($sformatf("stash fill read of entry %0d that holds no stash", entry));
      end else begin
        tracker_t t;
        t = tracker_t'(stash_held[entry].tracker);
        if (!fill_hid_of.exists(int'(t))) begin
          fail($sformatf("stash fill read of entry %0d with no fill waiting", entry));
        end else begin
          int hid;
          hid = fill_hid_of[int'(t)];
          if (!fills[hid].comp.from_wb || int'(fills[hid].comp.wb_entry) != entry) begin
            fail($sformatf("entry %0d read for the fill of tracker %0d", entry, t));
          end
          if (fills[hid].read_cycle >= 0) fail($sformatf("stash fill of tracker %0d read twice", t));
          fills[hid].read_cycle = cycle;
          if (dat_name_send != !fills[hid].named || (dat_name_send && dat_name_tracker != t)) begin
            fail($sformatf("done-ack name of the stash fill of tracker %0d", t));
          end
        end
        stash_held[entry].ended = 1'b1;
        release_stash(entry);
        stash_fills++;
      end
    end
    if (dat_name_send) begin
      name_sends++;
      if (!(wb_rd_valid && wb_rd_ready)) fail("done-ack name taken with no unnamed packet starting");
    end

    // At most WB_AXI_WRITES writes between AW and B
    begin
      int open_writes;
      open_writes = 0;
      foreach (writes[i]) if (writes[i].issued) open_writes++;
      if (open_writes > int'(WB_AXI_WRITES)) begin
        fail($sformatf("%0d writes open on AXI", open_writes));
      end
    end

    // Writes of one line go out one at a time, in allocation order
    if (awvalid && awready) begin
      line_addr_t line;
      int index;
      line  = line_addr_t'(awaddr >> LINE_OFFSET_W);
      index = find_write(line, 1'b0);
      if (index < 0) begin
        fail($sformatf("AW for line %h with no write pending", line));
      end else if (writes[index].issued) begin
        fail($sformatf("second write of line %h on AXI", line));
      end else begin
        if (!writes[index].copy && writes[index].entry != int'(awid)) begin
          fail($sformatf("AW id %0d for the write in entry %0d", awid, writes[index].entry));
        end
        if (writes[index].copy) begin
          if (find_entry(int'(awid)) >= 0) fail($sformatf("AW id %0d already in use", awid));
          if (writes[index].done_entry >= 0 && writes[index].done_entry != int'(awid)) begin
            fail($sformatf("AW id %0d for a copy reported in entry %0d", awid,
                           writes[index].done_entry));
          end
          writes[index].entry = int'(awid);
        end
        writes[index].issued = 1'b1;
        aw_order.push_back(int'(awid));
        aw_lines.push_back(line);
      end
    end

    if (wvalid && wready) w_beats++;
    if (wvalid && wready) begin
      int index;
      index = -1;
      foreach (writes[i]) if (writes[i].issued && writes[i].entry == aw_order[0]) index = i;
      if (aw_order.size() == 0 || index < 0) begin
        fail("W beat without AW");
      end else begin
        for (int b = 0; b < AXI_STRB_W; b++) begin
          int byte_index;
          byte_index = w_beat * AXI_STRB_W + b;
          if (wstrb[b] != writes[index].strobe[byte_index]) begin
            fail($sformatf("W strobe of byte %0d of line %h", byte_index, writes[index].line));
            break;
          end
          if (wstrb[b] && wdata[b*8+:8] != writes[index].data[byte_index*8+:8]) begin
            fail($sformatf("W data of byte %0d of line %h", byte_index, writes[index].line));
            break;
          end
        end
        if (w_beat == 1) begin
          void'(aw_order.pop_front());
          w_beat = 0;
        end else begin
          w_beat = 1;
        end
      end
    end

    if (bvalid && bready) begin
      int index;
      index = -1;
      foreach (writes[i]) if (writes[i].issued && writes[i].entry == int'(bid)) index = i;
      if (index < 0) begin
        fail($sformatf("B for entry %0d with no write", bid));
      end else begin
        if (bresp[1]) err_exp.push_back(axi_error(ERR_AXI_WRITE, writes[index].line));
        writes.delete(index);
        flushes_done++;
        last_progress = cycle;
        if (stash_held.exists(int'(bid))) begin
          stash_held[int'(bid)].b_done = 1'b1;
          release_stash(int'(bid));
        end
      end
    end
  endtask

  task automatic monitor_outputs();
    bit fill_done_claimed;
    fill_done_claimed = 1'b0;
    if (rd_done_valid) begin
      tracker_t t;
      t = rd_done_tracker;
      if (trackers[t].state != T_READ || trackers[t].beats != 2) begin
        fail($sformatf("read done for tracker %0d after %0d beats", t, trackers[t].beats));
      end else begin
        if (rd_done_error != trackers[t].error)
          fail($sformatf("read error flag of tracker %0d", t));
        if (trackers[t].error) err_exp.push_back(axi_error(ERR_AXI_READ, trackers[t].line));
        if (trackers[t].speculative && trackers[t].drop_seen) spec_drops++;
        if (!version_ok(trackers[t].line, trackers[t].accept, trackers[t].rdata)) begin
          fail($sformatf(
               "tracker %0d read stale data of line %h (accepted %0d, version %0d of %0d)",
               t,
               trackers[t].line,
               trackers[t].accept,
               version_index(
                   trackers[t].line, trackers[t].rdata
               ),
               first_visible(
                   trackers[t].line, trackers[t].accept
               )
               ));
        end
        if (!trackers[t].dropped || trackers[t].drop_mode == 5) begin
          trackers[t].slot = trackers[t].rdata;
        end
        trackers[t].state = T_CHECK;
        // A completion issued ahead of the data is either out or still waiting
        if (trackers[t].comp_pushed) begin
          if (trackers[t].fill_done) begin
            drop_bits[t] = 1'b0;
            trackers[t].state = T_IDLE;
          end else begin
            trackers[t].state = T_COMP;
          end
        end
        // A bare drop leaves the slot undefined, so it is not read back, and
        // neither is a slot that a drop pulse kept a beat from
        if (trackers[t].drop_mode == 4 ||
            (trackers[t].drop_mode == 5 && trackers[t].mem_beats_in != 2'b11)) begin
          drop_bits[t] = 1'b0;
          trackers[t].state = T_IDLE;
        end
        reads_done++;
        last_progress = cycle;
      end
    end

    if (mw_done_valid) begin
      tracker_t t;
      t = mw_done_tracker;
      if (trackers[t].state != T_MW_WAIT) begin
        fail($sformatf("copy done for tracker %0d without a copy", t));
      end else begin
        if (stash_held.exists(int'(mw_done_entry))) begin
          fail($sformatf("copy of tracker %0d went into entry %0d, held for a stash", t,
                         mw_done_entry));
        end
        foreach (writes[i]) begin
          if (writes[i].copy && writes[i].tracker == int'(t) && writes[i].done_entry < 0) begin
            writes[i].done_entry = int'(mw_done_entry);
          end
        end
        if (trackers[t].stash) begin
          stash_held[int'(mw_done_entry)] = '{
              tracker: int'(t),
              data: trackers[t].stash_data,
              b_done: 1'b0,
              ended: 1'b0
          };
          trackers[t].stash_entry = int'(mw_done_entry);
        end
        if (trackers[t].modify == MODIFY_ATOMIC) atomics_done++;
        if (trackers[t].modify == MODIFY_IO) begin
          io_writes_done++;
          free_io_txn(trackers[t].io_txn);
        end
        if (trackers[t].comp_pushed && !trackers[t].fill_done) begin
          // The atomic-old still reads the slot
          trackers[t].state = T_COMP;
        end else begin
          // Scribble over the slot to catch a copy that is reported early
          if (overwrite_after_mw) begin
            line_data_t junk;
            junk = random_line_data();
            queue_link(t, junk);
          end
          trackers[t].state = trackers[t].stash ? T_STASH : T_IDLE;
        end
        mw_done_count++;
        last_progress = cycle;
      end
    end

    if (err_valid) err_seen.push_back(err);

    // Data link: beats back to back, packets in any order, and fill_done
    // with the first beat
    if (dat_out_valid) begin
      flit_cycles.push_back(cycle);
      if (dat_first < 0) dat_first = cycle;
      dat_last = cycle;
      dat_flits++;
      dat_owed++;
      if (dat_flits > dat_credit_given) fail("data flit without a credit");
      if (dat_beat_seen == 0) begin
        if (dat_out_flit.beat != 1'b0) fail("data packet starts with beat 1");
        if (!fills.exists(int'(dat_out_flit.hid))) begin
          fail($sformatf("data flit with hid %0d that no waiting fill has", dat_out_flit.hid));
          if (fill_done_valid) fail("fill_done with an unknown packet");
        end else begin
          tracker_t t;
          dat_hid = int'(dat_out_flit.hid);
          t = fills[dat_hid].comp.tracker;
          dat_beat_seen = 1;
          check_data_flit(0);
          // The tracker may reuse its slot from here, so beat 1 is checked
          // against the data as it stands now
          if (fills[dat_hid].from_memory) begin
            last_cut_latency = int'(cycle - last_beat_write[t]);
            fills[dat_hid].data = trackers[t].rdata;
            fills[dat_hid].from_memory = 1'b0;
          end
          if (!fill_done_valid || fill_done_tracker != t) begin
            fail($sformatf("no fill_done for tracker %0d with its first beat", t));
          end
          fill_done_claimed = 1'b1;
          fill_hid_of.delete(int'(t));
          note_fill_done(t);
        end
      end else begin
        if (dat_out_flit.beat != 1'b1 || int'(dat_out_flit.hid) != dat_hid) begin
          fail("data packet interleaved with another");
        end
        check_data_flit(1);
        if (!fills[dat_hid].comp.from_wb) last_normal_beat = cycle;
        fills.delete(dat_hid);
        dat_beat_seen = 0;
        fills_checked++;
        last_progress = cycle;
      end
    end else begin
      if (dat_beat_seen == 1) begin
        fail("data packet split");
        dat_beat_seen = 0;
      end
    end

    // I/O reads to the bridge: beat 0 then beat 1, with fill_done on beat 0
    if (io_rd_valid) begin
      if (io_beat_seen == 0) begin
        if (io_rd_beat != 1'b0) fail("I/O read starts with beat 1");
        if (!io_reads.exists(int'(io_rd_txn))) begin
          fail($sformatf("I/O read data for transaction %0d that has none waiting", io_rd_txn));
        end else begin
          tracker_t t;
          io_txn_now = int'(io_rd_txn);
          t = io_reads[io_txn_now].comp.tracker;
          io_beat_seen = 1;
          check_io_beat(0);
          if (io_reads[io_txn_now].from_memory) begin
            io_reads[io_txn_now].data = trackers[t].rdata;
            io_reads[io_txn_now].from_memory = 1'b0;
          end
          if (!fill_done_valid || fill_done_tracker != t) begin
            fail($sformatf("no fill_done for tracker %0d with its first I/O beat", t));
          end
          fill_done_claimed = 1'b1;
          io_of.delete(int'(t));
          note_fill_done(t);
        end
      end else begin
        if (io_rd_beat != 1'b1 || int'(io_rd_txn) != io_txn_now) begin
          fail("I/O read beats interleaved with another");
        end
        check_io_beat(1);
        io_reads.delete(io_txn_now);
        free_io_txn(io_txn_now);
        io_beat_seen = 0;
        io_reads_checked++;
        last_progress = cycle;
      end
    end else if (io_beat_seen == 1) begin
      fail("I/O read split");
      io_beat_seen = 0;
    end
    if (fill_done_valid && !fill_done_claimed) fail("fill_done without a first beat");

    if (rsp_out_valid) begin
      rsp_flits++;
      rsp_owed++;
      if (rsp_flits > rsp_credit_given) fail("response flit without a credit");
      if (rsp_out_flit.op == ROUT_UPGRADED) begin
        if (upg_exp.size() == 0) begin
          fail("unexpected upgraded flit");
        end else begin
          comp_req_t expected;
          expected = upg_exp.pop_front();
          if (rsp_out_flit.dst != expected.dst || rsp_out_flit.txn != expected.txn ||
              rsp_out_flit.hid != expected.ack_hid || rsp_out_flit.line != expected.line) begin
            fail("upgraded flit fields");
          end
        end
      end else begin
        if (ctl_exp.size() == 0) begin
          fail("unexpected control flit");
        end else if (rsp_out_flit != ctl_exp.pop_front()) begin
          fail("control flit changed or reordered");
        end
      end
    end
  endtask

  // Header and data of one data flit against the waiting fill
  function automatic void check_data_flit(int beat);
    fill_exp_t  expected;
    line_data_t data;
    expected = fills[dat_hid];
    data = expected.from_memory ? trackers[expected.comp.tracker].rdata : expected.data;
    if (expected.read_cycle < 0) fail("data flit before its slot was read");
    if (dat_out_flit.op != (expected.comp.kind == COMP_ATOMIC_OLD ? DOUT_ATOMIC_OLD : DOUT_FILL) ||
        dat_out_flit.dst != expected.comp.dst || dat_out_flit.txn != expected.comp.txn ||
        dat_out_flit.state != expected.comp.state || dat_out_flit.line != expected.comp.line) begin
      fail($sformatf("data flit header for tracker %0d", expected.comp.tracker));
    end
    if (dat_out_flit.data != data[beat*DATA_W+:DATA_W]) begin
      fail($sformatf("data flit %0d of tracker %0d", beat, expected.comp.tracker));
    end
  endfunction

  function automatic void check_io_beat(int beat);
    fill_exp_t  expected;
    line_data_t data;
    expected = io_reads[io_txn_now];
    data = expected.from_memory ? trackers[expected.comp.tracker].rdata : expected.data;
    if (expected.read_cycle < 0) fail("I/O read data before its slot was read");
    if (io_rd_data != data[beat*DATA_W+:DATA_W]) begin
      fail($sformatf("I/O read beat %0d of tracker %0d", beat, expected.comp.tracker));
    end
  endfunction

  // The slot is free once a fill, atomic-old or I/O read has read it
  function automatic void note_fill_done(tracker_t t);
    fill_dones++;
    trackers[t].fill_done = 1'b1;
    if (trackers[t].state == T_COMP) begin
      drop_bits[t] = 1'b0;
      trackers[t].state = T_IDLE;
    end
    // Scribble over the slot to catch a fill_done that comes early, unless
    // a copy still has to read it
    if (overwrite_after_mw && !(trackers[t].state inside {T_MW_FILL, T_MW_SEND, T_MW_WAIT})) begin
      queue_link(t, random_line_data());
    end
  endfunction

  // Drivers, on the falling edge

  function automatic void queue_link(tracker_t t, line_data_t data);
    link_q.push_back('{slot: t, beat: 1'b0, data: data[DATA_W-1:0]});
    link_q.push_back('{slot: t, beat: 1'b1, data: data[2*DATA_W-1:DATA_W]});
    trackers[t].links += 2;
    trackers[t].slot = data;
  endfunction

  // An absorbed flush: the drop flag goes up, then the data lands in the slot
  function automatic void start_drop(tracker_t t);
    line_data_t marker;
    if (trackers[t].dropped || trackers[t].state != T_READ) return;
    marker = random_line_data();
    trackers[t].dropped = 1'b1;
    drop_bits[t] = 1'b1;
    queue_link(t, marker);
  endfunction

  function automatic hid_t unused_hid();
    int hid;
    do begin
      hid = $urandom_range(NUM_HOME_IDS - 1);
    end while (fills.exists(
        hid
    ) || (name_offer && hid == DONE_ACK_HID_BASE + int'(name_value)));
    return hid_t'(hid);
  endfunction

  // An I/O read needs a free bridge transaction, and becomes a fill without one
  function automatic void push_comp(tracker_t t, comp_kind_e kind, bit from_memory);
    comp_req_t request;
    int txn;
    txn = -1;
    if (kind == COMP_IO_READ) begin
      txn = take_io_txn();
      if (txn < 0) kind = COMP_FILL;
    end
    request = '{
        tracker: t,
        ack_hid: (kind == COMP_UPGRADED) ? hid_t'($urandom_range(NUM_HOME_IDS - 1)) : unused_hid(),
        kind: kind,
        dst: agent_t'($urandom()),
        txn: txn_t'($urandom()),
        state: state_e'($urandom_range(4)),
        line: trackers[t].line,
        from_wb: 1'b0,
        wb_entry: '0
    };
    if (kind == COMP_IO_READ) request.txn = txn_t'(txn);
    comp_q.push_back(request);
    comp_named_q.push_back(1'b1);
    if (kind == COMP_UPGRADED) begin
      upg_exp.push_back(request);
    end else if (kind == COMP_IO_READ) begin
      io_reads[txn] = '{
          comp: request,
          data: trackers[t].slot,
          from_memory: from_memory,
          read_cycle: -1,
          named: 1'b1
      };
      io_of[int'(t)] = txn;
      trackers[t].comp_pushed = 1'b1;
      trackers[t].fill_done = 1'b0;
    end else begin
      fills[int'(request.ack_hid)] = '{
          comp: request,
          data: trackers[t].slot,
          from_memory: from_memory,
          read_cycle: -1,
          named: 1'b1
      };
      fill_hid_of[int'(t)] = int'(request.ack_hid);
      trackers[t].comp_pushed = 1'b1;
      trackers[t].fill_done = 1'b0;
    end
  endfunction

  function automatic comp_kind_e random_fill_kind();
    if ($urandom_range(99) < io_read_pct) return COMP_IO_READ;
    return $urandom_range(1) ? COMP_FILL : COMP_ATOMIC_OLD;
  endfunction

  // Allocation as the ingress reports it. Only atomics write the operand array.
  function automatic void queue_alloc(tracker_t t, home_op_e op, atomic_args_t args);
    alloc_q.push_back('{tracker: t, op: op, args: args});
    if (op == HOP_ATOMIC) begin
      trackers[t].alloc_pending = 1'b1;
      trackers[t].args = args;
    end
  endfunction

  function automatic home_op_e random_other_op();
    home_op_e ops[5] = '{HOP_FETCH_SHARED, HOP_FETCH_OWNED, HOP_UPGRADE, HOP_IO_READ, HOP_IO_WRITE};
    return ops[$urandom_range(4)];
  endfunction

  function automatic atomic_args_t junk_args();
    atomic_args_t args;
    args = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    return args;
  endfunction

  function automatic void start_read(tracker_t t, line_addr_t line, bit speculative, int drop_mode);
    trackers[t] = '{
        state: speculative ? T_SPEC : T_READ,
        line: line,
        drop_mode: drop_mode,
        slot: trackers[t].slot,
        modify: MODIFY_NONE,
        default: 0
    };
    if (speculative) spec_q.push_back(t);
    else rd_q.push_back('{tracker: t, line: line});
    queue_alloc(t, random_other_op(), junk_args());
  endfunction

  // An atomic on memory data: the tracker reads the line, then sends
  // atomic-old and copies the slot through the ALU
  function automatic void start_atomic_read(tracker_t t, line_addr_t line, bit speculative,
                                            int drop_mode);
    start_read(t, line, speculative, drop_mode);
    trackers[t].modify = MODIFY_ATOMIC;
    trackers[t].atomic_old = 1'b1;
    trackers[t].mw_strobe = '1;
    queue_alloc(t, HOP_ATOMIC, random_args(last_value(line)));
  endfunction

  function automatic void start_copy(tracker_t t, line_addr_t line);
    trackers[t] = '{
        state: T_MW_FILL,
        line: line,
        slot: trackers[t].slot,
        modify: MODIFY_NONE,
        default: 0
    };
    queue_link(t, random_line_data());
  endfunction

  // An atomic on data recalled into the slot. Now and then another
  // allocation of the tracker follows, which must leave its operands alone.
  function automatic void start_atomic_copy(tracker_t t, line_addr_t line, atomic_args_t args,
                                            line_data_t data, bit atomic_old);
    trackers[t] = '{
        state: T_MW_FILL,
        line: line,
        slot: trackers[t].slot,
        modify: MODIFY_ATOMIC,
        default: 0
    };
    trackers[t].atomic_old = atomic_old;
    trackers[t].mw_strobe = '1;
    queue_link(t, data);
    queue_alloc(t, HOP_ATOMIC, args);
    if ($urandom_range(99) < 30) queue_alloc(t, random_other_op(), junk_args());
  endfunction

  function automatic void start_random_atomic(tracker_t t, line_addr_t line);
    line_data_t data;
    data = random_line_data();
    start_atomic_copy(t, line, random_args(data), data, $urandom_range(99) < 70);
  endfunction

  // An I/O write: with slot data (recalled from an owner) the tracker's
  // strobes are all set, without it they are clear and only the bridge's
  // bytes reach memory
  function automatic bit start_io_write(tracker_t t, line_addr_t line, bit with_slot, bit full);
    int txn;
    txn = take_io_txn();
    if (txn < 0) return 1'b0;
    io_lines[txn] = random_io_line(full);
    trackers[t] = '{
        state: T_MW_FILL,
        line: line,
        slot: trackers[t].slot,
        modify: MODIFY_IO,
        default: 0
    };
    trackers[t].io_txn = txn;
    trackers[t].mw_strobe = with_slot ? '1 : '0;
    if (with_slot) queue_link(t, random_line_data());
    queue_alloc(t, HOP_IO_WRITE, junk_args());
    return 1'b1;
  endfunction

  function automatic void push_copy(tracker_t t);
    mem_wr_t request;
    request = '{
        tracker: t,
        line: trackers[t].line,
        strobe: (trackers[t].modify != MODIFY_NONE) ? trackers[t].mw_strobe :
            trackers[t].stash ? '1 : random_strobe(),
        modify: trackers[t].modify,
        txn: (trackers[t].modify == MODIFY_IO) ? txn_t'(trackers[t].io_txn) : txn_t'($urandom()),
        stash: trackers[t].stash
    };
    mw_q.push_back(request);
    // An atomic's read is done by now, so its drop flag goes down
    drop_bits[t] = 1'b0;
    if (trackers[t].atomic_old) push_comp(t, COMP_ATOMIC_OLD, 1'b0);
    trackers[t].state = T_MW_SEND;
  endfunction

  // A stashed write: a copy of the whole line, or an I/O merge over
  // recalled data, whose entry is held for the stash
  function automatic void start_stash_copy(tracker_t t, line_addr_t line);
    start_copy(t, line);
    trackers[t].stash = 1'b1;
  endfunction

  function automatic bit start_stash_io_write(tracker_t t, line_addr_t line, bit full);
    if (!start_io_write(t, line, 1'b1, full)) return 1'b0;
    trackers[t].stash = 1'b1;
    return 1'b1;
  endfunction

  // Accepted stash: a fill in E from the held entry, named at send when it
  // comes without a name
  function automatic void push_stash_fill(tracker_t t, bit named);
    comp_req_t request;
    int key;
    request = '{
        tracker: t,
        ack_hid: unused_hid(),
        kind: COMP_FILL,
        dst: agent_t'($urandom()),
        txn: '0,
        state: ST_E,
        line: trackers[t].line,
        from_wb: 1'b1,
        wb_entry: wb_t'(trackers[t].stash_entry)
    };
    key = int'(request.ack_hid);
    if (!named && name_offer) key = DONE_ACK_HID_BASE + int'(name_value);
    if (fills.exists(key)) fail($sformatf("testbench: hid %0d of a stash fill in use", key));
    fills[key] = '{
        comp: request,
        data: trackers[t].stash_data,
        from_memory: 1'b0,
        read_cycle: -1,
        named: named
    };
    fill_hid_of[int'(t)] = key;
    comp_q.push_back(request);
    comp_named_q.push_back(named);
    trackers[t].comp_pushed = 1'b1;
    trackers[t].fill_done = 1'b0;
    trackers[t].state = T_COMP;
  endfunction

  // Declined stash: the engine ends the stash of the entry
  function automatic void decline_stash(tracker_t t);
    stash_end_now = trackers[t].stash_entry;
    trackers[t].state = T_IDLE;
  endfunction

  function automatic void queue_flush(line_addr_t line);
    flush_line_q.push_back(line);
    flush_data_q.push_back(random_line_data());
  endfunction

  // Per-tracker steps and random new work
  task automatic step_trackers();
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      case (trackers[t].state)
        T_READ: begin
          if (trackers[t].drop_mode == 1 && trackers[t].accepted && $urandom_range(99) < 5) begin
            start_drop(tracker_t'(t));
          end
          // A short drop pulse, as when the tracker expects recalled data
          // and its read is then no longer wanted
          if (trackers[t].drop_mode == 5 && trackers[t].accepted && !trackers[t].dropped &&
              $urandom_range(
                  99
              ) < 10) begin
            trackers[t].dropped = 1'b1;
            trackers[t].drop_pulse = $urandom_range(1, 3);
            drop_bits[t] = 1'b1;
          end else if (trackers[t].drop_pulse > 0) begin
            trackers[t].drop_pulse--;
            if (trackers[t].drop_pulse == 0) drop_bits[t] = 1'b0;
          end
          // Completions ahead of the data: from memory once the read is
          // accepted, or from link data while a dropped read is still out
          if (trackers[t].accepted && !trackers[t].comp_pushed &&
              trackers[t].modify == MODIFY_NONE && $urandom_range(
                  99
              ) < cut_pct) begin
            if (trackers[t].drop_mode == 0) begin
              push_comp(tracker_t'(t), random_fill_kind(), 1'b1);
              cut_fills++;
            end else if (trackers[t].drop_mode == 3 && trackers[t].dropped &&
                         trackers[t].links == 0) begin
              push_comp(tracker_t'(t), random_fill_kind(), 1'b0);
            end
          end
        end
        T_CHECK: begin
          if (trackers[t].links == 0 && trackers[t].modify == MODIFY_ATOMIC) begin
            if (!trackers[t].alloc_pending) push_copy(tracker_t'(t));
          end else if (trackers[t].links == 0) begin
            push_comp(tracker_t'(t), random_fill_kind(), 1'b0);
            trackers[t].state = T_COMP;
          end
        end
        T_MW_FILL: begin
          if (trackers[t].links == 0 && !trackers[t].alloc_pending && !hold_copies) begin
            push_copy(tracker_t'(t));
          end
        end
        T_STASH: begin
          if (stash_pct > 0 && $urandom_range(99) < 10) begin
            if ($urandom_range(99) >= stash_decline_pct) push_stash_fill(tracker_t'(t), 1'b1);
            else if (stash_end_now < 0) decline_stash(tracker_t'(t));
          end
        end
        T_IDLE: begin
          if (traffic && trackers[t].links == 0 && $urandom_range(999) < start_pct) begin
            line_addr_t line;
            line = pool[$urandom_range(pool_size-1)];
            if (stash_pct > 0 && $urandom_range(99) < stash_pct) begin
              if (!($urandom_range(1) && start_stash_io_write(
                      tracker_t'(t), line, $urandom_range(99) < io_full_pct
                  ))) begin
                start_stash_copy(tracker_t'(t), line);
              end
            end else if ($urandom_range(99) < read_pct) begin
              int drop_mode;
              drop_mode = 0;
              if ($urandom_range(99) < drop_pct) drop_mode = $urandom_range(1, 4);
              if (drop_mode == 4) drop_mode = 5;
              if ($urandom_range(99) < atomic_pct) begin
                start_atomic_read(tracker_t'(t), line, $urandom_range(99) < spec_pct, drop_mode);
              end else begin
                start_read(tracker_t'(t), line, $urandom_range(99) < spec_pct, drop_mode);
              end
            end else begin
              int kind;
              kind = $urandom_range(99);
              if (kind < atomic_pct) begin
                start_random_atomic(tracker_t'(t), line);
              end else if (kind >= atomic_pct + io_write_pct || !start_io_write(
                      tracker_t'(t), line, $urandom_range(1), $urandom_range(99) < io_full_pct
                  )) begin
                start_copy(tracker_t'(t), line);
              end
            end
          end
        end
        default: ;
      endcase
    end
    if (traffic && $urandom_range(999) < flush_pct) begin
      queue_flush(pool[$urandom_range(pool_size-1)]);
    end
    if (flush_flood && flush_line_q.size() < 4) queue_flush(random_line());
    if (traffic && $urandom_range(999) < ctl_pct) begin
      ctl_q.push_back('{op: rout_op_e'($urandom_range(1, 3)), dst: agent_t'($urandom()),
                      txn: txn_t'($urandom()), hid: hid_t'($urandom()), line: random_line()});
    end
    if (traffic && $urandom_range(999) < upgraded_pct) begin
      // Upgraded completions never touch the slot, so any idle tracker will do
      int t;
      t = $urandom_range(NUM_TRACKERS - 1);
      if (trackers[t].state == T_IDLE) push_comp(tracker_t'(t), COMP_UPGRADED, 1'b0);
    end

    // Reservations: requested, then filled or cancelled after a delay
    if (traffic && rsv_active < rsv_max && $urandom_range(999) < rsv_pct) begin
      queue_reservation(pool[$urandom_range(pool_size-1)], $urandom_range(99) < rsv_cancel_pct);
    end
    for (int i = 0; i < rsv_open.size(); i++) begin
      if (rsv_open[i].due <= cycle) begin
        if (rsv_open[i].cancel) begin
          if (cancel_now < 0) begin
            cancel_now = rsv_open[i].entry;
            rsv_open.delete(i);
            break;
          end
        end else begin
          longint due;
          due = cycle + $urandom_range(2);
          wb_beat_q.push_back('{due: due, entry: wb_t'(rsv_open[i].entry), beat: 1'b0,
                              data: rsv_open[i].data[DATA_W-1:0]});
          wb_beat_q.push_back('{due: due + $urandom_range(8), entry: wb_t'(rsv_open[i].entry),
                              beat: 1'b1, data: rsv_open[i].data[2*DATA_W-1:DATA_W]});
          rsv_open.delete(i);
          rsv_active--;
          break;
        end
      end
    end
  endtask

  function automatic void queue_reservation(line_addr_t line, bit cancel);
    rsv_req_q.push_back('{line: line, cancel: cancel, data: random_line_data(), due: 0,
                        entry: -1});
    rsv_active++;
  endfunction

  // Beats of a packet that an entry did not ask for, right away
  function automatic void queue_second_packet(int entry);
    line_data_t data;
    data = random_line_data();
    wb_beat_q.push_back('{due: cycle, entry: wb_t'(entry), beat: 1'b0, data: data[DATA_W-1:0]});
    wb_beat_q.push_back('{due: cycle + 1, entry: wb_t'(entry), beat: 1'b1,
                        data: data[2*DATA_W-1:DATA_W]});
    second_packets++;
  endfunction

  task automatic drive();
    side_offer = wb_rsv_entry;
    rd_drop <= drop_bits;
    spec_valid <= 1'b0;
    rd_valid <= 1'b0;
    wb_alloc_valid <= 1'b0;
    wb_data_valid <= 1'b0;
    mw_valid <= 1'b0;
    link_wr_valid <= 1'b0;
    comp_valid <= 1'b0;
    ctl_valid <= 1'b0;
    rsp_out_credit <= 1'b0;
    dat_out_credit <= 1'b0;
    wb_rsv_valid <= 1'b0;
    wb_cancel_valid <= 1'b0;
    stash_end_valid <= 1'b0;
    alloc_valid <= 1'b0;

    if (alloc_q.size() != 0) begin
      alloc_rec_t request;
      request = alloc_q.pop_front();
      alloc_valid <= 1'b1;
      alloc_tracker <= request.tracker;
      alloc_op <= request.op;
      alloc_args <= request.args;
    end

    // Bytes of transactions the bridge does not hold are junk that changes
    for (int i = 0; i < IO_TXNS; i++) begin
      if (!io_busy[i]) io_lines[i] = random_io_line(1'b0);
    end

    if (rsv_req_q.size() != 0) begin
      wb_rsv_valid <= 1'b1;
      wb_rsv_line  <= rsv_req_q[0].line;
    end
    if (cancel_now >= 0) begin
      wb_cancel_valid <= 1'b1;
      wb_cancel_entry <= wb_t'(cancel_now);
      cancel_now = -1;
    end
    if (stash_end_now >= 0) begin
      stash_end_valid <= 1'b1;
      stash_end_entry <= wb_t'(stash_end_now);
      stash_end_now = -1;
    end
    dat_name_valid <= name_offer;
    dat_name <= name_value;

    if (spec_q.size() != 0) begin
      tracker_t t;
      t = spec_q.pop_front();
      spec_valid <= 1'b1;
      spec <= '{tracker: t, line: trackers[t].line};
    end
    if (rd_q.size() != 0) begin
      rd_valid <= 1'b1;
      rd <= rd_q[0];
    end
    // Lane E sends beat 0 of a flush with its allocation when the beat is in hand
    beat0_with_alloc = 1'b0;
    if (flush_line_q.size() != 0 && wb_free_valid && $urandom_range(99) < lane_e_take_pct) begin
      wb_alloc_valid <= 1'b1;
      wb_alloc_line  <= flush_line_q[0];
      if (!(wb_beat_q.size() != 0 && wb_beat_q[0].due <= cycle) && !hold_wb_beats &&
          $urandom_range(1)) begin
        beat0_with_alloc = 1'b1;
        wb_data_valid <= 1'b1;
        wb_data_entry <= wb_free_entry;
        wb_data_beat <= 1'b0;
        wb_data <= flush_data_q[0][DATA_W-1:0];
      end
    end
    if (wb_beat_q.size() != 0 && wb_beat_q[0].due <= cycle && !hold_wb_beats) begin
      wb_data_valid <= 1'b1;
      wb_data_entry <= wb_beat_q[0].entry;
      wb_data_beat <= wb_beat_q[0].beat;
      wb_data <= wb_beat_q[0].data;
    end
    if (mw_q.size() != 0) begin
      mw_valid <= 1'b1;
      mw <= mw_q[0];
    end
    if (link_q.size() != 0) begin
      link_wr_valid <= 1'b1;
      link_wr_slot  <= link_q[0].slot;
      link_wr_beat  <= link_q[0].beat;
      link_wr_data  <= link_q[0].data;
    end
    if (comp_q.size() != 0) begin
      comp_valid <= 1'b1;
      comp <= comp_q[0];
      comp_named <= comp_named_q[0];
    end
    if (ctl_q.size() != 0) begin
      ctl_valid <= 1'b1;
      ctl <= ctl_q[0];
    end

    // Link partners: the initial credits, then one back per flit after a delay
    if (link_up) begin
      if (rsp_credit_given < rsp_credit_init || (rsp_owed > 0 && $urandom_range(
              credit_delay_max
          ) == 0)) begin
        rsp_out_credit <= 1'b1;
        rsp_credit_given++;
        if (rsp_credit_given > rsp_credit_init) rsp_owed--;
      end
      if ((!hold_dat_credits || dat_credit_extra > 0) && (dat_credit_given < dat_credit_init ||
                                                          (dat_owed > 0 && $urandom_range(
              credit_delay_max
          ) == 0))) begin
        dat_out_credit <= 1'b1;
        dat_credit_given++;
        if (dat_credit_given > dat_credit_init) dat_owed--;
        if (hold_dat_credits) dat_credit_extra--;
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) step_trackers();
    drive();
  end

  // Test sequence

  function automatic void set_pool(int size);
    line_addr_t base;
    pool_size = size;
    base = random_line();
    for (int i = 0; i < size; i++) begin
      // Neighbouring lines differ in the slice and index bits too
      pool[i] = base ^ line_addr_t'(i * 37) ^ (line_addr_t'(i) << 30);
    end
  endfunction

  function automatic void default_knobs();
    traffic = 1'b0;
    start_pct = 40;
    spec_pct = 50;
    read_pct = 70;
    drop_pct = 20;
    flush_pct = 60;
    ctl_pct = 50;
    upgraded_pct = 20;
    partial_pct = 50;
    overwrite_after_mw = 1'b1;
    cut_pct = 20;
    rsv_pct = 20;
    rsv_cancel_pct = 40;
    rsv_max = NUM_BI_SLOTS;
    rsv_delay_min = 0;
    rsv_delay_max = 120;
    lane_e_take_pct = 75;
    hold_dat_credits = 1'b0;
    hold_copies = 1'b0;
    hold_wb_beats = 1'b0;
    stray_on_copy = 1'b0;
    atomic_pct = 20;
    io_write_pct = 25;
    io_read_pct = 20;
    io_full_pct = 30;
    cas_match_pct = 50;
    stash_pct = 0;
    stash_decline_pct = 30;
    name_offer = 1'b0;
    name_value = '0;
    dat_credit_extra = 0;
    flush_flood = 1'b0;
    credit_delay_max = 4;
    u_slave.ar_ready_pct = 80;
    u_slave.aw_ready_pct = 80;
    u_slave.w_ready_pct = 80;
    u_slave.r_valid_pct = 80;
    u_slave.b_valid_pct = 80;
    u_slave.latency_min = 5;
    u_slave.latency_max = 60;
    u_slave.read_error_pct = 0;
    u_slave.write_error_pct = 0;
    u_slave.beat_gap_min = 0;
    u_slave.beat_gap_max = 0;
    u_slave.hold_aw = 1'b0;
    u_slave.hold_b = 1'b0;
  endfunction

  function automatic bit all_idle();
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (trackers[t].state != T_IDLE) return 1'b0;
    end
    return rd_q.size() == 0 && spec_q.size() == 0 && flush_line_q.size() == 0 &&
        wb_beat_q.size() == 0 && link_q.size() == 0 && mw_q.size() == 0 &&
        comp_q.size() == 0 && ctl_q.size() == 0 && writes.size() == 0 &&
        fills.num() == 0 && upg_exp.size() == 0 && ctl_exp.size() == 0 &&
        io_reads.num() == 0 && alloc_q.size() == 0 &&
        rsv_req_q.size() == 0 && rsv_open.size() == 0 && cancel_now < 0 &&
        stash_held.num() == 0 && stash_end_now < 0;
  endfunction

  task automatic drain(string phase);
    traffic = 1'b0;
    last_progress = cycle;
    while (!all_idle()) begin
      @(posedge clk);
      if (cycle - last_progress > STALL_LIMIT) begin
        $fatal(1, "%s: no progress for %0d cycles (writes %0d, fills %0d)", phase, STALL_LIMIT,
               writes.size(), fills.num());
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // Memory ends up holding the newest version of every line, and every
  // expected error event was seen once
  task automatic check_phase(string phase);
    foreach (versions[line]) begin
      if (u_slave.peek(line) != last_value(line)) begin
        fail($sformatf("%s: memory of line %h differs from the last write", phase, line));
      end
    end
    while (err_exp.size() != 0) begin
      err_event_t expected;
      int found;
      expected = err_exp.pop_front();
      found = -1;
      foreach (err_seen[i]) if (found < 0 && err_seen[i] == expected) found = i;
      if (found < 0) fail($sformatf("%s: missing error event for line %h", phase, expected.line));
      else err_seen.delete(found);
    end
    if (err_seen.size() != 0)
      fail($sformatf("%s: %0d unexpected error events", phase, err_seen.size()));
    if (u_slave.errors != 0)
      fail($sformatf("%s: memory model saw %0d faults", phase, u_slave.errors));
    $display(
        "%s: done at cycle %0d, reads %0d (%0d timed, %0d speculative dropped), fills %0d (%0d ahead of data), I/O reads %0d, copies %0d (%0d atomic, %0d I/O), writes %0d, flush entries %0d, reservations %0d, quiet checks %0d, errors %0d",
        phase, cycle, reads_done, latency_checks, spec_drops, fills_checked, cut_fills,
        io_reads_checked, mw_done_count, atomics_done, io_writes_done, flushes_done, lane_e_grants,
        rsv_grants, quiet_checks, errors);
  endtask

  task automatic do_reset(int cycles);
    rst_n   <= 1'b0;
    link_up <= 1'b0;
    repeat (cycles) @(posedge clk);
    reset_reference();
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic bring_link_up(int delay);
    repeat (delay) @(posedge clk);
    @(negedge clk);
    link_up <= 1'b1;
  endtask

  // Reads of lines with a write-back still waiting for B
  task automatic test_read_after_write();
    line_addr_t line;
    default_knobs();
    set_pool(2);
    line = pool[0];
    u_slave.latency_min = 150;
    u_slave.latency_max = 200;
    queue_flush(line);
    while (writes.size() != 1) @(negedge clk);
    start_read(0, line, 1'b1, 0);
    start_read(1, line, 1'b0, 0);
    start_read(2, pool[1], 1'b1, 0);
    queue_flush(line);
    repeat (3) @(negedge clk);
    start_read(3, line, 1'b0, 0);
    drain("read after write");
    check_phase("read after write");
  endtask

  // A write-back allocated behind a queued read of its line waits for that
  // read's AR handshake
  task automatic test_read_ahead_of_write();
    default_knobs();
    set_pool(2);
    u_slave.ar_ready_pct = 0;
    u_slave.latency_min  = 300;
    u_slave.latency_max  = 300;
    repeat (3) @(negedge clk);
    start_read(tracker_t'(0), pool[0], 1'b0, 0);
    start_read(tracker_t'(1), pool[1], 1'b0, 0);
    repeat (6) @(negedge clk);
    queue_flush(pool[1]);
    start_copy(tracker_t'(2), pool[1]);
    repeat (60) @(negedge clk);
    u_slave.ar_ready_pct = 100;
    drain("read ahead of write");
    check_phase("read ahead of write");
  endtask

  // Back-to-back writes of one line, flushes and copies mixed
  task automatic test_write_after_write();
    default_knobs();
    set_pool(3);
    partial_pct = 100;
    for (int i = 0; i < 6; i++) begin
      queue_flush(pool[0]);
      start_copy(tracker_t'(i), pool[i%2]);
    end
    repeat (40) @(negedge clk);
    start_read(tracker_t'(8), pool[0], 1'b0, 0);
    start_read(tracker_t'(9), pool[1], 1'b1, 0);
    drain("write after write");
    check_phase("write after write");
  endtask

  // Reads dropped at acceptance, between their two beats, and by a short drop pulse
  task automatic test_drop();
    default_knobs();
    set_pool(8);
    u_slave.r_valid_pct = 30;
    for (int t = 0; t < 6; t++) begin
      start_read(tracker_t'(t), pool[t], t % 2 == 0, 2);
    end
    start_read(tracker_t'(6), pool[6], 1'b1, 3);
    start_read(tracker_t'(7), pool[7], 1'b0, 3);
    for (int t = 8; t < 12; t++) start_read(tracker_t'(t), pool[t%8], t % 2 == 0, 5);
    drain("drop");
    check_phase("drop");
  endtask

  // With AW held the buffer fills, refuses more, then drains
  task automatic test_buffer_full();
    int allocated;
    default_knobs();
    set_pool(4);
    u_slave.hold_aw = 1'b1;
    for (int i = 0; i < WB_ENTRIES + 4; i++) queue_flush(pool[i%4]);
    repeat (200) @(negedge clk);
    allocated = 0;
    foreach (writes[i]) allocated++;
    if (allocated != WB_ENTRIES || wb_free_valid || mw_ready) begin
      fail($sformatf("buffer full: %0d entries allocated, free %0d", allocated, wb_free_valid));
    end
    start_read(tracker_t'(0), pool[0], 1'b1, 0);
    repeat (100) @(negedge clk);
    if (trackers[0].ar_seen) fail("read issued while its line was stuck in the full buffer");
    u_slave.hold_aw = 1'b0;
    drain("buffer full");
    check_phase("buffer full");
  endtask

  // A slot reserves an entry while the buffer is full of queued flushes, and
  // gets the first entry that frees
  task automatic test_reserve_when_full();
    default_knobs();
    set_pool(8);
    cut_pct = 0;
    rsv_cancel_pct = 0;
    u_slave.hold_aw = 1'b1;
    for (int i = 0; i < WB_ENTRIES + 2; i++) queue_flush(pool[i%8]);
    while (flush_line_q.size() != 2) @(negedge clk);
    queue_reservation(pool[7], 1'b0);
    repeat (100) @(negedge clk);
    if (rsv_open.size() != 0 || wb_rsv_ready) fail("entry reserved in a full buffer");
    u_slave.hold_aw = 1'b0;
    wait_reserved(1);
    drain("reserve when full");
    check_phase("reserve when full");
  endtask

  // With B held, WB_AXI_WRITES writes go out and the rest stay queued
  task automatic test_axi_write_limit();
    int open_writes;
    int expected;
    default_knobs();
    set_pool(POOL_MAX);
    cut_pct = 0;
    u_slave.hold_b = 1'b1;
    for (int i = 0; i < WB_ENTRIES; i++) queue_flush(random_line());
    repeat (300) @(negedge clk);
    open_writes = 0;
    foreach (writes[i]) if (writes[i].issued) open_writes++;
    expected = (WB_ENTRIES < WB_AXI_WRITES) ? WB_ENTRIES : WB_AXI_WRITES;
    if (open_writes != expected || writes.size() != WB_ENTRIES) begin
      fail($sformatf("%0d of %0d writes open with B held, expected %0d", open_writes,
                     writes.size(), expected));
    end
    u_slave.hold_b = 1'b0;
    drain("AXI write limit");
    check_phase("AXI write limit");
  endtask

  // A second write-back of a line waits for the first one's B, and the
  // write-backs behind it go out past it in the order their data came in,
  // which here differs from the order of their entries
  task automatic test_fill_order();
    int first;
    int fill_order[5];
    wb_beat_t held[$];
    default_knobs();
    set_pool(6);
    cut_pct = 0;
    lane_e_take_pct = 100;
    u_slave.hold_b = 1'b1;
    u_slave.aw_ready_pct = 100;
    queue_flush(pool[0]);
    while (find_write(pool[0], 1'b0) < 0 || !writes[find_write(pool[0], 1'b0)].issued) begin
      @(negedge clk);
    end
    first = aw_lines.size();
    u_slave.hold_aw = 1'b1;
    hold_wb_beats = 1'b1;
    for (int i = 0; i < 6; i++) queue_flush(pool[i]);
    while (flush_line_q.size() != 0) @(negedge clk);

    // Send the beats line by line in a new order, the second write of line 0 first
    fill_order = '{5, 3, 1, 4, 2};
    held = wb_beat_q;
    wb_beat_q.delete();
    for (int k = -1; k < 5; k++) begin
      int entry;
      entry = writes[find_write(pool[(k < 0) ? 0 : fill_order[k]], 1'b1)].entry;
      foreach (held[i]) begin
        if (int'(held[i].entry) == entry) begin
          held[i].due = cycle;
          wb_beat_q.push_back(held[i]);
        end
      end
    end
    hold_wb_beats = 1'b0;
    while (wb_beat_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    u_slave.hold_aw = 1'b0;
    repeat (100) @(negedge clk);
    if (aw_lines.size() != first + 5) begin
      fail($sformatf("%0d write-backs on AW behind a waiting one, expected 5",
                     aw_lines.size() - first));
    end else begin
      foreach (fill_order[i]) begin
        if (aw_lines[first+i] != pool[fill_order[i]]) begin
          fail($sformatf("write-back %0d on AW out of fill order", i));
        end
      end
    end
    u_slave.hold_b = 1'b0;
    drain("fill order");
    check_phase("fill order");
  endtask

  // Back-to-back fills must fill the data link
  task automatic test_fill_rate();
    longint first;
    longint last;
    int count;
    default_knobs();
    credit_delay_max = 0;
    count = (NUM_TRACKERS < 32) ? NUM_TRACKERS : 32;
    for (int t = 0; t < count; t++) begin
      trackers[t].line = random_line();
      queue_link(tracker_t'(t), random_line_data());
    end
    while (link_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    dat_first = -1;
    for (int t = 0; t < count; t++) begin
      push_comp(tracker_t'(t), COMP_FILL, 1'b0);
      trackers[t].state = T_COMP;
    end
    while (fills.num() != 0) @(negedge clk);
    first = dat_first;
    last  = dat_last;
    if (last - first + 1 != 2 * count) begin
      fail($sformatf("%0d fills took %0d cycles", count, last - first + 1));
    end
    drain("fill rate");
    check_phase("fill rate");
  endtask

  // R beats stream at one a cycle into the slots, dropped reads included
  task automatic test_read_rate();
    int count;
    default_knobs();
    u_slave.ar_ready_pct = 100;
    u_slave.r_valid_pct = 100;
    u_slave.latency_min = 30;
    u_slave.latency_max = 30;
    overwrite_after_mw = 1'b0;
    count = (NUM_TRACKERS < 32) ? NUM_TRACKERS : 32;
    for (int t = 0; t < count; t++) begin
      start_read(tracker_t'(t), random_line(), t % 2 == 0, (t % 3 == 0) ? 4 : 0);
    end
    r_stalls = 0;
    drain("read rate");
    if (r_stalls != 0) fail($sformatf("RREADY low for %0d beats with the slots idle", r_stalls));
    check_phase("read rate");
  endtask

  task automatic wait_reserved(int count);
    while (rsv_req_q.size() != 0 || rsv_open.size() < count) @(negedge clk);
  endtask

  // A reserved entry blocks reads of its line and orders later write-backs
  // of it until its data is written or it is cancelled
  task automatic test_reservation();
    default_knobs();
    set_pool(4);
    cut_pct = 0;
    u_slave.latency_min = 40;
    u_slave.latency_max = 60;
    rsv_delay_min = 150;
    rsv_delay_max = 150;
    queue_reservation(pool[0], 1'b0);
    wait_reserved(1);
    queue_flush(pool[0]);
    start_read(tracker_t'(0), pool[0], 1'b1, 0);
    rsv_delay_min = 100;
    rsv_delay_max = 100;
    queue_reservation(pool[1], 1'b1);
    wait_reserved(2);
    start_read(tracker_t'(1), pool[1], 1'b0, 0);
    queue_flush(pool[1]);
    start_read(tracker_t'(2), pool[2], 1'b0, 0);
    repeat (90) @(negedge clk);
    if (trackers[0].ar_seen || trackers[1].ar_seen) fail("read of a reserved line issued");
    if (!trackers[2].ar_seen) fail("read of another line held behind a reservation");
    drain("reservation");
    check_phase("reservation");
  endtask

  // A second packet naming an entry whose data is in, as snoop data sent
  // against the agent rules can, is dropped. The entry goes to AW once with
  // its first data, whether the packet comes while its write waits for B or
  // for AW, or lands in a copy's entry before the copy is in.
  task automatic test_second_packet();
    int index;
    int entry;
    int packets;
    default_knobs();
    set_pool(4);
    cut_pct = 0;
    rsv_delay_min = 0;
    rsv_delay_max = 0;
    packets = second_packets;

    u_slave.hold_b = 1'b1;
    queue_reservation(pool[0], 1'b0);
    index = -1;
    while (index < 0) begin
      @(negedge clk);
      index = find_write(pool[0], 1'b0);
      if (index >= 0 && !writes[index].issued) index = -1;
    end
    queue_second_packet(writes[index].entry);
    repeat (30) @(negedge clk);
    u_slave.hold_b = 1'b0;
    drain("second packet while the write waits for B");

    // Two flushes fill the AW queue, so the reserved entry waits with its data in
    u_slave.hold_aw = 1'b1;
    queue_flush(pool[1]);
    queue_flush(pool[2]);
    repeat (20) @(negedge clk);
    queue_reservation(pool[0], 1'b0);
    wait_reserved(1);
    while (rsv_open.size() != 0 || wb_beat_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    entry = writes[find_write(pool[0], 1'b0)].entry;
    if (u_mem.u_wb.complete_q[entry] !== 1'b1 || u_mem.u_wb.issued_q[entry] !== 1'b0) begin
      fail($sformatf("entry %0d of the reservation is not waiting for AW", entry));
    end
    queue_second_packet(entry);
    repeat (10) @(negedge clk);
    u_slave.hold_aw = 1'b0;
    drain("second packet while the entry waits for AW");

    stray_on_copy = 1'b1;
    start_copy(tracker_t'(0), pool[3]);
    drain("packet into a copy's entry");
    if (second_packets - packets != 3) fail("a second packet was not sent");
    check_phase("second packets");
  endtask

  // Neither lane E nor the side port may offer the entry for some cycles
  task automatic expect_not_offered(int entry, int cycles, string when);
    repeat (cycles) begin
      @(negedge clk);
      if ((wb_free_valid && int'(wb_free_entry) == entry) ||
          (wb_rsv_ready && int'(wb_rsv_entry) == entry)) begin
        fail($sformatf("entry %0d offered %s", entry, when));
        break;
      end
    end
  endtask

  // Reservations made while the cancelled entry's write is open, which take
  // the side port's offer and the one after it. Their data must reach memory.
  task automatic reserve_beside(int entry, string when);
    for (int i = 1; i <= 2; i++) begin
      queue_reservation(pool[i], 1'b0);
      while (rsv_req_q.size() != 0) @(negedge clk);
      expect_not_offered(entry, 12, when);
    end
  endtask

  // A cancel of a reservation whose data is in, as a slot sends when an
  // agent's snoop data reaches its entry just before the same agent's
  // snoop-ack is counted, leaves the write to go on. The entry is neither
  // offered nor freed before its B, so reservations made meanwhile keep
  // their own entries and data. The cancel comes once while the write waits
  // for B and once while the entry waits for AW.
  task automatic test_cancel_after_data();
    int index;
    int entry;
    int cancels;
    string when;
    default_knobs();
    set_pool(4);
    cut_pct = 0;
    rsv_delay_min = 0;
    rsv_delay_max = 0;
    cancels = data_cancels;

    when = "while its write waits for B";
    u_slave.hold_b = 1'b1;
    queue_reservation(pool[0], 1'b0);
    index = -1;
    while (index < 0) begin
      @(negedge clk);
      index = find_write(pool[0], 1'b0);
      if (index >= 0 && !writes[index].issued) index = -1;
    end
    entry = writes[index].entry;
    cancel_now = entry;
    expect_not_offered(entry, 4, when);
    reserve_beside(entry, when);
    repeat (20) @(negedge clk);
    u_slave.hold_b = 1'b0;
    drain("cancel while the write waits for B");

    // Two flushes fill the AW queue, so the reserved entry waits with its data in
    when = "while it waits for AW";
    u_slave.hold_aw = 1'b1;
    queue_flush(pool[1]);
    queue_flush(pool[2]);
    repeat (20) @(negedge clk);
    queue_reservation(pool[0], 1'b0);
    while (rsv_req_q.size() != 0 || rsv_open.size() != 0 || wb_beat_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    entry = writes[find_write(pool[0], 1'b0)].entry;
    if (u_mem.u_wb.complete_q[entry] !== 1'b1 || u_mem.u_wb.issued_q[entry] !== 1'b0) begin
      fail($sformatf("entry %0d of the reservation is not waiting for AW", entry));
    end
    cancel_now = entry;
    expect_not_offered(entry, 4, when);
    reserve_beside(entry, when);
    u_slave.hold_aw = 1'b0;
    drain("cancel while the entry waits for AW");
    if (data_cancels - cancels != 2) fail("a cancel of an entry with its data in was not sent");
    check_phase("cancels after data");
  endtask

  // Completions issued ahead of their memory data
  task automatic test_cut_through();
    default_knobs();
    set_pool(8);
    cut_pct = 100;
    credit_delay_max = 0;

    // The completion comes with the read's handshake, on an idle link
    while (rd_q.size() != 0 || comp_q.size() != 0) @(negedge clk);
    start_read(tracker_t'(3), pool[3], 1'b0, 0);
    push_comp(tracker_t'(3), COMP_FILL, 1'b1);
    last_cut_latency = -1;
    while (trackers[3].state != T_IDLE) @(negedge clk);
    if (last_cut_latency != 2) begin
      fail($sformatf("beat 0 left %0d cycles after the last memory beat, not 2", last_cut_latency));
    end

    // Beats arriving apart
    u_slave.beat_gap_min = 5;
    u_slave.beat_gap_max = 60;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      start_read(tracker_t'(t), pool[t%8], t % 3 == 0, (t % 5 == 4) ? 3 : 0);
    end
    drain("cut-through, beats apart");

    // Data link credits withheld while data arrives
    u_slave.beat_gap_max = 10;
    hold_dat_credits = 1'b1;
    repeat (30) @(negedge clk);
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      start_read(tracker_t'(t), pool[t%8], t % 2 == 0, 0);
    end
    repeat (400) @(negedge clk);
    if (dat_flits > dat_credit_given) fail("data flits sent while credits were withheld");
    hold_dat_credits = 1'b0;
    drain("cut-through, credits withheld");
    check_phase("cut-through");
  endtask

  // With entries free, lane E allocates every cycle while the side port
  // takes reservations beside it
  task automatic test_flush_rate();
    int reservations_before;
    default_knobs();
    set_pool(8);
    cut_pct = 0;
    lane_e_take_pct = 100;
    rsv_cancel_pct = 0;
    alloc_cycles.delete();
    reservations_before = rsv_grants;
    for (int i = 0; i < 8; i++) queue_flush(pool[i]);
    for (int i = 0; i < 3; i++) queue_reservation(pool[i], 1'b0);
    repeat (12) @(negedge clk);
    if (alloc_cycles.size() != 8 || alloc_cycles[7] - alloc_cycles[0] != 7) begin
      fail($sformatf("8 flushes allocated in %0d cycles", alloc_cycles[$] - alloc_cycles[0] + 1));
    end
    if (rsv_grants - reservations_before != 3) fail("reservations held back by flushes");
    drain("flush rate");
    check_phase("flush rate");
  endtask

  // Flushes and reservations both keep getting entries from a full buffer
  task automatic test_entry_fairness();
    int flushes_before;
    int reservations_before;
    int lane_e_share;
    int side_share;
    int starved_cycles;
    default_knobs();
    set_pool(8);
    cut_pct = 0;
    lane_e_take_pct = 100;
    rsv_max = WB_ENTRIES;
    rsv_cancel_pct = 0;
    rsv_delay_max = 2;
    u_slave.aw_ready_pct = 100;
    u_slave.w_ready_pct = 100;
    u_slave.b_valid_pct = 100;
    u_slave.latency_min = 60;
    u_slave.latency_max = 60;
    flushes_before = lane_e_grants;
    reservations_before = rsv_grants;
    starved_cycles = 0;
    repeat (3000) begin
      @(negedge clk);
      if (flush_line_q.size() < 4) queue_flush(pool[$urandom_range(7)]);
      if (rsv_req_q.size() == 0 && rsv_active < WB_ENTRIES) begin
        queue_reservation(pool[$urandom_range(7)], 1'b0);
      end
      if (!wb_free_valid && !wb_rsv_ready) starved_cycles++;
    end
    lane_e_share = lane_e_grants - flushes_before;
    side_share   = rsv_grants - reservations_before;
    $display("entry fairness: %0d flushes, %0d reservations, %0d cycles with no entry free",
             lane_e_share, side_share, starved_cycles);
    if (starved_cycles < 1000) fail("the buffer never ran short of entries");
    if (lane_e_share * 3 < side_share || side_share * 3 < lane_e_share) begin
      fail($sformatf("entries shared %0d to %0d", lane_e_share, side_share));
    end
    drain("entry fairness");
    check_phase("entry fairness");
  endtask

  function automatic line_data_t set_value(line_data_t data, int word, bit wide,
                                           logic [63:0] value);
    line_data_t result;
    result = data;
    for (int i = 0; i < (wide ? 64 : 32); i++) result[word*32+i] = value[i];
    return result;
  endfunction

  // One atomic case: variant 0 has random values (a compare-swap misses),
  // 1 compares equal, 2 puts all ones at the offset (an add wraps, and a
  // compare-swap matches only in the low half), 3 carries from the low half
  // of an 8-byte add into the high half
  task automatic atomic_case(tracker_t t, atomic_op_e op, bit wide, int word, int variant);
    atomic_args_t args;
    line_data_t   data;
    data = random_line_data();
    args.op = op;
    args.wide = wide;
    args.word = 4'(word);
    args.operand = {$urandom(), $urandom()};
    args.compare = {$urandom(), $urandom()};
    case (variant)
      1: begin
        args.compare = value_at(data, args);
        if (!wide) args.compare[63:32] = $urandom();
      end
      2: begin
        data = set_value(data, word, wide, '1);
        args.operand = 64'd3;
        args.compare = '1;
        if (wide) args.compare[63:32] = 32'h1234_5678;
      end
      3: begin
        data = set_value(data, word, wide, 64'h0000_0001_ffff_ffff);
        args.operand = 64'd1;
      end
      default: ;
    endcase
    start_atomic_copy(t, pool[int'(t)%pool_size], args, data, 1'b1);
  endtask

  // Every op and size at offsets in both beats, both ends of each beat
  task automatic test_atomics();
    int words[4];
    int t;
    default_knobs();
    set_pool(8);
    t = 0;
    for (int op = 0; op < 3; op++) begin
      for (int wide = 0; wide < 2; wide++) begin
        words = wide ? '{0, 6, 8, 14} : '{0, 7, 8, 15};
        foreach (words[w]) begin
          for (int variant = 0; variant < (wide ? 4 : 3); variant++) begin
            while (trackers[t].state != T_IDLE || trackers[t].links != 0) @(negedge clk);
            atomic_case(tracker_t'(t), atomic_op_e'(op), wide[0], words[w], variant);
            t = (t + 1) % NUM_TRACKERS;
          end
        end
      end
    end
    drain("atomics");
    check_phase("atomics");
  endtask

  // Operands written at allocation are read at a much later copy, while
  // other allocations write other rows, and the trackers are then reused
  task automatic test_operand_reuse();
    default_knobs();
    set_pool(8);
    for (int round = 0; round < 3; round++) begin
      hold_copies = 1'b1;
      for (int t = 0; t < NUM_TRACKERS; t++) start_random_atomic(tracker_t'(t), pool[t%8]);
      repeat (NUM_TRACKERS + 40) @(negedge clk);
      for (int t = 0; t < NUM_TRACKERS; t++)
      queue_alloc(tracker_t'(t), random_other_op(), junk_args());
      repeat (NUM_TRACKERS + 40) @(negedge clk);
      hold_copies = 1'b0;
      drain("operand reuse");
    end
    check_phase("operand reuse");
  endtask

  // I/O merges, partial and full, with and without data in the slot
  task automatic test_io_merge();
    int t;
    default_knobs();
    set_pool(4);
    t = 0;
    for (int i = 0; i < 64; i++) begin
      while (trackers[t].state != T_IDLE || trackers[t].links != 0 || !start_io_write(
          tracker_t'(t), pool[i%4], i[0], i[2:1] == 2'b11
      )) begin
        @(negedge clk);
      end
      t = (t + 1) % NUM_TRACKERS;
    end
    drain("I/O merge");
    check_phase("I/O merge");
  endtask

  // I/O reads go to the bridge without data-link credits, from the slot or
  // cut through from memory
  task automatic test_io_read();
    int flits_before;
    default_knobs();
    set_pool(8);
    io_read_pct = 100;
    cut_pct = 50;
    upgraded_pct = 0;
    hold_dat_credits = 1'b1;
    repeat (30) @(negedge clk);
    flits_before = dat_flits;
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < IO_TXNS; i++) begin
        start_read(tracker_t'((round * IO_TXNS + i) % NUM_TRACKERS), pool[i], i[0], 0);
      end
      last_progress = cycle;
      while (!all_idle()) begin
        @(negedge clk);
        if (cycle - last_progress > STALL_LIMIT) $fatal(1, "I/O reads stuck without credits");
      end
    end
    if (dat_flits != flits_before) fail("I/O reads used the data link");
    hold_dat_credits = 1'b0;
    drain("I/O read");
    check_phase("I/O read");
  endtask

  function automatic int flush_entries();
    int count;
    count = 0;
    foreach (writes[i]) if (!writes[i].copy && !writes[i].reserved) count++;
    return count;
  endfunction

  task automatic wait_state(tracker_t t, tracker_state_e state);
    longint start;
    start = cycle;
    while (trackers[t].state != state) begin
      @(negedge clk);
      if (cycle - start > STALL_LIMIT) $fatal(1, "tracker %0d never reached state %0d", t, state);
    end
  endtask

  task automatic wait_b_done(int entry);
    longint start;
    start = cycle;
    while (stash_held.exists(entry) && !stash_held[entry].b_done) begin
      @(negedge clk);
      if (cycle - start > STALL_LIMIT) $fatal(1, "entry %0d never got its B", entry);
    end
  endtask

  // With AW held, flushes take every entry that is free. We expect the
  // given number to be allocated and no more.
  task automatic expect_free_entries(string when, int expected);
    for (int i = 0; i < WB_ENTRIES + 2; i++) queue_flush(pool[i%8]);
    repeat (150) @(negedge clk);
    if (flush_entries() != expected || wb_free_valid) begin
      fail($sformatf("%s: %0d entries taken by flushes, expected %0d", when, flush_entries(),
                     expected));
    end
  endtask

  // The entry of a stashed write outlives its B until the stash ends, by a
  // decline or by the fill's read, and then frees
  task automatic test_stash_release();
    int entry;
    default_knobs();
    set_pool(8);
    cut_pct = 0;
    u_slave.latency_min = 5;
    u_slave.latency_max = 10;

    // B before the decline
    start_stash_copy(tracker_t'(0), pool[0]);
    wait_state(tracker_t'(0), T_STASH);
    entry = trackers[0].stash_entry;
    wait_b_done(entry);
    u_slave.hold_aw = 1'b1;
    expect_free_entries("B before the decline", WB_ENTRIES - 1);
    decline_stash(tracker_t'(0));
    repeat (20) @(negedge clk);
    if (flush_entries() != WB_ENTRIES || find_entry(entry) < 0) begin
      fail($sformatf("declined entry %0d not free after its B", entry));
    end
    u_slave.hold_aw = 1'b0;
    drain("stash, B before the decline");

    // Decline before B: the entry stays in use until its B
    u_slave.hold_b = 1'b1;
    start_stash_copy(tracker_t'(1), pool[1]);
    wait_state(tracker_t'(1), T_STASH);
    entry = trackers[1].stash_entry;
    decline_stash(tracker_t'(1));
    repeat (60) @(negedge clk);
    if (find_entry(entry) < 0 || !stash_held.exists(entry)) begin
      fail($sformatf("declined entry %0d left before its B", entry));
    end
    u_slave.hold_b = 1'b0;
    drain("stash, decline before B");
    u_slave.hold_aw = 1'b1;
    expect_free_entries("after a decline before B", WB_ENTRIES);
    u_slave.hold_aw = 1'b0;
    drain("stash, decline before B, refill");

    // Fill read before B
    u_slave.hold_b = 1'b1;
    start_stash_copy(tracker_t'(2), pool[2]);
    wait_state(tracker_t'(2), T_STASH);
    entry = trackers[2].stash_entry;
    push_stash_fill(tracker_t'(2), 1'b1);
    wait_state(tracker_t'(2), T_IDLE);
    repeat (40) @(negedge clk);
    if (find_entry(entry) < 0 || !stash_held.exists(entry) || !stash_held[entry].ended) begin
      fail($sformatf("entry %0d of a stash read before B left early", entry));
    end
    u_slave.hold_b = 1'b0;
    drain("stash, fill before B");
    u_slave.hold_aw = 1'b1;
    expect_free_entries("after a fill before B", WB_ENTRIES);
    u_slave.hold_aw = 1'b0;
    drain("stash, fill before B, refill");

    // Fill read after B, with the rest of the buffer full
    start_stash_io_write(tracker_t'(3), pool[3], 1'b0);
    wait_state(tracker_t'(3), T_STASH);
    entry = trackers[3].stash_entry;
    wait_b_done(entry);
    u_slave.hold_aw = 1'b1;
    expect_free_entries("B before the fill", WB_ENTRIES - 1);
    push_stash_fill(tracker_t'(3), 1'b1);
    wait_state(tracker_t'(3), T_IDLE);
    repeat (20) @(negedge clk);
    if (flush_entries() != WB_ENTRIES || find_entry(entry) < 0) begin
      fail($sformatf("entry %0d not free after its B and its fill", entry));
    end
    u_slave.hold_aw = 1'b0;
    drain("stash, B before the fill");
    check_phase("stash release");
  endtask

  // A backlog of complete write-backs behind a held AW channel, which keeps
  // the W engine reading the buffer on every cycle once AW is let go
  task automatic build_w_backlog();
    u_slave.hold_aw = 1'b1;
    for (int i = 0; i < WB_ENTRIES; i++) queue_flush(random_line());
    repeat (WB_ENTRIES + 20) @(negedge clk);
    while (wb_beat_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Stash fills and AXI W share the buffer's read port one line at a time,
  // by turns while both wait
  task automatic test_stash_port();
    int fills_before;
    int w_before;
    int grants;
    longint start;
    default_knobs();
    set_pool(8);
    cut_pct = 0;
    credit_delay_max = 0;
    lane_e_take_pct = 100;
    u_slave.aw_ready_pct = 100;
    u_slave.w_ready_pct = 100;
    u_slave.b_valid_pct = 100;
    u_slave.latency_min = 2;
    u_slave.latency_max = 4;
    for (int t = 0; t < 4; t++) start_stash_copy(tracker_t'(t), pool[t]);
    for (int t = 0; t < 4; t++) wait_state(tracker_t'(t), T_STASH);

    build_w_backlog();
    u_slave.hold_aw = 1'b0;
    flush_flood = 1'b1;
    repeat (4) @(negedge clk);
    fills_before = stash_fills;
    w_before = w_beats;
    start = cycle;
    for (int t = 0; t < 4; t++) push_stash_fill(tracker_t'(t), 1'b1);
    while (stash_fills - fills_before != 4 && cycle - start < 200) @(negedge clk);
    grants = stash_fills - fills_before;
    $display("stash port: %0d stash fills and %0d W beats in %0d cycles, %0d asks refused",
             grants, w_beats - w_before, cycle - start, stash_refused);
    if (grants != 4 || cycle - start > 40) begin
      fail($sformatf("%0d stash fills read in %0d cycles under W pressure", grants, cycle - start));
    end
    if (w_beats - w_before < 2 * (grants - 1)) begin
      fail($sformatf("W got %0d beats beside %0d stash fills", w_beats - w_before, grants));
    end
    flush_flood = 1'b0;
    drain("stash port");
    check_phase("stash port");
  endtask

  // Stash fills in the router: held without two credits, named at send,
  // and never holding the link idle while another fill could go
  task automatic test_stash_router();
    int usable;
    int asks_before;
    int names_before;
    int count;
    longint first;
    default_knobs();
    set_pool(8);
    cut_pct = 0;
    credit_delay_max = 0;
    upgraded_pct = 0;

    // Use up the credits in hand with ordinary fills, then withhold them
    hold_dat_credits = 1'b1;
    usable = dat_credit_given - 2 * dat_starts;
    for (int i = 0; i < usable / 2; i++) begin
      tracker_t t;
      t = tracker_t'(4 + i);
      trackers[t].line = pool[i%8];
      queue_link(t, random_line_data());
    end
    while (link_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    for (int i = 0; i < usable / 2; i++) begin
      push_comp(tracker_t'(4 + i), COMP_FILL, 1'b0);
      trackers[4+i].state = T_COMP;
    end
    for (int i = 0; i < usable / 2; i++) wait_state(tracker_t'(4 + i), T_IDLE);
    if (dat_credit_given - 2 * dat_starts > 1) fail("credits left after the fills");

    name_offer = 1'b1;
    name_value = done_ack_t'(1);
    start_stash_copy(tracker_t'(0), pool[0]);
    wait_state(tracker_t'(0), T_STASH);
    for (int i = 0; i < 8; i++) queue_flush(pool[i]);
    asks_before = stash_asks;
    names_before = name_sends;
    push_stash_fill(tracker_t'(0), 1'b0);
    repeat (200) @(negedge clk);
    if (trackers[0].state != T_COMP || stash_asks != asks_before) begin
      fail("stash fill asked for the read port with no credits");
    end
    if (flush_entries() != 0) fail("write-backs held up by a stash fill waiting for credits");
    dat_credit_extra = 1;
    repeat (60) @(negedge clk);
    if (trackers[0].state != T_COMP || stash_asks != asks_before) begin
      fail("stash fill asked for the read port with one credit");
    end
    dat_credit_extra = 1;
    repeat (20) @(negedge clk);
    if (trackers[0].state != T_IDLE) fail("stash fill not sent once two credits were in");
    if (name_sends - names_before != 1) fail("stash fill not named at send");
    hold_dat_credits = 1'b0;
    name_offer = 1'b0;
    drain("stash fill, credits withheld");

    // Ordinary fills keep the link full while stash fills wait for the port.
    // Whether an ask meets a W packet depends on the phase of the link
    // against the W engine, so we shift it by a cycle a round until asks
    // are refused.
    lane_e_take_pct = 100;
    u_slave.aw_ready_pct = 100;
    u_slave.w_ready_pct = 100;
    u_slave.b_valid_pct = 100;
    u_slave.latency_min = 2;
    u_slave.latency_max = 4;
    count = (NUM_TRACKERS - 4 < 12) ? NUM_TRACKERS - 4 : 12;
    asks_before = stash_refused;
    for (int round = 0; round < 8 && stash_refused == asks_before; round++) begin
      int busy;
      for (int t = 0; t < 3; t++) start_stash_copy(tracker_t'(t), pool[t]);
      for (int t = 0; t < 3; t++) wait_state(tracker_t'(t), T_STASH);
      for (int i = 0; i < count; i++) begin
        trackers[4+i].line = pool[i%8];
        queue_link(tracker_t'(4 + i), random_line_data());
      end
      while (link_q.size() != 0) @(negedge clk);
      build_w_backlog();
      u_slave.hold_aw = 1'b0;
      flush_flood = 1'b1;
      repeat (round) @(negedge clk);
      dat_first = -1;
      flit_cycles.delete();
      for (int i = 0; i < count; i++) begin
        push_comp(tracker_t'(4 + i), COMP_FILL, 1'b0);
        trackers[4+i].state = T_COMP;
        if (i % 4 == 1) push_stash_fill(tracker_t'(i / 4), 1'b1);
      end
      while (fills.num() != 0) @(negedge clk);
      first = dat_first;
      busy  = 0;
      foreach (flit_cycles[i]) if (flit_cycles[i] <= last_normal_beat) busy++;
      $display("stash router: round %0d, %0d ordinary and 3 stash fills, %0d asks refused, link busy %0d of %0d cycles up to the last ordinary fill",
               round, count, stash_refused - asks_before, busy, last_normal_beat - first + 1);
      if (busy != last_normal_beat - first + 1) begin
        fail("data link idle while an ordinary fill waited behind a stash fill");
      end
      flush_flood = 1'b0;
      drain("stash fills beside ordinary fills");
    end
    if (stash_refused == asks_before) fail("no stash fill was refused the port under W pressure");
    check_phase("stash router");
  endtask

  // After reset the fill has the first turn at the buffer's read port. The
  // first write-back waits behind a reservation of its line, and the stash
  // fill of it behind withheld data-link credits. The cancel and the credits
  // then let both go, a cycle further apart in each round, each from reset,
  // until the fill first asks in the cycle in which the entry's AW is first
  // offered, which is when W first waits for the port.
  task automatic test_stash_port_after_reset();
    bit met;
    met = 1'b0;
    for (int offset = -6; offset <= 6 && !met; offset++) begin
      default_knobs();
      set_pool(2);
      cut_pct = 0;
      hold_dat_credits = 1'b1;
      rsv_delay_min = 100_000;
      rsv_delay_max = 100_000;
      do_reset(5);
      bring_link_up(10);
      repeat (10) @(negedge clk);
      queue_reservation(pool[0], 1'b1);
      wait_reserved(1);
      start_stash_copy(tracker_t'(0), pool[0]);
      wait_state(tracker_t'(0), T_STASH);
      push_stash_fill(tracker_t'(0), 1'b1);
      repeat (20) @(negedge clk);
      if (first_ask_cycle >= 0 || first_aw_cycle >= 0) begin
        fail("stash fill or write-back went before the credits or the cancel");
      end

      for (int c = 0; c <= 12; c++) begin
        if (c == 6) rsv_open[0].due = cycle;
        if (c == 6 + offset) dat_credit_extra = 2;
        @(negedge clk);
      end
      for (int c = 0; c < 200 && (first_ask_cycle < 0 || first_aw_cycle < 0); c++) @(negedge clk);
      if (first_ask_cycle < 0 || first_aw_cycle < 0) fail("no stash fill request or no AW");
      $display(
          "stash port after reset: offset %0d, first request in cycle %0d (%s), first AW in cycle %0d",
          offset, first_ask_cycle, first_ask_granted ? "granted" : "refused", first_aw_cycle);
      if (first_ask_cycle == first_aw_cycle) begin
        met = 1'b1;
        if (!first_ask_granted) fail("W went ahead of the first stash fill after reset");
      end
      hold_dat_credits = 1'b0;
      drain("stash port after reset");
      check_phase("stash port after reset");
    end
    if (!met) fail("no round put the first stash fill request in the cycle of the first AW");
  endtask

  task automatic run_random(string phase, int cycles, int pool_lines, int stash = 0);
    default_knobs();
    set_pool(pool_lines);
    u_slave.ar_ready_pct = $urandom_range(30, 100);
    u_slave.aw_ready_pct = $urandom_range(30, 100);
    u_slave.w_ready_pct = $urandom_range(30, 100);
    u_slave.r_valid_pct = $urandom_range(30, 100);
    u_slave.b_valid_pct = $urandom_range(30, 100);
    u_slave.latency_max = $urandom_range(5, 120);
    credit_delay_max = $urandom_range(0, 8);
    traffic = 1'b1;
    stash_pct = stash;
    repeat (cycles) @(negedge clk);
    drain(phase);
    check_phase(phase);
  endtask

  task automatic run_errors();
    default_knobs();
    set_pool(6);
    u_slave.read_error_pct = 30;
    u_slave.write_error_pct = 30;
    traffic = 1'b1;
    repeat (3000) @(negedge clk);
    drain("errors");
    check_phase("errors");
  endtask

  // Every read and write answered with an error and responses back to back, so
  // read and write events meet at the error output and last read beats wait
  // behind a read event. Every event must still come out once.
  task automatic run_error_storm();
    default_knobs();
    set_pool(POOL_MAX);
    u_slave.read_error_pct = 100;
    u_slave.write_error_pct = 100;
    u_slave.r_valid_pct = 100;
    u_slave.b_valid_pct = 100;
    u_slave.latency_min = 20;
    u_slave.latency_max = 40;
    start_pct = 300;
    read_pct = 90;
    flush_pct = 200;
    held_last_beats = 0;
    traffic = 1'b1;
    repeat (12000) @(negedge clk);
    drain("error storm");
    check_phase("error storm");
    $display("error storm: cycles with a last read beat held %0d", held_last_beats);
    if (held_last_beats == 0) fail("error storm: no last read beat waited for its event");
  endtask

  // Reset in mid-traffic, then a read offered in the first cycle after it
  task automatic test_reset();
    default_knobs();
    set_pool(6);
    traffic = 1'b1;
    repeat (1500) @(negedge clk);
    traffic = 1'b0;
    rst_n   <= 1'b0;
    link_up <= 1'b0;
    repeat (3) @(posedge clk);
    reset_reference();
    start_read(tracker_t'(0), random_line(), 1'b1, 0);
    start_read(tracker_t'(1), random_line(), 1'b0, 0);
    queue_flush(random_line());
    queue_reservation(random_line(), 1'b0);
    @(negedge clk);
    rst_n <= 1'b1;
    // The partners come back with the fewest credits that still move a packet
    rsp_credit_init = 1;
    dat_credit_init = 2;
    bring_link_up(5);
    drain("reset");
    check_phase("reset");
    run_random("after reset, one packet of credit", 5000, 6);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mem: seed %0d, %0d trackers", seed, NUM_TRACKERS);
    cycle = 0;
    errors = 0;
    rsp_credit_init = 4;
    dat_credit_init = 8;
    default_knobs();
    rst_n = 1'b0;
    do_reset(5);
    bring_link_up(10);

    test_read_after_write();
    test_read_ahead_of_write();
    test_write_after_write();
    test_drop();
    test_buffer_full();
    test_reserve_when_full();
    test_axi_write_limit();
    test_fill_order();
    test_fill_rate();
    test_read_rate();
    test_reservation();
    test_second_packet();
    test_cancel_after_data();
    test_flush_rate();
    test_cut_through();
    test_entry_fairness();
    test_atomics();
    test_operand_reuse();
    test_io_merge();
    test_io_read();
    test_stash_release();
    test_stash_port();
    test_stash_router();
    test_stash_port_after_reset();
    run_random("random small pool", 40_000, 4);
    run_random("random large pool", 40_000, POOL_MAX);
    run_random("random with stashes", 30_000, 8, 25);
    run_errors();
    test_reset();
    run_error_storm();

    $display("stashes: %0d fills, %0d declines", stash_fills, stash_declines);
    if (stash_fills == 0 || stash_declines == 0) fail("no stash fill or decline");
    if (atomics_done == 0 || io_writes_done == 0 || io_reads_checked == 0 || spec_drops == 0) begin
      fail($sformatf(
           "traffic missed a kind: %0d atomics, %0d I/O writes, %0d I/O reads, %0d drops",
           atomics_done,
           io_writes_done,
           io_reads_checked,
           spec_drops
           ));
    end
    if (errors != 0) $fatal(1, "tb_mem: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
