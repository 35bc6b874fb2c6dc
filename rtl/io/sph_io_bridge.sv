// AXI4 slave for I/O masters. Every supported access becomes one home
// transaction on its line, and anything else is answered SLVERR without reaching
// the home. Accesses live in IO_TXNS entries whose wait vectors, taken at
// allocation, keep one transaction per line, same-ID writes one at a time and
// the responses of each ID in order. A write's stash hint is taken with its
// address and travels in its entry to the home. The address holding registers
// are in sph_io_bridge_addr.
module sph_io_bridge
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // AXI4 slave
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

    input logic stash_enable_i,

    // Home transactions
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output trk_req_t req_o,

    // Read data from the router
    input logic                 rd_valid_i,
    input logic  [IO_TXN_W-1:0] rd_txn_i,
    input logic                 rd_beat_i,
    input data_t                rd_data_i,

    // Write done from the engine
    input logic done_valid_i,
    input txn_t done_txn_i,

    // Merge read by the data path
    input  logic     [IO_TXN_W-1:0] line_txn_i,
    output io_line_t                line_o,

    output logic       err_valid_o,
    output err_event_t err_o
);

  `include "sph_assert.svh"

  // The one-hot grants and FIFO status are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned LANE_W = $clog2(AXI_STRB_W);

  typedef logic [LINE_OFFSET_W-1:0] offset_t;
  typedef logic [IO_TXN_W-1:0] entry_t;
  typedef logic [IO_TXNS-1:0] entry_vec_t;
  typedef logic [BEATS_PER_LINE-1:0][AXI_STRB_W-1:0] line_strobe_t;

  typedef enum logic [2:0] {
    TXN_FREE    = 3'd0,
    TXN_GATHER  = 3'd1,
    TXN_QUEUED  = 3'd2,
    TXN_HOME    = 3'd3,
    TXN_RESPOND = 3'd4
  } txn_state_e;

  // Beat geometry
  function automatic offset_t size_mask(logic [2:0] size);
    return ~(offset_t'('1) << size);
  endfunction

  function automatic offset_t next_offset(offset_t offset, logic [2:0] size);
    return (offset & ~size_mask(size)) + (offset_t'(1) << size);
  endfunction

  function automatic logic [AXI_STRB_W-1:0] beat_lanes(logic [LANE_W-1:0] first, logic [2:0] size);
    logic [AXI_STRB_W-1:0] lanes;
    logic [LANE_W-1:0] last;
    last = first | ~(LANE_W'('1) << size);
    for (int k = 0; k < AXI_STRB_W; k++) begin
      lanes[k] = LANE_W'(k) >= first && LANE_W'(k) <= last;
    end
    return lanes;
  endfunction

  // Entries
  txn_state_e state_q[IO_TXNS];
  txn_state_e state_d[IO_TXNS];
  logic [IO_ID_W-1:0] id_q[IO_TXNS];
  logic write_q[IO_TXNS];
  logic refused_q[IO_TXNS];
  logic stash_q[IO_TXNS];
  agent_t stash_target_q[IO_TXNS];
  line_addr_t line_q[IO_TXNS];
  logic [2:0] size_q[IO_TXNS];
  offset_t offset_q[IO_TXNS];
  offset_t offset_d[IO_TXNS];
  logic [7:0] beats_q[IO_TXNS];
  logic [7:0] beats_d[IO_TXNS];
  entry_vec_t issue_wait_q[IO_TXNS];
  entry_vec_t issue_wait_d[IO_TXNS];
  entry_vec_t order_wait_q[IO_TXNS];
  entry_vec_t order_wait_d[IO_TXNS];

  // Line buffers. These are flops rather than a RAM because the data path
  // reads a whole line combinationally during its merge.
  data_t [BEATS_PER_LINE-1:0] data_q[IO_TXNS];
  line_strobe_t strobe_q[IO_TXNS];

  logic req_valid_q, req_valid_d;
  trk_req_t req_q, req_d;

  logic rvalid_q, rvalid_d;
  logic [IO_ID_W-1:0] rid_q, rid_d;
  data_t rdata_q, rdata_d;
  logic [1:0] rresp_q, rresp_d;
  logic rlast_q, rlast_d;
  logic r_busy_q, r_busy_d;
  entry_t r_entry_q, r_entry_d;

  logic bvalid_q, bvalid_d;
  logic [IO_ID_W-1:0] bid_q, bid_d;
  logic [1:0] bresp_q, bresp_d;

  logic err_valid_q;
  err_event_t err_q;

  // Allocation
  entry_vec_t free_vec;
  logic free_any;
  entry_t alloc_entry;
  logic aw_take;
  logic alloc;
  logic [IO_ID_W-1:0] alloc_id;
  offset_t alloc_offset;
  logic [7:0] alloc_len;
  logic [2:0] alloc_size;
  logic alloc_refused;
  line_addr_t alloc_line;
  logic alloc_stash;
  agent_t alloc_stash_target;
  logic alloc_stash_error;
  entry_vec_t alloc_issue_wait;
  entry_vec_t alloc_order_wait;

  // Entry events
  entry_vec_t home_active;
  entry_vec_t home_end;
  entry_vec_t freeing;

  // W
  logic w_empty;
  entry_t w_entry;
  logic w_beat;
  logic w_last;
  logic w_half;
  logic [AXI_STRB_W-1:0] w_lanes;
  logic [AXI_STRB_W-1:0] w_enable;

  // Issue
  entry_vec_t issue_ready;
  entry_t issue_entry;
  logic issue_any;
  logic issue_load;

  // R
  entry_vec_t r_ready;
  entry_t r_pick;
  logic r_pick_any;
  entry_t r_entry;
  logic r_step;
  logic r_start;
  logic r_last;

  // B
  entry_vec_t b_ready;
  entry_t b_pick;
  logic b_pick_any;
  logic b_step;

  // Address channels
  sph_io_bridge_addr u_addr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .link_up_i           (link_up_i),
      .s_axi_awid_i        (s_axi_awid_i),
      .s_axi_awaddr_i      (s_axi_awaddr_i),
      .s_axi_awlen_i       (s_axi_awlen_i),
      .s_axi_awsize_i      (s_axi_awsize_i),
      .s_axi_awburst_i     (s_axi_awburst_i),
      .s_axi_awuser_i      (s_axi_awuser_i),
      .s_axi_awvalid_i     (s_axi_awvalid_i),
      .s_axi_awready_o     (s_axi_awready_o),
      .s_axi_arid_i        (s_axi_arid_i),
      .s_axi_araddr_i      (s_axi_araddr_i),
      .s_axi_arlen_i       (s_axi_arlen_i),
      .s_axi_arsize_i      (s_axi_arsize_i),
      .s_axi_arburst_i     (s_axi_arburst_i),
      .s_axi_arvalid_i     (s_axi_arvalid_i),
      .s_axi_arready_o     (s_axi_arready_o),
      .stash_enable_i      (stash_enable_i),
      .free_any_i          (free_any),
      .alloc_o             (alloc),
      .alloc_write_o       (aw_take),
      .alloc_id_o          (alloc_id),
      .alloc_offset_o      (alloc_offset),
      .alloc_len_o         (alloc_len),
      .alloc_size_o        (alloc_size),
      .alloc_refused_o     (alloc_refused),
      .alloc_line_o        (alloc_line),
      .alloc_stash_o       (alloc_stash),
      .alloc_stash_target_o(alloc_stash_target),
      .alloc_stash_error_o (alloc_stash_error)
  );

  // Free entry, lowest first
  always_comb begin
    free_vec = '0;
    alloc_entry = '0;
    for (int e = IO_TXNS - 1; e >= 0; e--) begin
      free_vec[e] = state_q[e] == TXN_FREE;
      if (free_vec[e]) begin
        alloc_entry = entry_t'(e);
      end
    end
  end

  assign free_any = free_vec != '0;

  // Entry events
  always_comb begin
    for (int e = 0; e < IO_TXNS; e++) begin
      home_active[e] = !refused_q[e] &&
          (state_q[e] == TXN_GATHER || state_q[e] == TXN_QUEUED || state_q[e] == TXN_HOME);
      home_end[e] = (rd_valid_i && rd_beat_i && rd_txn_i == entry_t'(e)) ||
          (done_valid_i && done_txn_i == txn_t'(e));
    end
  end

  // Wait vectors of a new entry. A supported access waits for every older
  // transaction on its line, and a write also for every older write of its
  // ID. Responses wait for every older access of the same kind and ID.
  always_comb begin
    for (int j = 0; j < IO_TXNS; j++) begin
      alloc_issue_wait[j] = !alloc_refused && home_active[j] && !home_end[j] &&
          (line_q[j] == alloc_line || (aw_take && write_q[j] && id_q[j] == alloc_id));
      alloc_order_wait[j] = state_q[j] != TXN_FREE && !freeing[j] && write_q[j] == aw_take &&
          id_q[j] == alloc_id;
    end
  end

  // W beats, in AW order
  sph_fifo #(
      .WIDTH(IO_TXN_W),
      .DEPTH(IO_TXNS)
  ) u_w_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_take),
      .data_i (alloc_entry),
      .full_o (),
      .pop_i  (w_beat && w_last),
      .data_o (w_entry),
      .empty_o(w_empty),
      .count_o()
  );

  assign s_axi_wready_o = link_up_i && !w_empty;
  assign w_beat = s_axi_wvalid_i && s_axi_wready_o;
  assign w_last = beats_q[w_entry] == '0;
  assign w_half = offset_q[w_entry][LINE_OFFSET_W-1];
  assign w_lanes = beat_lanes(offset_q[w_entry][LANE_W-1:0], size_q[w_entry]);
  assign w_enable = refused_q[w_entry] ? '0 : s_axi_wstrb_i & w_lanes;

  // Issue to the home
  always_comb begin
    for (int e = 0; e < IO_TXNS; e++) begin
      issue_ready[e] = state_q[e] == TXN_QUEUED && issue_wait_q[e] == '0;
    end
  end

  assign issue_load = issue_any && (!req_valid_q || req_ready_i);

  sph_rr_arb #(
      .N(IO_TXNS)
  ) u_issue_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (issue_ready),
      .update_i     (issue_load),
      .grant_o      (),
      .grant_index_o(issue_entry),
      .grant_valid_o(issue_any)
  );

  always_comb begin
    req_valid_d = req_valid_q && !req_ready_i;
    req_d = req_q;
    if (issue_load) begin
      req_valid_d = 1'b1;
      req_d = '0;
      req_d.op = write_q[issue_entry] ? HOP_IO_WRITE : HOP_IO_READ;
      req_d.txn = txn_t'(issue_entry);
      req_d.line = line_q[issue_entry];
      req_d.io_full = write_q[issue_entry] && &strobe_q[issue_entry];
      req_d.stash = stash_q[issue_entry];
      req_d.stash_target = stash_target_q[issue_entry];
    end
  end

  // R, one access at a time so that its beats stay together
  always_comb begin
    for (int e = 0; e < IO_TXNS; e++) begin
      r_ready[e] = state_q[e] == TXN_RESPOND && !write_q[e] && order_wait_q[e] == '0;
    end
  end

  sph_rr_arb #(
      .N(IO_TXNS)
  ) u_r_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (r_ready),
      .update_i     (r_start),
      .grant_o      (),
      .grant_index_o(r_pick),
      .grant_valid_o(r_pick_any)
  );

  assign r_entry = r_busy_q ? r_entry_q : r_pick;
  assign r_step  = (r_busy_q || r_pick_any) && (!rvalid_q || s_axi_rready_i);
  assign r_start = r_step && !r_busy_q;
  assign r_last  = beats_q[r_entry] == '0;

  always_comb begin
    rvalid_d = rvalid_q && !s_axi_rready_i;
    rid_d = rid_q;
    rdata_d = rdata_q;
    rresp_d = rresp_q;
    rlast_d = rlast_q;
    r_busy_d = r_busy_q;
    r_entry_d = r_entry_q;
    if (r_step) begin
      rvalid_d = 1'b1;
      rid_d = id_q[r_entry];
      rdata_d = refused_q[r_entry] ? '0 : data_q[r_entry][offset_q[r_entry][LINE_OFFSET_W-1]];
      rresp_d = refused_q[r_entry] ? RESP_SLVERR : RESP_OKAY;
      rlast_d = r_last;
      r_busy_d = !r_last;
      r_entry_d = r_entry;
    end
  end

  // B
  always_comb begin
    for (int e = 0; e < IO_TXNS; e++) begin
      b_ready[e] = state_q[e] == TXN_RESPOND && write_q[e] && order_wait_q[e] == '0;
    end
  end

  sph_rr_arb #(
      .N(IO_TXNS)
  ) u_b_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (b_ready),
      .update_i     (b_step),
      .grant_o      (),
      .grant_index_o(b_pick),
      .grant_valid_o(b_pick_any)
  );

  assign b_step = b_pick_any && (!bvalid_q || s_axi_bready_i);

  always_comb begin
    bvalid_d = bvalid_q && !s_axi_bready_i;
    bid_d = bid_q;
    bresp_d = bresp_q;
    if (b_step) begin
      bvalid_d = 1'b1;
      bid_d = id_q[b_pick];
      bresp_d = refused_q[b_pick] ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // An entry frees once its last response is in the output register
  always_comb begin
    freeing = '0;
    if (r_step && r_last) begin
      freeing[r_entry] = 1'b1;
    end
    if (b_step) begin
      freeing[b_pick] = 1'b1;
    end
  end

  // Entry state
  always_comb begin
    for (int e = 0; e < IO_TXNS; e++) begin
      state_d[e] = state_q[e];
      offset_d[e] = offset_q[e];
      beats_d[e] = beats_q[e];
      issue_wait_d[e] = issue_wait_q[e] & ~home_end;
      order_wait_d[e] = order_wait_q[e] & ~freeing;

      if (alloc && alloc_entry == entry_t'(e)) begin
        if (aw_take) begin
          state_d[e] = TXN_GATHER;
        end else if (alloc_refused) begin
          state_d[e] = TXN_RESPOND;
        end else begin
          state_d[e] = TXN_QUEUED;
        end
        offset_d[e] = alloc_offset;
        beats_d[e] = alloc_len;
        issue_wait_d[e] = alloc_issue_wait;
        order_wait_d[e] = alloc_order_wait;
      end

      if (w_beat && w_entry == entry_t'(e)) begin
        offset_d[e] = next_offset(offset_q[e], size_q[e]);
        beats_d[e]  = beats_q[e] - 1'b1;
        if (w_last) begin
          state_d[e] = refused_q[e] ? TXN_RESPOND : TXN_QUEUED;
        end
      end

      if (issue_load && issue_entry == entry_t'(e)) begin
        state_d[e] = TXN_HOME;
      end

      if (home_end[e]) begin
        state_d[e] = TXN_RESPOND;
      end

      if (r_step && r_entry == entry_t'(e)) begin
        offset_d[e] = next_offset(offset_q[e], size_q[e]);
        beats_d[e]  = beats_q[e] - 1'b1;
      end

      if (freeing[e]) begin
        state_d[e] = TXN_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < IO_TXNS; e++) begin
        state_q[e] <= TXN_FREE;
        offset_q[e] <= '0;
        beats_q[e] <= '0;
        issue_wait_q[e] <= '0;
        order_wait_q[e] <= '0;
        id_q[e] <= '0;
        write_q[e] <= 1'b0;
        refused_q[e] <= 1'b0;
        stash_q[e] <= 1'b0;
        stash_target_q[e] <= '0;
        line_q[e] <= '0;
        size_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < IO_TXNS; e++) begin
        state_q[e] <= state_d[e];
        offset_q[e] <= offset_d[e];
        beats_q[e] <= beats_d[e];
        issue_wait_q[e] <= issue_wait_d[e];
        order_wait_q[e] <= order_wait_d[e];
        if (alloc && alloc_entry == entry_t'(e)) begin
          id_q[e] <= alloc_id;
          write_q[e] <= aw_take;
          refused_q[e] <= alloc_refused;
          stash_q[e] <= alloc_stash;
          stash_target_q[e] <= alloc_stash_target;
          line_q[e] <= alloc_line;
          size_q[e] <= alloc_size;
        end
      end
    end
  end

  // Line buffers
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < IO_TXNS; e++) begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        if (rd_valid_i && rd_txn_i == entry_t'(e) && rd_beat_i == b[0]) begin
          data_q[e][b] <= rd_data_i;
        end
        for (int k = 0; k < AXI_STRB_W; k++) begin
          if (w_beat && w_entry == entry_t'(e) && w_half == b[0] && w_enable[k]) begin
            data_q[e][b][8*k+:8] <= s_axi_wdata_i[8*k+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < IO_TXNS; e++) begin
        strobe_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < IO_TXNS; e++) begin
        if (aw_take && alloc_entry == entry_t'(e)) begin
          strobe_q[e] <= '0;
        end else if (w_beat && w_entry == entry_t'(e)) begin
          strobe_q[e][w_half] <= strobe_q[e][w_half] | w_enable;
        end
      end
    end
  end

  assign line_o.strobe = strobe_q[line_txn_i];
  assign line_o.data   = data_q[line_txn_i];

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      rvalid_q <= 1'b0;
      rid_q <= '0;
      rresp_q <= '0;
      rlast_q <= 1'b0;
      r_busy_q <= 1'b0;
      r_entry_q <= '0;
      bvalid_q <= 1'b0;
      bid_q <= '0;
      bresp_q <= '0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      req_q <= req_d;
      rvalid_q <= rvalid_d;
      rid_q <= rid_d;
      rresp_q <= rresp_d;
      rlast_q <= rlast_d;
      r_busy_q <= r_busy_d;
      r_entry_q <= r_entry_d;
      bvalid_q <= bvalid_d;
      bid_q <= bid_d;
      bresp_q <= bresp_d;
      err_valid_q <= alloc && (alloc_refused || alloc_stash_error);
      if (alloc && (alloc_refused || alloc_stash_error)) begin
        err_q <= '{
            class_: ERR_IO_UNSUPPORTED,
            set: line_index(alloc_line),
            way: '0,
            line: alloc_line,
            agent: '0
        };
      end
    end
  end

  // Read data is not reset; rvalid_q guards it
  always_ff @(posedge clk_i) begin
    rdata_q <= rdata_d;
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rid_o = rid_q;
  assign s_axi_rdata_o = rdata_q;
  assign s_axi_rresp_o = rresp_q;
  assign s_axi_rlast_o = rlast_q;
  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bid_o = bid_q;
  assign s_axi_bresp_o = bresp_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

`ifndef SYNTHESIS
  logic [$bits(s_axi_wdata_i)+$bits(s_axi_wstrb_i):0] w_in;
  logic [$bits(s_axi_bid_o)+$bits(s_axi_bresp_o)-1:0] b_out;
  logic [$bits(s_axi_rid_o)+$bits(s_axi_rdata_o)+$bits(s_axi_rresp_o):0] r_out;
  entry_t done_entry;

  assign w_in = {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i};
  assign b_out = {s_axi_bid_o, s_axi_bresp_o};
  assign r_out = {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o};
  assign done_entry = entry_t'(done_txn_i);
`endif

  // Handshakes
  `SPH_ASSERT_STABLE(w_stable_a, s_axi_wvalid_i, s_axi_wready_o, w_in, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(b_stable_a, s_axi_bvalid_o, s_axi_bready_i, b_out, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(r_stable_a, s_axi_rvalid_o, s_axi_rready_i, r_out, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(req_stable_a, req_valid_o, req_ready_i, req_o, clk_i, rst_ni)

  // Port rules
  `SPH_ASSERT(no_ready_before_link_a,
              !link_up_i |-> !(s_axi_awready_o || s_axi_wready_o || s_axi_arready_o), clk_i, rst_ni)
  `SPH_ASSERT(wlast_matches_len_a, w_beat |-> s_axi_wlast_i == w_last, clk_i, rst_ni)
  `SPH_ASSERT(rd_expected_a, rd_valid_i |-> state_q[rd_txn_i] == TXN_HOME && !write_q[rd_txn_i],
              clk_i, rst_ni)
  `SPH_ASSERT(done_in_range_a, done_valid_i |-> done_txn_i < txn_t'(IO_TXNS), clk_i, rst_ni)
  `SPH_ASSERT(done_expected_a,
              done_valid_i |-> state_q[done_entry] == TXN_HOME && write_q[done_entry], clk_i,
              rst_ni)
  `SPH_ASSERT(home_end_expected_a, (home_end & ~home_active) == '0, clk_i, rst_ni)
  `SPH_ASSERT(stash_on_write_a, alloc_stash |-> aw_take && !alloc_refused, clk_i, rst_ni)
  `SPH_ASSERT(stash_or_error_a, !(alloc_stash && alloc_stash_error), clk_i, rst_ni)
  // One access a cycle and one cause each, so every event is registered straight through
  `SPH_ASSERT(one_error_per_access_a, !(alloc && alloc_refused && alloc_stash_error), clk_i, rst_ni)
  `SPH_ASSERT(stash_target_in_range_a,
              req_valid_o && req_o.stash |-> int'(req_o.stash_target) < NUM_AGENTS, clk_i, rst_ni)

  // One home transaction per line, and one write per ID
  for (genvar i = 0; i < IO_TXNS; i++) begin : g_exclusive
    for (genvar j = i + 1; j < IO_TXNS; j++) begin : g_pair
      `SPH_ASSERT(one_per_line_a,
                  !(state_q[i] == TXN_HOME && state_q[j] == TXN_HOME && line_q[i] == line_q[j]),
                  clk_i, rst_ni)
      `SPH_ASSERT(one_write_per_id_a,
                  !(state_q[i] == TXN_HOME && state_q[j] == TXN_HOME && write_q[i] && write_q[j] &&
                    id_q[i] == id_q[j]),
                  clk_i, rst_ni)
    end
  end

`ifndef SYNTHESIS
  // Beat 0 of a read arrives before beat 1
  entry_vec_t rd_first_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_first_seen_q <= '0;
    end else if (rd_valid_i) begin
      rd_first_seen_q[rd_txn_i] <= !rd_beat_i;
    end
  end

  `SPH_ASSERT(rd_beat_order_a, rd_valid_i |-> rd_first_seen_q[rd_txn_i] == rd_beat_i, clk_i, rst_ni)
`endif

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
