// Read side of the memory master. Every tracker has at most one read. A read
// enters the AR queue with the write-backs of its line that are pending, and
// if there are any it is taken out again in its first cycle there, before it
// can reach AR, and waits in a per-tracker table for the B responses it
// needs. It then comes back through a round-robin stage that checks again.
// R beats are routed by RID to the tracker's data slot, and the read is
// reported done after its last beat.
module sph_mem_rd
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter  int unsigned AR_DEPTH     = 2,
    localparam int unsigned FLIGHT_READS = AR_DEPTH,
    localparam int unsigned AR_COUNT_W   = $clog2(AR_DEPTH + 1)
) (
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

    input logic [NUM_TRACKERS-1:0] rd_drop_i,

    // A speculative read whose data was dropped, with its done report

    // Memory data still due in a tracker's slot, and the last beat of a read
    // leaving the R queue in this cycle, written unless dropped
    output logic     [NUM_TRACKERS-1:0] slot_wait_o,
    output logic                        rd_last_valid_o,
    output tracker_t                    rd_last_tracker_o,

    // Pending write-backs
    input line_addr_t                  wb_line_i   [WB_ENTRIES],
    input logic       [WB_ENTRIES-1:0] wb_pending_i,
    input logic       [WB_ENTRIES-1:0] wb_done_i,

    // Reads that reach AR before a write-back taken in the last cycle
    output line_addr_t                    flight_line_o [FLIGHT_READS],
    output logic       [FLIGHT_READS-1:0] flight_valid_o,
    output logic       [  AR_COUNT_W-1:0] ar_backlog_o,
    output logic                          ar_pop_o,

    // Data slot writes
    output logic     dbuf_wr_valid_o,
    output logic     dbuf_wr_drop_o,
    input  logic     dbuf_wr_ready_i,
    output tracker_t dbuf_wr_slot_o,
    output logic     dbuf_wr_beat_o,
    output data_t    dbuf_wr_data_o,

    // Read error events
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_event_t err_o,

    // AXI read channels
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

  localparam int unsigned R_DEPTH = 2;

  typedef logic [WB_ENTRIES-1:0] wb_vec_t;
  typedef logic [NUM_TRACKERS-1:0] tracker_vec_t;

  typedef struct packed {
    tracker_t   tracker;
    line_addr_t line;
    wb_vec_t    blockers;
  } ar_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    logic                last;
    data_t               data;
  } r_entry_t;

  logic active_q;

  // Per-tracker read table
  line_addr_t line_q[NUM_TRACKERS];
  wb_vec_t wait_q[NUM_TRACKERS];
  tracker_vec_t parked_q;
  tracker_vec_t outstanding_q;
  tracker_vec_t error_q;

  // Normal read of the last cycle
  logic fresh_valid_q;
  logic fresh_pushed_q;
  tracker_t fresh_tracker_q;
  line_addr_t fresh_line_q;
  wb_vec_t fresh_blockers_q;

  // Release stage
  logic release_valid_q;
  tracker_t release_tracker_q;
  line_addr_t release_line_q;
  line_addr_t release_line;
  logic release_starved_q;
  tracker_vec_t eligible_q;
  tracker_vec_t eligible;
  tracker_vec_t release_grant;
  tracker_t release_index;
  logic release_any;
  logic release_load;

  // AR queue, shifting toward the head
  logic [AR_DEPTH-1:0] ar_valid_q;
  logic [AR_DEPTH-1:0] ar_valid_d;
  ar_entry_t ar_slot_q[AR_DEPTH];
  ar_entry_t ar_slot_d[AR_DEPTH];
  logic [AR_DEPTH-1:0] ar_blocked;
  logic [AR_DEPTH-1:0] ar_keep;
  logic ar_push;
  logic ar_pop;
  ar_entry_t ar_push_entry;
  logic ar_full;
  logic [AR_COUNT_W-1:0] ar_kept;
  logic [AR_DEPTH-1:0] ar_place;
  logic bounce_valid;
  tracker_t bounce_tracker;
  wb_vec_t bounce_blockers;

  wb_vec_t spec_match;
  wb_vec_t rd_match;
  wb_vec_t release_match;
  logic spec_take;
  logic release_push;
  logic rd_take;
  logic rd_push;

  // R queue
  logic r_full;
  logic r_empty;
  logic r_pop;
  r_entry_t r_head;
  tracker_t r_tracker;
  logic r_drop;
  logic r_error;
  logic r_done;

  logic done_valid_q;
  tracker_t done_tracker_q;
  logic done_error_q;

  logic err_valid_q;
  err_event_t err_q;

  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is only needed as full and empty here
  logic [$clog2(R_DEPTH+1)-1:0] r_count;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Write-back compares, at acceptance and again at release
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      spec_match[e] = wb_pending_i[e] && !wb_done_i[e] && (wb_line_i[e] == spec_i.line);
      rd_match[e] = wb_pending_i[e] && !wb_done_i[e] && (wb_line_i[e] == rd_i.line);
      release_match[e] = wb_pending_i[e] && !wb_done_i[e] && (wb_line_i[e] == release_line_q);
    end
  end

  // AR queue input. A speculative read has first claim because its ready may
  // only depend on the queue state. When a released read loses to one, we
  // refuse the next speculative read to keep the table from starving. Every
  // read goes in with its compare result, and none of the push decisions
  // waits for the compare.
  assign spec_ready_o = active_q && !ar_full && !release_starved_q;
  assign rd_ready_o = active_q;

  assign spec_take = spec_valid_i && spec_ready_o;
  assign release_push = release_valid_q && !ar_full && !spec_take;
  assign rd_take = rd_valid_i && rd_ready_o;
  assign rd_push = rd_take && !ar_full && !spec_take && !release_valid_q;
  assign ar_push = spec_take || release_push || rd_push;

  always_comb begin
    if (spec_take) begin
      ar_push_entry = '{tracker: spec_i.tracker, line: spec_i.line, blockers: spec_match};
    end else if (release_valid_q) begin
      ar_push_entry = '{
          tracker: release_tracker_q,
          line: release_line_q,
          blockers: release_match
      };
    end else begin
      ar_push_entry = '{tracker: rd_i.tracker, line: rd_i.line, blockers: rd_match};
    end
  end

  // An entry that found a write-back of its line is blocked in its first
  // cycle in the queue. It never shows on AR, and it leaves the queue for the
  // table in that cycle, so at most one entry is ever blocked.
  always_comb begin
    for (int i = 0; i < AR_DEPTH; i++) begin
      ar_blocked[i] = ar_valid_q[i] && ar_slot_q[i].blockers != '0;
    end
  end

  assign ar_pop = m_axi_arvalid_o && m_axi_arready_i;

  always_comb begin
    bounce_valid = 1'b0;
    bounce_tracker = ar_slot_q[0].tracker;
    bounce_blockers = ar_slot_q[0].blockers;
    for (int i = 0; i < AR_DEPTH; i++) begin
      ar_keep[i] = ar_valid_q[i] && !ar_blocked[i];
      if (ar_blocked[i]) begin
        bounce_valid = 1'b1;
        bounce_tracker = ar_slot_q[i].tracker;
        bounce_blockers = ar_slot_q[i].blockers;
      end
    end
    ar_keep[0] = ar_keep[0] && !ar_pop;
  end

  // Kept entries close up toward the head, and a push goes behind them. The
  // first free slot takes the push entry whether or not there is a push, so
  // only the valid bits wait for the read ports.
  always_comb begin
    ar_valid_d = '0;
    ar_slot_d  = ar_slot_q;
    ar_kept    = '0;
    ar_place   = AR_DEPTH'(1);
    for (int i = 0; i < AR_DEPTH; i++) begin
      if (ar_keep[i]) begin
        for (int k = 0; k < AR_DEPTH; k++) begin
          if (ar_place[k]) begin
            ar_valid_d[k] = 1'b1;
            ar_slot_d[k]  = ar_slot_q[i];
          end
        end
        ar_place = ar_place << 1;
        ar_kept  = ar_kept + 1'b1;
      end
    end
    for (int k = 0; k < AR_DEPTH; k++) begin
      if (ar_place[k]) begin
        ar_valid_d[k] = ar_push;
        ar_slot_d[k]  = ar_push_entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= '0;
    end else begin
      ar_valid_q <= ar_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_slot_q <= ar_slot_d;
  end

  assign ar_full = ar_valid_q[AR_DEPTH-1];

  assign m_axi_arvalid_o = ar_valid_q[0] && !ar_blocked[0];
  assign m_axi_arid_o = AXI_ID_W'(ar_slot_q[0].tracker);
  assign m_axi_araddr_o = {ar_slot_q[0].line, LINE_OFFSET_W'(0)};
  assign m_axi_arlen_o = 8'(BEATS_PER_LINE - 1);
  assign m_axi_arsize_o = 3'($clog2(AXI_STRB_W));
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o = 3'b000;

  // Reads in the queue that are past their first cycle, for a write-back
  // taken in the last cycle, which every later read sees in its compare.
  // The write-back waits for as many AR handshakes as these leave in the
  // queue at the end of this cycle.
  always_comb begin
    for (int i = 0; i < AR_DEPTH; i++) begin
      flight_line_o[i]  = ar_slot_q[i].line;
      flight_valid_o[i] = ar_valid_q[i] && !ar_blocked[i];
    end
  end

  assign ar_backlog_o = ar_kept;
  assign ar_pop_o = ar_pop;

  // Table. A parked read asks for release two cycles after the last done
  // event, once its waits are cleared in wait_q and that is registered in
  // eligible_q, so that neither the done vector nor the wait compare is in
  // front of the release arbiter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        eligible_q[t] <= parked_q[t] && wait_q[t] == '0;
      end
    end
  end

  assign eligible = eligible_q & parked_q;
  assign release_load = !release_valid_q || release_push;

  sph_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_release_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .update_i     (release_load),
      .grant_o      (release_grant),
      .grant_index_o(release_index),
      .grant_valid_o(release_any)
  );

  // Line of the granted read, selected by the one-hot grant
  always_comb begin
    release_line = '0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      release_line = release_line | (release_grant[t] ? line_q[t] : '0);
    end
  end

  // A normal read's line is written a cycle late, which is early enough
  // because the read parks at the earliest in that cycle
  always_ff @(posedge clk_i) begin
    if (spec_take) begin
      line_q[spec_i.tracker] <= spec_i.line;
    end
    if (fresh_valid_q) begin
      line_q[fresh_tracker_q] <= fresh_line_q;
    end
    if (release_load) begin
      release_line_q <= release_line;
    end
    fresh_pushed_q   <= rd_push;
    fresh_tracker_q  <= rd_i.tracker;
    fresh_line_q     <= rd_i.line;
    fresh_blockers_q <= rd_match;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        wait_q[t] <= '0;
      end
      parked_q <= '0;
      outstanding_q <= '0;
      error_q <= '0;
      fresh_valid_q <= 1'b0;
      release_valid_q <= 1'b0;
      release_tracker_q <= '0;
      release_starved_q <= 1'b0;
    end else begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        wait_q[t] <= wait_q[t] & ~wb_done_i;
      end
      if (release_load && release_any) begin
        parked_q <= parked_q & ~release_grant;
      end

      // Parks of the last cycle's reads: a blocked entry and a normal read
      // that found no room
      if (bounce_valid) begin
        parked_q[bounce_tracker] <= 1'b1;
        wait_q[bounce_tracker]   <= bounce_blockers & ~wb_done_i;
      end
      if (fresh_valid_q && !fresh_pushed_q) begin
        parked_q[fresh_tracker_q] <= 1'b1;
        wait_q[fresh_tracker_q]   <= fresh_blockers_q & ~wb_done_i;
      end
      fresh_valid_q <= rd_take;

      if (release_load) begin
        release_valid_q   <= release_any;
        release_tracker_q <= release_index;
      end
      release_starved_q <= release_valid_q && !release_push;

      if (spec_take) begin
        outstanding_q[spec_i.tracker] <= 1'b1;
      end
      if (rd_take) begin
        outstanding_q[rd_i.tracker] <= 1'b1;
      end
      if (r_pop && r_head.last) begin
        outstanding_q[r_tracker] <= 1'b0;
      end

      if (r_pop) begin
        error_q[r_tracker] <= !r_head.last && r_error;
      end
    end
  end

  // R queue, with RREADY from its registered occupancy
  sph_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (m_axi_rvalid_i && m_axi_rready_o),
      .data_i ({m_axi_rid_i, m_axi_rresp_i, m_axi_rlast_i, m_axi_rdata_i}),
      .full_o (r_full),
      .pop_i  (r_pop),
      .data_o (r_head),
      .empty_o(r_empty),
      .count_o(r_count)
  );

  assign m_axi_rready_o = active_q && !r_full;

  // A fill waits while its read is out, unless the read is being dropped
  assign slot_wait_o = outstanding_q & ~rd_drop_i;

  assign r_tracker = tracker_t'(r_head.id);
  assign r_drop = rd_drop_i[r_tracker];
  assign r_error = r_head.resp[1];
  assign r_done = r_head.last;

  // A last beat with an error needs room for its event
  assign dbuf_wr_valid_o = !r_empty && !(r_done && err_valid_q && !err_ready_i);
  assign dbuf_wr_drop_o = r_drop;
  assign dbuf_wr_slot_o = r_tracker;
  assign dbuf_wr_beat_o = r_head.last;
  assign dbuf_wr_data_o = r_head.data;
  assign r_pop = dbuf_wr_valid_o && (dbuf_wr_ready_i || r_drop);

  assign rd_last_valid_o = r_pop && r_done;
  assign rd_last_tracker_o = r_tracker;

  // Done and error reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_tracker_q <= '0;
      done_error_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      done_valid_q <= r_pop && r_done;
      if (r_pop && r_done) begin
        done_tracker_q <= r_tracker;
        done_error_q   <= r_error || error_q[r_tracker];
      end
      if (err_valid_q && err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if (r_pop && r_done && (r_error || error_q[r_tracker])) begin
        err_valid_q <= 1'b1;
        err_q <= '{
            class_: ERR_AXI_READ,
            set: line_index(line_q[r_tracker]),
            way: '0,
            line: line_q[r_tracker],
            agent: '0
        };
      end
    end
  end

  assign rd_done_valid_o = done_valid_q;
  assign rd_done_tracker_o = done_tracker_q;
  assign rd_done_error_o = done_error_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Assertions
  `SPH_ASSERT(spec_not_outstanding_a, spec_take |-> !outstanding_q[spec_i.tracker], clk_i, rst_ni)
  `SPH_ASSERT(rd_not_outstanding_a, rd_take |-> !outstanding_q[rd_i.tracker], clk_i, rst_ni)
  `SPH_ASSERT(spec_rd_distinct_a, (spec_take && rd_take) |-> (spec_i.tracker != rd_i.tracker),
              clk_i, rst_ni)
  `SPH_ASSERT(r_outstanding_a, !r_empty |-> outstanding_q[r_tracker], clk_i, rst_ni)
  `SPH_ASSERT(rid_in_range_a,
              (m_axi_rvalid_i && m_axi_rready_o) |-> (32'(m_axi_rid_i) < NUM_TRACKERS), clk_i,
              rst_ni)
  `SPH_ASSERT_STABLE(rd_stable_a, rd_valid_i, rd_ready_o, rd_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(ar_stable_a, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o},
                     clk_i, rst_ni)
  `SPH_ASSERT_STABLE(err_stable_a, err_valid_o, err_ready_i, err_o, clk_i, rst_ni)
  // A last beat waits while the event before it waits, so no event is overwritten
  `SPH_ASSERT(err_not_overwritten_a, (r_pop && r_done) |-> (!err_valid_q || err_ready_i), clk_i,
              rst_ni)
  `SPH_ASSERT(release_parked_a, release_valid_q |-> !parked_q[release_tracker_q], clk_i, rst_ni)
  `SPH_ASSERT(ar_queue_packed_a, ar_valid_q[AR_DEPTH-1] |-> ar_valid_q[0], clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(spec_valid_known_a, spec_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(rd_valid_known_a, rd_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(rvalid_known_a, m_axi_rvalid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(arready_known_a, m_axi_arready_i, clk_i, rst_ni)

endmodule
