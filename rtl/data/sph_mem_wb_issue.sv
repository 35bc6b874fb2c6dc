// AXI write side of the write-back buffer. Ready entries go to AW oldest
// fill first, and an entry that is not ready (its line has a write on AXI)
// lets younger ones pass. At most WB_AXI_WRITES writes are out between AW
// and B. The W engine reads each entry's two rows out of the buffer RAM in AW
// order into a small W queue, and B is reported back to the entry table. The
// RAM read port is shared with stash fills one whole line at a time, taking
// turns when both wait.
module sph_mem_wb_issue
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries ready to write, entries filled now, entries done at their B or
    // cancel now, and the one taken
    input  logic       [WB_ENTRIES-1:0] ready_i,
    input  logic       [WB_ENTRIES-1:0] fill_i,
    input  logic       [WB_ENTRIES-1:0] done_i,
    input  line_addr_t                  line_i       [WB_ENTRIES],
    output logic                        issue_o,
    output logic       [WB_ENTRIES-1:0] issue_grant_o,

    // Buffer RAM read port, data one cycle after the read
    output logic                   ram_rd_en_o,
    output wb_t                    ram_rd_entry_o,
    output logic                   ram_rd_beat_o,
    input  data_t                  ram_rd_data_i,
    input  logic  [AXI_STRB_W-1:0] ram_rd_strobe_i,

    // Stash fill reads. Ready comes from registered state alone and grants
    // both rows, which are read in this cycle and the next.
    input  logic                   fill_rd_valid_i,
    output logic                   fill_rd_ready_o,
    input  wb_t                    fill_rd_entry_i,
    output logic                   fill_data_valid_o,
    output logic                   fill_data_beat_o,
    output data_t                  fill_data_o,
    output logic                   fill_end_valid_o,
    output wb_t                    fill_end_entry_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only the assertions look at which entries a fill may read
    input  logic  [WB_ENTRIES-1:0] stash_ready_i,
    // verilator lint_on UNUSEDSIGNAL

    // Entry of each B response, one-hot, one cycle after the handshake
    output logic [WB_ENTRIES-1:0] b_done_o,

    // Write error events
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_event_t err_o,

    // AXI write channels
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
    // verilator lint_off UNUSEDSIGNAL
    // Only the error bit of BRESP matters, as no exclusive access is issued
    input  logic [           1:0] m_axi_bresp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o
);

  `include "sph_assert.svh"

  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned W_ORDER_DEPTH = 4;
  localparam int unsigned W_DEPTH = 4;

  typedef struct packed {
    wb_t        entry;
    line_addr_t line;
  } aw_entry_t;

  typedef struct packed {
    logic                  last;
    logic [AXI_STRB_W-1:0] strobe;
    data_t                 data;
  } w_entry_t;

  localparam int unsigned FLIGHT_W = $clog2(WB_AXI_WRITES + 1);

  typedef logic [WB_ENTRIES-1:0] wb_vec_t;

  logic active_q;

  // Issue
  wb_vec_t filled_before_q[WB_ENTRIES];
  wb_vec_t waiting_q;
  wb_vec_t oldest;
  wb_t issue_index;
  logic issue_any;
  logic [FLIGHT_W-1:0] flight_q;
  logic flight_room;
  logic b_take;
  logic aw_full;
  logic aw_empty;
  aw_entry_t aw_head;

  // W engine
  logic order_full;
  logic order_empty;
  wb_t order_head;
  logic w_beat_q;
  logic w_read_q;
  logic w_read_last_q;
  logic w_full;
  logic w_empty;
  w_entry_t w_head;
  logic [$clog2(W_DEPTH+1)-1:0] w_count;
  logic w_read;
  logic w_want;

  // Stash fill reads
  logic fill_grant;
  logic fill_second_q;
  wb_t fill_entry_q;
  logic fill_prio_q;
  logic fill_asked_q;
  logic fill_out_q;
  logic fill_out_beat_q;

  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is only needed as full and empty here
  logic [$clog2(AW_DEPTH+1)-1:0] aw_count;
  logic [$clog2(W_ORDER_DEPTH+1)-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL

  // B
  logic b_valid_q;
  logic [WB_ENTRIES-1:0] b_done_q;
  wb_t b_entry_q;
  logic b_error_q;
  logic err_valid_q;
  err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Fill order. Row e holds the entries that were filled before e and still
  // wait for AW. Two fills in one cycle are ordered by entry number. A
  // cancelled entry stops waiting even if a packet filled it, because it
  // never goes to AW, and a stale bit would hold up its next fill behind
  // itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_before_q <= '{default: '0};
      waiting_q <= '0;
    end else begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        filled_before_q[e] <= filled_before_q[e] & ~fill_i;
        if (fill_i[e]) begin
          filled_before_q[e] <= (waiting_q & ~issue_grant_o) | (fill_i & wb_vec_t'((1 << e) - 1));
        end
      end
      waiting_q <= ((waiting_q & ~issue_grant_o) | fill_i) & ~done_i;
    end
  end

  // Oldest ready entry
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      oldest[e] = ready_i[e] && (filled_before_q[e] & ready_i) == '0;
    end
    issue_index = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      issue_index = issue_index | (oldest[e] ? wb_t'(e) : '0);
    end
  end

  assign issue_any = (ready_i != '0);
  assign flight_room = flight_q < FLIGHT_W'(WB_AXI_WRITES);
  assign issue_o = issue_any && flight_room && !aw_full && !order_full;
  assign issue_grant_o = issue_o ? oldest : '0;

  // Writes between AW issue and B
  assign b_take = m_axi_bvalid_i && m_axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(issue_o) - FLIGHT_W'(b_take);
    end
  end

  // AW queue
  sph_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue_o),
      .data_i ({issue_index, line_i[issue_index]}),
      .full_o (aw_full),
      .pop_i  (m_axi_awvalid_o && m_axi_awready_i),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .count_o(aw_count)
  );

  assign m_axi_awvalid_o = !aw_empty;
  assign m_axi_awid_o = AXI_ID_W'(aw_head.entry);
  assign m_axi_awaddr_o = {aw_head.line, LINE_OFFSET_W'(0)};
  assign m_axi_awlen_o = 8'(BEATS_PER_LINE - 1);
  assign m_axi_awsize_o = 3'($clog2(AXI_STRB_W));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;

  // W beats follow the AW order
  sph_fifo #(
      .WIDTH(WB_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (issue_o),
      .data_i (issue_index),
      .full_o (order_full),
      .pop_i  (w_read && w_beat_q),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  // The W engine reads an entry's two rows in consecutive cycles, so it
  // starts only with room for both beats in the W queue
  assign w_want = !order_empty && !w_beat_q && (32'(w_count) + 32'(w_read_q) + 2 <= W_DEPTH);

  // Read port turns. A fill is granted between W packets, when W does not
  // wait or it is the fill's turn. The router asks only in cycles in which it
  // can start, which may keep falling on the second row of a W packet, so
  // after a refused ask on its turn the fill gets the next cycle's port.
  assign fill_rd_ready_o = active_q && !w_beat_q && !fill_second_q && (!w_want || fill_prio_q);
  assign fill_grant = fill_rd_valid_i && fill_rd_ready_o;
  assign w_read = w_beat_q ||
      (w_want && !fill_second_q && !fill_grant && !(fill_asked_q && fill_prio_q));

  always_comb begin
    ram_rd_en_o = w_read || fill_grant || fill_second_q;
    ram_rd_entry_o = order_head;
    ram_rd_beat_o = w_beat_q;
    if (fill_grant) begin
      ram_rd_entry_o = fill_rd_entry_i;
      ram_rd_beat_o  = 1'b0;
    end else if (fill_second_q) begin
      ram_rd_entry_o = fill_entry_q;
      ram_rd_beat_o  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= 1'b0;
      w_read_q <= 1'b0;
      w_read_last_q <= 1'b0;
      fill_second_q <= 1'b0;
      fill_entry_q <= '0;
      fill_prio_q <= 1'b1;
      fill_asked_q <= 1'b0;
      fill_out_q <= 1'b0;
      fill_out_beat_q <= 1'b0;
    end else begin
      if (w_read) begin
        w_beat_q <= !w_beat_q;
      end
      w_read_q <= w_read;
      w_read_last_q <= w_beat_q;
      fill_second_q <= fill_grant;
      if (fill_grant) begin
        fill_entry_q <= fill_rd_entry_i;
        fill_prio_q  <= 1'b0;
      end else if (w_read && !w_beat_q) begin
        fill_prio_q <= 1'b1;
      end
      fill_asked_q <= fill_rd_valid_i && !fill_grant;
      fill_out_q <= fill_grant || fill_second_q;
      fill_out_beat_q <= fill_second_q;
    end
  end

  // Fill beats straight off the RAM, and the end of the stash at the read of beat 1
  assign fill_data_valid_o = fill_out_q;
  assign fill_data_beat_o = fill_out_beat_q;
  assign fill_data_o = ram_rd_data_i;
  assign fill_end_valid_o = fill_second_q;
  assign fill_end_entry_o = fill_entry_q;

  sph_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_read_q),
      .data_i ({w_read_last_q, ram_rd_strobe_i, ram_rd_data_i}),
      .full_o (w_full),
      .pop_i  (m_axi_wvalid_o && m_axi_wready_i),
      .data_o (w_head),
      .empty_o(w_empty),
      .count_o(w_count)
  );

  assign m_axi_wvalid_o = !w_empty;
  assign m_axi_wdata_o  = w_head.data;
  assign m_axi_wstrb_o  = w_head.strobe;
  assign m_axi_wlast_o  = w_head.last;

  // B frees the entry one cycle after the handshake. The entry is decoded
  // before its register, because the done vector feeds the arbiters of both
  // the read and the write side. We hold off the next B while a write error
  // event waits, so that no event is lost.
  assign m_axi_bready_o = active_q && !err_valid_q && !(b_valid_q && b_error_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_done_q <= '0;
      b_entry_q <= '0;
      b_error_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && m_axi_bready_o;
      b_done_q  <= '0;
      if (m_axi_bvalid_i && m_axi_bready_o) begin
        b_done_q[wb_t'(m_axi_bid_i)] <= 1'b1;
        b_entry_q <= wb_t'(m_axi_bid_i);
        b_error_q <= m_axi_bresp_i[1];
      end
      if (err_valid_q && err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if (b_valid_q && b_error_q) begin
        err_valid_q <= 1'b1;
        err_q <= '{
            class_: ERR_AXI_WRITE,
            set: line_index(line_i[b_entry_q]),
            way: '0,
            line: line_i[b_entry_q],
            agent: '0
        };
      end
    end
  end

  assign b_done_o = b_done_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Assertions
  `SPH_ASSERT(bid_in_range_a,
              (m_axi_bvalid_i && m_axi_bready_o) |-> (32'(m_axi_bid_i) < WB_ENTRIES), clk_i, rst_ni)
  `SPH_ASSERT(no_w_overflow_a, w_read_q |-> !w_full, clk_i, rst_ni)
  `SPH_ASSERT(w_beats_together_a, (w_read && !w_beat_q) |=> w_read, clk_i, rst_ni)
  `SPH_ASSERT(fill_rd_stash_a, fill_grant |-> stash_ready_i[fill_rd_entry_i], clk_i, rst_ni)
  `SPH_ASSERT(fill_end_stash_a, fill_end_valid_o |-> stash_ready_i[fill_end_entry_o], clk_i, rst_ni)
  `SPH_ASSERT(read_port_one_a, !(w_read && (fill_grant || fill_second_q)), clk_i, rst_ni)
  `SPH_ASSERT(issue_ready_a, issue_o |-> (issue_grant_o & ~ready_i) == '0, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(issue_one_a, issue_grant_o, clk_i, rst_ni)
  `SPH_ASSERT(issue_oldest_a, issue_any |-> oldest != '0, clk_i, rst_ni)
  `SPH_ASSERT(ready_filled_a, (ready_i & ~waiting_q) == '0, clk_i, rst_ni)
  `SPH_ASSERT(flight_limit_a, flight_q <= FLIGHT_W'(WB_AXI_WRITES), clk_i, rst_ni)
  `SPH_ASSERT(b_in_flight_a, b_take |-> flight_q != '0, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(aw_stable_a, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o},
                     clk_i, rst_ni)
  `SPH_ASSERT_STABLE(w_stable_a, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                  m_axi_wlast_o}, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(err_stable_a, err_valid_o, err_ready_i, err_o, clk_i, rst_ni)
  // BREADY stays low while an event waits, so no event is overwritten
  `SPH_ASSERT(err_not_overwritten_a, (b_valid_q && b_error_q) |-> !err_valid_q, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(bvalid_known_a, m_axi_bvalid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(fill_rd_valid_known_a, fill_rd_valid_i, clk_i, rst_ni)

endmodule
