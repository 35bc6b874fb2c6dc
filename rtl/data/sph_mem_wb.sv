// Entry table and storage of the write-back buffer. Lane E allocates an entry
// for a flush and sends its beats, a tracker-sourced write takes an entry and
// has its data slot copied in through the modify stage, and a back-invalidation
// slot reserves an entry that its snoop data fills later or that it cancels.
// An entry is ready to write once its data is complete and every older entry
// of its line is done, and it frees at its own B, or at its cancel if no data
// has come. A stashed write's entry leaves the compares at its B like any
// other, but frees only once its stash has ended too, because the stash fill
// reads the line from it. The AXI side that takes ready entries is
// sph_mem_wb_issue. Nothing here waits on the rest of the slice, so the buffer
// always drains.
module sph_mem_wb
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter  int unsigned AR_DEPTH     = 2,
    localparam int unsigned FLIGHT_READS = AR_DEPTH,
    localparam int unsigned AR_COUNT_W   = $clog2(AR_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry allocation by lane E
    output logic       wb_free_valid_o,
    output wb_t        wb_free_entry_o,
    input  logic       wb_alloc_valid_i,
    input  line_addr_t wb_alloc_line_i,

    // Flush beats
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

    // End of a stash, by decline or by the fill's read of beat 1
    input logic stash_end_valid_i,
    input wb_t  stash_end_entry_i,
    input logic fill_end_valid_i,
    input wb_t  fill_end_entry_i,

    // Entries reserved for back-invalidation slots
    input  logic       wb_rsv_valid_i,
    output logic       wb_rsv_ready_o,
    input  line_addr_t wb_rsv_line_i,
    output wb_t        wb_rsv_entry_o,
    input  logic       wb_cancel_valid_i,
    input  wb_t        wb_cancel_entry_i,

    // Data slot reads for the copies, through the modify stage
    output logic                                         dbuf_rd_valid_o,
    input  logic                                         dbuf_rd_ready_i,
    output tracker_t                                     dbuf_rd_slot_o,
    output line_modify_e                                 dbuf_rd_modify_o,
    output txn_t                                         dbuf_rd_txn_o,
    output logic         [AXI_STRB_W*BEATS_PER_LINE-1:0] dbuf_rd_strobe_o,
    input  logic                                         dbuf_rd_data_valid_i,
    input  logic                                         dbuf_rd_data_beat_i,
    input  data_t                                        dbuf_rd_data_i,
    input  logic         [               AXI_STRB_W-1:0] dbuf_rd_data_strobe_i,

    // Reads that reach AR before a write taken in the last cycle
    input line_addr_t                    flight_line_i [FLIGHT_READS],
    input logic       [FLIGHT_READS-1:0] flight_valid_i,
    input logic       [  AR_COUNT_W-1:0] ar_backlog_i,
    input logic                          ar_pop_i,

    // Pending entries, for the read side and the write side
    output line_addr_t                  wb_line_o   [WB_ENTRIES],
    output logic       [WB_ENTRIES-1:0] wb_pending_o,
    output logic       [WB_ENTRIES-1:0] wb_done_o,

    // Entries ready to write, entries whose data completes now, and the one
    // the write side takes
    output logic [WB_ENTRIES-1:0] wb_ready_o,
    output logic [WB_ENTRIES-1:0] wb_fill_o,
    input  logic                  issue_i,
    input  logic [WB_ENTRIES-1:0] issue_grant_i,

    // Buffer RAM read port for the write side
    input  logic                   ram_rd_en_i,
    input  wb_t                    ram_rd_entry_i,
    input  logic                   ram_rd_beat_i,
    output data_t                  ram_rd_data_o,
    output logic  [AXI_STRB_W-1:0] ram_rd_strobe_o,

    // Entries that a stash fill may read: stash pending with data complete
    output logic [WB_ENTRIES-1:0] stash_ready_o,

    // Entry of each B response, one-hot
    input logic [WB_ENTRIES-1:0] b_done_i
);

  `include "sph_assert.svh"

  localparam int unsigned ROWS = WB_ENTRIES * BEATS_PER_LINE;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned RAM_W = AXI_DATA_W + AXI_STRB_W;
  localparam int unsigned COPY_DEPTH = 2;

  typedef logic [WB_ENTRIES-1:0] wb_vec_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [AXI_STRB_W-1:0] strobe_t;

  typedef struct packed {
    strobe_t data_strobe;
    data_t   data;
  } row_data_t;

  typedef struct packed {
    wb_t                                  entry;
    tracker_t                             tracker;
    logic [AXI_STRB_W*BEATS_PER_LINE-1:0] strobe;
    line_modify_e                         modify;
    txn_t                                 txn;
  } copy_t;

  logic active_q;

  // Entry state
  line_addr_t line_q[WB_ENTRIES];
  wb_vec_t older_q[WB_ENTRIES];
  wb_vec_t pending_q;
  wb_vec_t pending_d;
  wb_vec_t complete_q;
  wb_vec_t complete_d;
  wb_vec_t issued_q;
  wb_vec_t issued_d;
  wb_vec_t done;

  // Entries filled from the data link, and the link beats they take
  wb_vec_t link_q;
  wb_vec_t link_d;
  wb_vec_t sealed;
  logic data_take;

  // Stash pending, and entries whose line is complete
  wb_vec_t stash_q;
  wb_vec_t stash_d;
  wb_vec_t stash_end;
  wb_vec_t filled_q;
  wb_vec_t filled_d;

  // Entry offers: lane E gets the lowest free entry, the side port (copies
  // and reservations) the highest
  logic free_valid_q;
  wb_t free_entry_q;
  logic side_valid_q;
  wb_t side_entry_q;
  logic lone_q;
  logic side_turn_q;
  logic side_turn_d;
  logic rsv_first_q;
  wb_vec_t offered;
  wb_vec_t spare;
  logic spare_any;
  logic spare_two;
  wb_t lowest_spare;
  wb_t highest_spare;
  logic free_keep;
  logic side_keep;
  logic many;
  logic lone;
  wb_t lone_entry;

  wb_vec_t alloc_match;
  wb_vec_t side_match;
  logic [AR_COUNT_W-1:0] ar_wait_q[WB_ENTRIES];
  logic alloc_read_ahead;
  logic side_read_ahead;
  logic mw_can;
  logic mw_take;
  logic rsv_take;
  logic side_take;
  line_addr_t side_line;
  logic side_new_q;
  wb_t side_new_entry_q;
  logic alloc_new_q;
  wb_t alloc_new_entry_q;
  line_addr_t alloc_new_line_q;

  wb_vec_t cancel_done;

  // Copy engine
  logic copy_full;
  logic copy_empty;
  copy_t copy_head;
  logic copy_busy_q;
  wb_t copy_entry_q;
  tracker_t copy_tracker_q;
  logic [BEATS_PER_LINE-1:0] hold_valid_q;
  logic [BEATS_PER_LINE-1:0] written_q;
  data_t hold_q[BEATS_PER_LINE];
  strobe_t hold_strobe_q[BEATS_PER_LINE];
  logic copy_write;
  logic copy_write_beat;
  logic copy_finish;
  logic mw_done_valid_q;
  tracker_t mw_done_tracker_q;
  wb_t mw_done_entry_q;

  // RAM ports
  logic ram_wr_en;
  row_t ram_wr_row;
  row_data_t ram_wr_data;
  row_data_t ram_rd_data;

  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is only needed as full and empty here
  logic [$clog2(COPY_DEPTH+1)-1:0] copy_count;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Side port: copies and reservations take turns when both wait
  assign mw_can = active_q && side_valid_q && !copy_full;
  assign mw_ready_o = mw_can && !(wb_rsv_valid_i && rsv_first_q);
  assign wb_rsv_ready_o = active_q && side_valid_q && !(mw_valid_i && mw_can && !rsv_first_q);
  assign wb_rsv_entry_o = side_entry_q;
  assign mw_take = mw_valid_i && mw_ready_o;
  assign rsv_take = wb_rsv_valid_i && wb_rsv_ready_o;
  assign side_take = mw_take || rsv_take;
  assign side_line = rsv_take ? wb_rsv_line_i : mw_i.line;

  // Same-line compares. A flush is compared as it is allocated. A side entry
  // is compared in the cycle after its take, from its stored line, which
  // orders a flush of the take cycle ahead of it.
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      alloc_match[e] = pending_q[e] && !done[e] && (line_q[e] == wb_alloc_line_i);
      side_match[e] = pending_q[e] && !done[e] && (line_q[e] == line_q[side_new_entry_q]) &&
          (e != int'(side_new_entry_q));
    end
  end

  // An entry is done at its B response or, for a reservation, at its cancel.
  // The cancel takes effect in its own cycle, the one in which the slot lets
  // its line go at the hazard unit, so a read of the victim line never waits
  // on an entry that will get no data. A slot can still cancel an entry that
  // the ingress filled with snoop data racing the same agent's snoop-ack. We
  // ignore such a cancel and let the write go on to its B, because an entry
  // freed while its write waits for AW or B would go to a new user, whose
  // beats it would refuse and whose use the old write's B would end.
  always_comb begin
    cancel_done = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      cancel_done[e] = wb_cancel_valid_i && wb_cancel_entry_i == wb_t'(e) && !complete_q[e] &&
          !issued_q[e];
    end
  end

  assign done = b_done_i | cancel_done;

  // Link beats. A flush or reservation takes one packet, and its beat 1
  // completes the entry. A later packet naming the entry (snoop data that an
  // agent sent against the agent rules) must neither issue the entry again
  // nor change rows that W or a stash fill may still read, so we drop it. A
  // free entry takes beat 0, which lane E sends with its allocation, but only
  // an entry in use completes.
  assign sealed = complete_q | issued_q | stash_q | (pending_q & ~link_q);
  assign data_take = wb_data_valid_i && !sealed[wb_data_entry_i] &&
      (!wb_data_beat_i || pending_q[wb_data_entry_i]);

  // A read already past its check must reach AR before this write's AW, or
  // the two would be open on AXI together. In the cycle after its take the
  // entry looks for such reads in the AR queue, and if there is one it waits
  // for as many AR handshakes as the reads there will need. Every read
  // compared from that cycle on sees the entry.
  always_comb begin
    alloc_read_ahead = 1'b0;
    side_read_ahead  = 1'b0;
    for (int i = 0; i < FLIGHT_READS; i++) begin
      if (flight_valid_i[i] && flight_line_i[i] == alloc_new_line_q) begin
        alloc_read_ahead = 1'b1;
      end
      if (flight_valid_i[i] && flight_line_i[i] == line_q[side_new_entry_q]) begin
        side_read_ahead = 1'b1;
      end
    end
  end

  always_comb begin
    pending_d = pending_q & ~done;
    if (wb_alloc_valid_i) begin
      pending_d[free_entry_q] = 1'b1;
    end
    if (side_take) begin
      pending_d[side_entry_q] = 1'b1;
    end
  end

  // Next offers. The encoders see only registered state: an offer that is
  // not taken this cycle stays put, and the others come from the spare
  // entries, so this cycle's takes only steer the last muxes. A cancelled
  // entry becomes spare a cycle after its cancel, to keep the decoder out.
  // With two or more entries free both sides get one. A lone free entry
  // alternates between lane E and the side port whenever both want it: it
  // passes on once it is taken, or once it goes unused while the other side
  // is asking.
  always_comb begin
    offered = '0;
    if (free_valid_q) begin
      offered[free_entry_q] = 1'b1;
    end
    if (side_valid_q) begin
      offered[side_entry_q] = 1'b1;
    end
    spare = ~((pending_q & ~b_done_i) | stash_q) & ~offered;
    lowest_spare = '0;
    highest_spare = '0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (spare[e]) begin
        highest_spare = wb_t'(e);
      end
    end
    for (int e = WB_ENTRIES - 1; e >= 0; e--) begin
      if (spare[e]) begin
        lowest_spare = wb_t'(e);
      end
    end
  end

  assign spare_any = (spare != '0);
  assign spare_two = spare_any && (lowest_spare != highest_spare);
  assign free_keep = free_valid_q && !wb_alloc_valid_i;
  assign side_keep = side_valid_q && !side_take;
  assign many = spare_two || (spare_any && (free_keep || side_keep)) || (free_keep && side_keep);
  assign lone = !many && (spare_any || free_keep || side_keep);
  assign lone_entry = free_keep ? free_entry_q : side_keep ? side_entry_q : lowest_spare;

  always_comb begin
    side_turn_d = side_turn_q;
    if (lone_q && free_valid_q && (wb_alloc_valid_i || mw_valid_i || wb_rsv_valid_i)) begin
      side_turn_d = 1'b1;
    end
    if (lone_q && side_valid_q) begin
      side_turn_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_entry_q <= '0;
      side_valid_q <= 1'b0;
      side_entry_q <= '0;
      lone_q <= 1'b0;
      side_turn_q <= 1'b0;
      rsv_first_q <= 1'b0;
      side_new_q <= 1'b0;
      side_new_entry_q <= '0;
      alloc_new_q <= 1'b0;
      alloc_new_entry_q <= '0;
    end else begin
      free_valid_q <= many || (lone && !side_turn_d);
      free_entry_q <= many ? (free_keep ? free_entry_q : lowest_spare) : lone_entry;
      side_valid_q <= many || (lone && side_turn_d);
      side_entry_q <= many ? (side_keep ? side_entry_q : highest_spare) : lone_entry;
      lone_q <= lone;
      side_turn_q <= side_turn_d;
      if (mw_take) begin
        rsv_first_q <= 1'b1;
      end else if (rsv_take) begin
        rsv_first_q <= 1'b0;
      end
      side_new_q <= side_take;
      if (side_take) begin
        side_new_entry_q <= side_entry_q;
      end
      alloc_new_q <= wb_alloc_valid_i;
      if (wb_alloc_valid_i) begin
        alloc_new_entry_q <= free_entry_q;
      end
    end
  end

  assign wb_free_valid_o = free_valid_q;
  assign wb_free_entry_o = free_entry_q;

  // An offered entry takes its port's line in every cycle of the offer, taken
  // or not, so the handshakes stay off the wide entry enables. An entry's line
  // is read only while it is pending, and an offer is never pending.
  always_ff @(posedge clk_i) begin
    if (free_valid_q) begin
      line_q[free_entry_q] <= wb_alloc_line_i;
    end
    if (wb_alloc_valid_i) begin
      alloc_new_line_q <= wb_alloc_line_i;
    end
    if (side_valid_q) begin
      line_q[side_entry_q] <= side_line;
    end
  end

  always_comb begin
    wb_fill_o = '0;
    if (data_take && wb_data_beat_i) begin
      wb_fill_o[wb_data_entry_i] = 1'b1;
    end
    if (copy_finish) begin
      wb_fill_o[copy_entry_q] = 1'b1;
    end
  end

  always_comb begin
    complete_d = complete_q;
    issued_d   = issued_q;
    if (wb_alloc_valid_i) begin
      complete_d[free_entry_q] = 1'b0;
    end
    if (side_take) begin
      complete_d[side_entry_q] = 1'b0;
    end
    if (data_take && wb_data_beat_i) begin
      complete_d[wb_data_entry_i] = 1'b1;
    end
    if (copy_finish) begin
      complete_d[copy_entry_q] = 1'b1;
    end
    if (issue_i) begin
      complete_d = complete_d & ~issue_grant_i;
      issued_d   = issued_d | issue_grant_i;
    end
    // A cancelled entry is free at once and must never reach AW
    complete_d = complete_d & ~cancel_done;
    issued_d   = issued_d & ~b_done_i;
  end

  always_comb begin
    link_d = link_q;
    if (wb_alloc_valid_i) begin
      link_d[free_entry_q] = 1'b1;
    end
    if (side_take) begin
      link_d[side_entry_q] = rsv_take;
    end
  end

  // Stash hold. A stashed copy marks its entry as it is taken, and the mark
  // goes at a decline or at the fill's read of beat 1. An entry ends its
  // stash once at most.
  always_comb begin
    stash_end = '0;
    if (stash_end_valid_i) begin
      stash_end[stash_end_entry_i] = 1'b1;
    end
    if (fill_end_valid_i) begin
      stash_end[fill_end_entry_i] = 1'b1;
    end
    stash_d = stash_q & ~stash_end;
    if (mw_take) begin
      stash_d[side_entry_q] = mw_i.stash;
    end
  end

  always_comb begin
    filled_d = filled_q | wb_fill_o;
    if (wb_alloc_valid_i) begin
      filled_d[free_entry_q] = 1'b0;
    end
    if (side_take) begin
      filled_d[side_entry_q] = 1'b0;
    end
  end

  assign stash_ready_o = stash_q & filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      complete_q <= '0;
      issued_q   <= '0;
      link_q     <= '0;
      stash_q    <= '0;
      filled_q   <= '0;
      older_q    <= '{default: '0};
      ar_wait_q  <= '{default: '0};
    end else begin
      pending_q  <= pending_d;
      complete_q <= complete_d;
      issued_q   <= issued_d;
      link_q     <= link_d;
      stash_q    <= stash_d;
      filled_q   <= filled_d;
      for (int e = 0; e < WB_ENTRIES; e++) begin
        older_q[e] <= older_q[e] & ~done;
        if (ar_pop_i && ar_wait_q[e] != '0) begin
          ar_wait_q[e] <= ar_wait_q[e] - 1'b1;
        end
      end
      if (wb_alloc_valid_i) begin
        older_q[free_entry_q] <= alloc_match;
      end
      if (alloc_new_q) begin
        ar_wait_q[alloc_new_entry_q] <= alloc_read_ahead ? ar_backlog_i : '0;
      end
      if (side_new_q) begin
        older_q[side_new_entry_q]   <= side_match;
        ar_wait_q[side_new_entry_q] <= side_read_ahead ? ar_backlog_i : '0;
      end
    end
  end

  assign wb_line_o = line_q;
  assign wb_pending_o = pending_q;
  assign wb_done_o = done;

  // Copies of tracker slots
  sph_fifo #(
      .WIDTH($bits(copy_t)),
      .DEPTH(COPY_DEPTH)
  ) u_copy_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (mw_take),
      .data_i ({side_entry_q, mw_i.tracker, mw_i.strobe, mw_i.modify, mw_i.txn}),
      .full_o (copy_full),
      .pop_i  (dbuf_rd_valid_o && dbuf_rd_ready_i),
      .data_o (copy_head),
      .empty_o(copy_empty),
      .count_o(copy_count)
  );

  assign dbuf_rd_valid_o = !copy_empty && !copy_busy_q;
  assign dbuf_rd_slot_o = copy_head.tracker;
  assign dbuf_rd_modify_o = copy_head.modify;
  assign dbuf_rd_txn_o = copy_head.txn;
  assign dbuf_rd_strobe_o = copy_head.strobe;

  // Flush beats are always accepted and own the RAM write port, so we park
  // copied beats in hold registers until the port is free
  assign copy_write = !wb_data_valid_i && (hold_valid_q != '0);
  assign copy_write_beat = !hold_valid_q[0];
  assign copy_finish = copy_write && ((written_q | (2'b01 << copy_write_beat)) == '1);

  always_ff @(posedge clk_i) begin
    if (dbuf_rd_data_valid_i) begin
      hold_q[dbuf_rd_data_beat_i] <= dbuf_rd_data_i;
      hold_strobe_q[dbuf_rd_data_beat_i] <= dbuf_rd_data_strobe_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q <= 1'b0;
      copy_entry_q <= '0;
      copy_tracker_q <= '0;
      hold_valid_q <= '0;
      written_q <= '0;
      mw_done_valid_q <= 1'b0;
      mw_done_tracker_q <= '0;
      mw_done_entry_q <= '0;
    end else begin
      if (dbuf_rd_valid_o && dbuf_rd_ready_i) begin
        copy_busy_q <= 1'b1;
        copy_entry_q <= copy_head.entry;
        copy_tracker_q <= copy_head.tracker;
        written_q <= '0;
      end
      if (dbuf_rd_data_valid_i) begin
        hold_valid_q[dbuf_rd_data_beat_i] <= 1'b1;
      end
      if (copy_write) begin
        hold_valid_q[copy_write_beat] <= 1'b0;
        written_q[copy_write_beat] <= 1'b1;
      end
      if (copy_finish) begin
        copy_busy_q <= 1'b0;
      end
      mw_done_valid_q <= copy_finish;
      if (copy_finish) begin
        mw_done_tracker_q <= copy_tracker_q;
        mw_done_entry_q   <= copy_entry_q;
      end
    end
  end

  assign mw_done_valid_o   = mw_done_valid_q;
  assign mw_done_tracker_o = mw_done_tracker_q;
  assign mw_done_entry_o   = mw_done_entry_q;

  // Buffer RAM, data and strobes side by side
  always_comb begin
    if (wb_data_valid_i) begin
      ram_wr_en   = data_take;
      ram_wr_row  = {wb_data_entry_i, wb_data_beat_i};
      ram_wr_data = '{data_strobe: '1, data: wb_data_i};
    end else begin
      ram_wr_en   = copy_write;
      ram_wr_row  = {copy_entry_q, copy_write_beat};
      ram_wr_data = '{data_strobe: hold_strobe_q[copy_write_beat], data: hold_q[copy_write_beat]};
    end
  end

  sph_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_row),
      .wr_data_i(ram_wr_data),
      .rd_en_i  (ram_rd_en_i),
      .rd_addr_i({ram_rd_entry_i, ram_rd_beat_i}),
      .rd_data_o(ram_rd_data)
  );

  assign ram_rd_data_o   = ram_rd_data.data;
  assign ram_rd_strobe_o = ram_rd_data.data_strobe;

  // An entry may be written once its data is in, every older entry of its
  // line is done and the reads it let ahead are on AR. Readiness comes from
  // registers alone, so an entry behind a write of its line is ready a cycle
  // after that write's B or cancel. This keeps the B and cancel vectors out
  // of the issue pick and the AW queue.
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      wb_ready_o[e] = complete_q[e] && older_q[e] == '0 && ar_wait_q[e] == '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic same_line_issued;
  logic data_entry_used;
  logic cancel_entry_open;
  logic offer_open;
  wb_vec_t reserved_q;

  // Reserved entries, so that only they can be cancelled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q & ~done;
      if (wb_alloc_valid_i) begin
        reserved_q[free_entry_q] <= 1'b0;
      end
      if (side_take) begin
        reserved_q[side_entry_q] <= rsv_take;
      end
    end
  end

  assign cancel_entry_open = pending_q[wb_cancel_entry_i] && reserved_q[wb_cancel_entry_i] &&
      !b_done_i[wb_cancel_entry_i];

  // No entry is offered while its write waits for AW or B
  assign offer_open = (free_valid_q && (complete_q[free_entry_q] || issued_q[free_entry_q])) ||
      (side_valid_q && (complete_q[side_entry_q] || issued_q[side_entry_q]));

  // Beat 0 of a flush may come with its allocation
  assign data_entry_used = pending_q[wb_data_entry_i] ||
      (wb_alloc_valid_i && wb_data_entry_i == free_entry_q);

  always_comb begin
    same_line_issued = 1'b0;
    for (int a = 0; a < WB_ENTRIES; a++) begin
      for (int b = a + 1; b < WB_ENTRIES; b++) begin
        if (issued_q[a] && issued_q[b] && line_q[a] == line_q[b]) begin
          same_line_issued = 1'b1;
        end
      end
    end
  end
`endif

  `SPH_ASSERT(one_write_per_line_a, !same_line_issued, clk_i, rst_ni)
  `SPH_ASSERT(alloc_free_a, wb_alloc_valid_i |-> wb_free_valid_o, clk_i, rst_ni)
  `SPH_ASSERT(alloc_distinct_a, (wb_alloc_valid_i && side_take) |-> (free_entry_q != side_entry_q),
              clk_i, rst_ni)
  `SPH_ASSERT(offers_distinct_a, (free_valid_q && side_valid_q) |-> (free_entry_q != side_entry_q),
              clk_i, rst_ni)
  `SPH_ASSERT(side_one_take_a, !(mw_take && rsv_take), clk_i, rst_ni)
  `SPH_ASSERT(side_order_first_a, side_new_q |-> !complete_q[side_new_entry_q], clk_i, rst_ni)
  `SPH_ASSERT(side_free_a, side_valid_q |-> !pending_q[side_entry_q], clk_i, rst_ni)
  `SPH_ASSERT(lane_e_free_a, free_valid_q |-> !pending_q[free_entry_q], clk_i, rst_ni)
  `SPH_ASSERT(cancel_reserved_a, wb_cancel_valid_i |-> cancel_entry_open, clk_i, rst_ni)
  `SPH_ASSERT(offer_not_open_a, !offer_open, clk_i, rst_ni)
  `SPH_ASSERT(lane_e_not_stash_a, free_valid_q |-> !stash_q[free_entry_q], clk_i, rst_ni)
  `SPH_ASSERT(side_not_stash_a, side_valid_q |-> !stash_q[side_entry_q], clk_i, rst_ni)
  `SPH_ASSERT(stash_end_pending_a, stash_end_valid_i |-> stash_q[stash_end_entry_i], clk_i, rst_ni)
  `SPH_ASSERT(fill_end_complete_a,
              fill_end_valid_i |-> (stash_q[fill_end_entry_i] && filled_q[fill_end_entry_i]),
              clk_i, rst_ni)
  `SPH_ASSERT(stash_one_end_a,
              !(stash_end_valid_i && fill_end_valid_i && stash_end_entry_i == fill_end_entry_i),
              clk_i, rst_ni)
  `SPH_ASSERT(stash_held_a, stash_q != '0 |=> ($past(stash_q) & ~$past(stash_end) & ~stash_q) == '0,
              clk_i, rst_ni)
  `SPH_ASSERT(data_allocated_a, wb_data_valid_i |-> data_entry_used, clk_i, rst_ni)
  `SPH_ASSERT(b_issued_a, (b_done_i & ~issued_q) == '0, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(b_one_a, b_done_i, clk_i, rst_ni)
  `SPH_ASSERT(copy_read_idle_a, dbuf_rd_data_valid_i |-> copy_busy_q, clk_i, rst_ni)
  `SPH_ASSERT(issue_complete_a, issue_i |-> (issue_grant_i & ~complete_q) == '0, clk_i, rst_ni)
  `SPH_ASSERT_ONEHOT0(issue_one_a, issue_i ? issue_grant_i : '0, clk_i, rst_ni)
  `SPH_ASSERT(issue_once_a, issue_i |-> (issue_grant_i & (issued_q | ~pending_q)) == '0, clk_i,
              rst_ni)
  `SPH_ASSERT_STABLE(mw_stable_a, mw_valid_i, mw_ready_o, mw_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(rsv_stable_a, wb_rsv_valid_i, wb_rsv_ready_o, wb_rsv_line_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(dbuf_rd_stable_a, dbuf_rd_valid_o, dbuf_rd_ready_i, dbuf_rd_slot_o, clk_i,
                     rst_ni)
  `SPH_ASSERT_KNOWN(alloc_valid_known_a, wb_alloc_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(data_valid_known_a, wb_data_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(mw_valid_known_a, mw_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(rsv_valid_known_a, wb_rsv_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(cancel_valid_known_a, wb_cancel_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(b_done_known_a, b_done_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(stash_end_known_a, stash_end_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(fill_end_known_a, fill_end_valid_i, clk_i, rst_ni)

endmodule
