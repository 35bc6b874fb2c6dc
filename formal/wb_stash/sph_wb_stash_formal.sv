// Proof top for the stash hold of the write-back buffer. A reference of every
// entry's use follows the ports, and the buffer must hold an entry exactly as
// long as the reference says: a stashed copy's entry until both its B and the
// end of its stash are in, a reservation until its cancel if no data has come
// by then, and every other entry until its B. No entry in use or with its
// write open is ever offered. Beats of packets that no entry asked for may
// name any entry in use, a cancel may name a reservation whose data is in or
// on AXI, and still every entry goes to AW at most once per use.
module sph_wb_stash_formal
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic alloc_valid_i,
    input logic alloc_line_i,
    input logic data_valid_i,
    input wb_t  data_entry_i,
    input logic stray_valid_i,
    input logic stray_beat_i,
    input logic mw_new_i,
    input logic mw_stash_i,
    input logic mw_line_i,
    input logic rsv_new_i,
    input logic rsv_line_i,
    input logic cancel_valid_i,
    input wb_t  cancel_entry_i,
    input logic copy_rd_ready_i,
    input logic copy_beat_valid_i,
    input logic awready_i,
    input logic wready_i,
    input logic bvalid_i,
    input wb_t  bid_i,
    input logic fill_rd_valid_i,
    input wb_t  fill_rd_entry_i,
    input logic stash_end_valid_i,
    input wb_t  stash_end_entry_i
);

  `include "sph_assert.svh"
  `include "sph_formal.svh"

  localparam int unsigned N = WB_ENTRIES;
  localparam int unsigned FLIGHT_READS = 2;

  typedef logic [N-1:0] wb_vec_t;

  `SPH_FORMAL_RESET_ONCE(clk_i, rst_ni)

  // Requests held until taken
  logic mw_valid_q;
  logic mw_stash_q;
  logic mw_line_q;
  logic rsv_valid_q;
  logic rsv_line_q;
  logic [1:0] copy_due_q;

  // Reference of each entry's use
  wb_vec_t used_q;
  wb_vec_t stash_q;
  wb_vec_t b_seen_q;
  wb_vec_t copy_q;
  wb_vec_t copied_q;
  wb_vec_t open_q;
  wb_vec_t beat0_q;
  wb_vec_t reserved_q;
  wb_vec_t rsv_use_q;
  wb_vec_t on_axi_q;
  wb_vec_t fill_q;
  wb_vec_t aw_sent_q;

  // Buffer ports
  logic free_valid;
  wb_t free_entry;
  logic alloc_valid;
  logic data_valid;
  logic data_beat;
  logic stray_valid;
  logic port_valid;
  logic port_beat;
  logic mw_ready;
  mem_wr_t mw;
  logic mw_done_valid;
  wb_t mw_done_entry;
  logic rsv_ready;
  wb_t side_entry;
  logic cancel_valid;
  logic stash_end_valid;
  logic fill_end_valid;
  wb_t fill_end_entry;
  logic copy_rd_valid;
  logic copy_data_valid;
  wb_vec_t stash_ready;
  wb_vec_t ready;
  wb_vec_t fill;
  logic issue;
  wb_vec_t issue_grant;
  logic ram_rd_en;
  wb_t ram_rd_entry;
  logic ram_rd_beat;
  data_t ram_rd_data;
  logic [AXI_STRB_W-1:0] ram_rd_strobe;
  wb_vec_t b_done;
  line_addr_t wb_line[N];
  line_addr_t flight_line[FLIGHT_READS];
  logic fill_rd_valid;
  logic fill_rd_ready;
  logic [AXI_ID_W-1:0] awid;
  logic awvalid;
  logic bvalid;
  logic bready;

  wb_vec_t wb_done;
  // verilator lint_off UNUSEDSIGNAL
  wb_vec_t wb_pending;
  // verilator lint_on UNUSEDSIGNAL

  // Legal requests only: data for entries that expect it, cancels of
  // reservations in use, B for writes on AXI, and stash ends and fill reads
  // of entries whose stashed copy is done and whose stash is still open
  function automatic logic stash_open(wb_t entry);
    return used_q[entry] && stash_q[entry] && copied_q[entry] && !fill_q[entry];
  endfunction

  assign alloc_valid = alloc_valid_i && free_valid;
  assign data_valid = data_valid_i && open_q[data_entry_i];
  assign data_beat = beat0_q[data_entry_i];

  // Beats that no entry asked for go to any entry whose B is not in, and the
  // first beat 1 that reaches an open entry completes it
  assign stray_valid = stray_valid_i && !data_valid && used_q[data_entry_i] &&
      !b_seen_q[data_entry_i];
  assign port_valid = data_valid || stray_valid;
  assign port_beat = data_valid ? data_beat : stray_beat_i;
  // A cancel may also name a reservation whose data is in, waiting for AW or
  // on AXI, as a slot's can after the ingress wrote snoop data that raced the
  // same agent's snoop-ack. It always comes before the entry's B.
  assign cancel_valid = cancel_valid_i && used_q[cancel_entry_i] && rsv_use_q[cancel_entry_i] &&
      !b_done[cancel_entry_i] && !(data_valid && data_entry_i == cancel_entry_i);
  assign copy_data_valid = copy_beat_valid_i && copy_due_q != '0;
  assign bvalid = bvalid_i && on_axi_q[bid_i];
  assign fill_rd_valid = fill_rd_valid_i && stash_open(fill_rd_entry_i);
  assign stash_end_valid = stash_end_valid_i && stash_open(
      stash_end_entry_i
  ) && !(fill_rd_valid && fill_rd_entry_i == stash_end_entry_i);

  assign mw = '{
          tracker: '0,
          line: line_addr_t'(mw_line_q),
          strobe: '1,
          modify: MODIFY_NONE,
          txn: '0,
          stash: mw_stash_q
      };

  always_comb begin
    for (int i = 0; i < FLIGHT_READS; i++) begin
      flight_line[i] = '0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sph_mem_wb u_wb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .wb_free_valid_o      (free_valid),
      .wb_free_entry_o      (free_entry),
      .wb_alloc_valid_i     (alloc_valid),
      .wb_alloc_line_i      (line_addr_t'(alloc_line_i)),
      .wb_data_valid_i      (port_valid),
      .wb_data_entry_i      (data_entry_i),
      .wb_data_beat_i       (port_beat),
      .wb_data_i            ('0),
      .mw_valid_i           (mw_valid_q),
      .mw_ready_o           (mw_ready),
      .mw_i                 (mw),
      .mw_done_valid_o      (mw_done_valid),
      .mw_done_tracker_o    (),
      .mw_done_entry_o      (mw_done_entry),
      .stash_end_valid_i    (stash_end_valid),
      .stash_end_entry_i    (stash_end_entry_i),
      .fill_end_valid_i     (fill_end_valid),
      .fill_end_entry_i     (fill_end_entry),
      .wb_rsv_valid_i       (rsv_valid_q),
      .wb_rsv_ready_o       (rsv_ready),
      .wb_rsv_line_i        (line_addr_t'(rsv_line_q)),
      .wb_rsv_entry_o       (side_entry),
      .wb_cancel_valid_i    (cancel_valid),
      .wb_cancel_entry_i    (cancel_entry_i),
      .dbuf_rd_valid_o      (copy_rd_valid),
      .dbuf_rd_ready_i      (copy_rd_ready_i),
      .dbuf_rd_slot_o       (),
      .dbuf_rd_modify_o     (),
      .dbuf_rd_txn_o        (),
      .dbuf_rd_strobe_o     (),
      .dbuf_rd_data_valid_i (copy_data_valid),
      .dbuf_rd_data_beat_i  (copy_due_q == 2'd1),
      .dbuf_rd_data_i       ('0),
      .dbuf_rd_data_strobe_i('1),
      .flight_line_i        (flight_line),
      .flight_valid_i       ('0),
      .ar_backlog_i         ('0),
      .ar_pop_i             (1'b0),
      .wb_line_o            (wb_line),
      .wb_pending_o         (wb_pending),
      .wb_done_o            (wb_done),
      .wb_ready_o           (ready),
      .wb_fill_o            (fill),
      .issue_i              (issue),
      .issue_grant_i        (issue_grant),
      .ram_rd_en_i          (ram_rd_en),
      .ram_rd_entry_i       (ram_rd_entry),
      .ram_rd_beat_i        (ram_rd_beat),
      .ram_rd_data_o        (ram_rd_data),
      .ram_rd_strobe_o      (ram_rd_strobe),
      .stash_ready_o        (stash_ready),
      .b_done_i             (b_done)
  );

  sph_mem_wb_issue u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (ready),
      .fill_i           (fill),
      .done_i           (wb_done),
      .line_i           (wb_line),
      .issue_o          (issue),
      .issue_grant_o    (issue_grant),
      .ram_rd_en_o      (ram_rd_en),
      .ram_rd_entry_o   (ram_rd_entry),
      .ram_rd_beat_o    (ram_rd_beat),
      .ram_rd_data_i    (ram_rd_data),
      .ram_rd_strobe_i  (ram_rd_strobe),
      .fill_rd_valid_i  (fill_rd_valid),
      .fill_rd_ready_o  (fill_rd_ready),
      .fill_rd_entry_i  (fill_rd_entry_i),
      .fill_data_valid_o(),
      .fill_data_beat_o (),
      .fill_data_o      (),
      .fill_end_valid_o (fill_end_valid),
      .fill_end_entry_o (fill_end_entry),
      .stash_ready_i    (stash_ready),
      .b_done_o         (b_done),
      .err_valid_o      (),
      .err_ready_i      (1'b1),
      .err_o            (),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (),
      .m_axi_awlen_o    (),
      .m_axi_awsize_o   (),
      .m_axi_awburst_o  (),
      .m_axi_awcache_o  (),
      .m_axi_awprot_o   (),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready_i),
      .m_axi_wdata_o    (),
      .m_axi_wstrb_o    (),
      .m_axi_wlast_o    (),
      .m_axi_wvalid_o   (),
      .m_axi_wready_i   (wready_i),
      .m_axi_bid_i      (AXI_ID_W'(bid_i)),
      .m_axi_bresp_i    (2'b00),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Requests and the copy's beats
  logic mw_take;
  logic rsv_take;

  assign mw_take  = mw_valid_q && mw_ready;
  assign rsv_take = rsv_valid_q && rsv_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mw_valid_q  <= 1'b0;
      mw_stash_q  <= 1'b0;
      mw_line_q   <= 1'b0;
      rsv_valid_q <= 1'b0;
      rsv_line_q  <= 1'b0;
      copy_due_q  <= '0;
    end else begin
      if (!mw_valid_q || mw_take) begin
        mw_valid_q <= mw_new_i;
        mw_stash_q <= mw_stash_i;
        mw_line_q  <= mw_line_i;
      end
      if (!rsv_valid_q || rsv_take) begin
        rsv_valid_q <= rsv_new_i;
        rsv_line_q  <= rsv_line_i;
      end
      if (copy_rd_valid && copy_rd_ready_i) begin
        copy_due_q <= 2'd2;
      end else if (copy_data_valid) begin
        copy_due_q <= copy_due_q - 1'b1;
      end
    end
  end

  // Reference. An entry in use frees at its B, a reservation also at a cancel
  // that comes before any beat 1, and a stashed copy once both its B and its
  // stash end are in.
  wb_vec_t end_now;
  wb_vec_t b_now;
  wb_vec_t used_d;
  wb_vec_t stash_d;
  wb_vec_t b_seen_d;

  always_comb begin
    end_now = '0;
    if (stash_end_valid) begin
      end_now[stash_end_entry_i] = 1'b1;
    end
    if (fill_end_valid) begin
      end_now[fill_end_entry] = 1'b1;
    end
    b_now = b_done;
    stash_d = stash_q & ~end_now;
    b_seen_d = (b_seen_q | b_now) & stash_d;
    used_d = used_q & ~((b_seen_q | b_now) & ~stash_d);
    if (cancel_valid && reserved_q[cancel_entry_i]) begin
      used_d[cancel_entry_i] = 1'b0;
    end
    if (alloc_valid) begin
      used_d[free_entry] = 1'b1;
    end
    if (mw_take || rsv_take) begin
      used_d[side_entry]   = 1'b1;
      stash_d[side_entry]  = mw_take && mw_stash_q;
      b_seen_d[side_entry] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      stash_q <= '0;
      b_seen_q <= '0;
      copy_q <= '0;
      copied_q <= '0;
      open_q <= '0;
      beat0_q <= '0;
      reserved_q <= '0;
      rsv_use_q <= '0;
      on_axi_q <= '0;
      fill_q <= '0;
      aw_sent_q <= '0;
    end else begin
      used_q   <= used_d;
      stash_q  <= stash_d;
      b_seen_q <= b_seen_d;
      fill_q   <= fill_q & ~end_now;
      if (fill_rd_valid && fill_rd_ready) begin
        fill_q[fill_rd_entry_i] <= 1'b1;
      end
      if (mw_done_valid) begin
        copy_q[mw_done_entry]   <= 1'b0;
        copied_q[mw_done_entry] <= 1'b1;
      end
      if (data_valid) begin
        if (beat0_q[data_entry_i]) begin
          open_q[data_entry_i] <= 1'b0;
          reserved_q[data_entry_i] <= 1'b0;
        end
        beat0_q[data_entry_i] <= 1'b1;
      end
      if (stray_valid && stray_beat_i) begin
        open_q[data_entry_i] <= 1'b0;
        reserved_q[data_entry_i] <= 1'b0;
      end
      if (cancel_valid) begin
        open_q[cancel_entry_i] <= 1'b0;
        reserved_q[cancel_entry_i] <= 1'b0;
      end
      if (awvalid && awready_i) begin
        on_axi_q[wb_t'(awid)]  <= 1'b1;
        aw_sent_q[wb_t'(awid)] <= 1'b1;
      end
      if (bvalid && bready) begin
        on_axi_q[bid_i] <= 1'b0;
      end
      if (alloc_valid) begin
        open_q[free_entry] <= 1'b1;
        beat0_q[free_entry] <= 1'b0;
        reserved_q[free_entry] <= 1'b0;
        rsv_use_q[free_entry] <= 1'b0;
        copy_q[free_entry] <= 1'b0;
        copied_q[free_entry] <= 1'b0;
        aw_sent_q[free_entry] <= 1'b0;
      end
      if (mw_take || rsv_take) begin
        open_q[side_entry] <= rsv_take;
        beat0_q[side_entry] <= 1'b0;
        reserved_q[side_entry] <= rsv_take;
        rsv_use_q[side_entry] <= rsv_take;
        copy_q[side_entry] <= mw_take;
        copied_q[side_entry] <= 1'b0;
        aw_sent_q[side_entry] <= 1'b0;
      end
    end
  end

  // Properties. A write is open from its data's completion to its B.
  wb_vec_t write_open;
  logic offer_used;
  logic offer_open;
  logic use_differs;
  logic done_not_copy;
  logic aw_not_owed;
  logic data_lost;

  assign write_open = u_wb.complete_q | u_wb.issued_q;

  always_comb begin
    offer_used = (free_valid && used_q[free_entry]) ||
        ((mw_ready || rsv_ready) && used_q[side_entry]);
    offer_open = (free_valid && (write_open[free_entry] || on_axi_q[free_entry])) ||
        ((mw_ready || rsv_ready) && (write_open[side_entry] || on_axi_q[side_entry]));
    use_differs = used_q != (u_wb.pending_q | u_wb.stash_q);
    done_not_copy = mw_done_valid && !copy_q[mw_done_entry];
    aw_not_owed = awvalid && awready_i &&
        (!used_q[wb_t'(awid)] || b_seen_q[wb_t'(awid)] || aw_sent_q[wb_t'(awid)]);
    data_lost = data_valid && !u_wb.data_take;
  end

  `SPH_ASSERT(offer_free_a, !offer_used, clk_i, rst_ni)
  `SPH_ASSERT(offer_not_open_a, !offer_open, clk_i, rst_ni)
  `SPH_ASSERT(held_as_reference_a, !use_differs, clk_i, rst_ni)
  `SPH_ASSERT(done_entry_copied_a, !done_not_copy, clk_i, rst_ni)
  `SPH_ASSERT(aw_once_a, !aw_not_owed, clk_i, rst_ni)
  `SPH_ASSERT(data_taken_a, !data_lost, clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (!offer_used);
      assert (!offer_open);
      assert (!use_differs);
      assert (!done_not_copy);
      assert (!aw_not_owed);
      assert (!data_lost);
    end
  end
`endif

endmodule
