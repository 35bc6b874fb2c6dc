// Eviction lane. Drops from the request link and flushes from the data link
// take turns, one a cycle, and the cycle after a flush, in which its second
// beat is read, is open to drops only. Each passes the hazard unit in cycle 1.
// In cycle 2 it is handed to the line's active entry if the line is busy, or
// sent to the snoop filter as a read-modify-write if not, and its drop-ack is
// queued either way.
module sph_ingress_lane_e
  import sph_cfg_pkg::*;
  import sph_pkg::*;
#(
    parameter int unsigned DROPACK_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic lane_ready_i,

    // Drop at the request link head, of which only source, txn and line are used
    input  logic      drop_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_flit_t drop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      drop_pop_o,

    // Data link head, with flush_valid_i set for a flush whose two beats are queued
    input  logic         flush_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_in_flit_t dat_head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         dat_pop_o,
    output logic         dbuf_busy_o,

    // Write-back buffer
    input  logic       wb_free_valid_i,
    input  wb_t        wb_free_entry_i,
    output logic       wb_alloc_valid_o,
    output line_addr_t wb_alloc_line_o,
    output logic       wb_data_valid_o,
    output wb_t        wb_data_entry_o,
    output logic       wb_data_beat_o,
    output data_t      wb_data_o,

    // Hazard unit E port
    output logic       hz_search_valid_o,
    output line_addr_t hz_search_line_o,
    input  logic       hz_busy_i,
    input  hid_t       hz_hid_i,

    // Busy and idle lines
    output logic    absorb_valid_o,
    output absorb_t absorb_o,
    output logic    lane_rmw_valid_o,
    output sf_rmw_t lane_rmw_o,

    // Flush beats for a tracker's data slot, one cycle ahead of the port
    output logic     slot_wr_valid_o,
    output tracker_t slot_wr_tracker_o,
    output logic     slot_wr_beat_o,
    output data_t    slot_wr_data_o,

    // Drop-ack flits
    output logic          dropack_valid_o,
    output rsp_out_flit_t dropack_o,
    input  logic          dropack_pop_i,

    output logic       err_valid_o,
    output err_event_t err_o
);

  `include "sph_assert.svh"

  localparam int unsigned DROPACK_COUNT_W = $clog2(DROPACK_DEPTH + 1);

  typedef struct packed {
    logic       flush;
    agent_t     agent;
    txn_t       txn;
    line_addr_t line;
    state_e     state;
    wb_t        wb_entry;
  } evict_t;

  // Cycle 1
  logic common_ready;
  logic dropack_room;
  logic flush_ready;
  logic prefer_flush_q;
  logic take_drop;
  logic take_flush;
  logic beat1_q;
  wb_t wb_entry_q;
  evict_t take_evict;

  // Cycle 2 and the slot writes after it
  logic e2_valid_q;
  evict_t e2_q;
  logic to_tracker;
  logic e3_valid_q;
  logic e3_slot_q;
  tracker_t e3_tracker_q;
  data_t beat0_data_q;
  data_t beat1_data_q;

  rsp_out_flit_t dropack_push;
  logic dropack_full;
  logic dropack_empty;
  logic [DROPACK_COUNT_W-1:0] dropack_count;

  logic err_valid_d;

  // Turn-taking between drops and flushes. A drop is not held back by a
  // flush's second beat, because the drop holds up every request behind it on
  // the request link.
  assign dropack_room = (32'(dropack_count) + 32'(e2_valid_q)) < DROPACK_DEPTH;
  assign common_ready = lane_ready_i && dropack_room;
  assign flush_ready = flush_valid_i && wb_free_valid_i && !beat1_q;
  assign take_flush = common_ready && flush_ready && (prefer_flush_q || !drop_valid_i);
  assign take_drop = common_ready && drop_valid_i && !take_flush;

  assign drop_pop_o = take_drop;
  assign dat_pop_o = take_flush || beat1_q;

  always_comb begin
    take_evict = '0;
    if (take_flush) begin
      take_evict.flush = 1'b1;
      take_evict.agent = dat_head_i.src;
      take_evict.txn = dat_head_i.txn;
      take_evict.line = dat_head_i.line;
      take_evict.state = dat_head_i.state;
      take_evict.wb_entry = wb_free_entry_i;
    end else begin
      take_evict.agent = drop_i.src;
      take_evict.txn   = drop_i.txn;
      take_evict.line  = drop_i.line;
      take_evict.state = ST_S;
    end
  end

  assign hz_search_valid_o = take_flush || take_drop;
  assign hz_search_line_o = take_evict.line;

  // Write-back entry and beats
  assign wb_alloc_valid_o = take_flush;
  assign wb_alloc_line_o = dat_head_i.line;
  assign wb_data_valid_o = take_flush || beat1_q;
  assign wb_data_entry_o = beat1_q ? wb_entry_q : wb_free_entry_i;
  assign wb_data_beat_o = beat1_q;
  assign wb_data_o = dat_head_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_flush_q <= 1'b0;
      beat1_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
      e3_slot_q <= 1'b0;
    end else begin
      if (take_flush || take_drop) begin
        prefer_flush_q <= take_drop;
      end
      beat1_q <= take_flush;
      e2_valid_q <= take_flush || take_drop;
      e3_valid_q <= e2_valid_q && e2_q.flush;
      e3_slot_q <= to_tracker;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_flush) begin
      wb_entry_q   <= wb_free_entry_i;
      beat0_data_q <= dat_head_i.data;
    end
    if (beat1_q) begin
      beat1_data_q <= dat_head_i.data;
    end
    if (take_flush || take_drop) begin
      e2_q <= take_evict;
    end
    e3_tracker_q <= tracker_t'(hz_hid_i);
  end

  // Cycle 2: absorb or read-modify-write, then the drop-ack
  assign absorb_valid_o = e2_valid_q && hz_busy_i;
  assign absorb_o.hid = hz_hid_i;
  assign absorb_o.agent = e2_q.agent;
  assign absorb_o.flush = e2_q.flush;
  assign absorb_o.state = e2_q.state;
  assign absorb_o.wb_entry = e2_q.wb_entry;

  assign lane_rmw_valid_o = e2_valid_q && !hz_busy_i;
  assign lane_rmw_o.line = e2_q.line;
  assign lane_rmw_o.agent = e2_q.agent;
  assign lane_rmw_o.flush = e2_q.flush;

  // A tracker's slot takes the flush beats in cycles 3 and 4, after the
  // engine has registered the absorb and its memory data is being dropped.
  assign to_tracker = absorb_valid_o && e2_q.flush && (hz_hid_i < hid_t'(NUM_TRACKERS));
  assign slot_wr_valid_o = to_tracker || e3_slot_q;
  assign slot_wr_tracker_o = e3_slot_q ? e3_tracker_q : tracker_t'(hz_hid_i);
  assign slot_wr_beat_o = e3_slot_q;
  assign slot_wr_data_o = e3_slot_q ? beat1_data_q : beat0_data_q;

  // The slot write of beat 1 would collide with snoop data popped now
  assign dbuf_busy_o = e3_valid_q;

  assign dropack_push = '{
          op: ROUT_DROP_ACK,
          dst: e2_q.agent,
          txn: e2_q.txn,
          hid: '0,
          line: e2_q.line
      };

  sph_fifo #(
      .WIDTH($bits(rsp_out_flit_t)),
      .DEPTH(DROPACK_DEPTH)
  ) u_dropack_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (e2_valid_q),
      .data_i (dropack_push),
      .full_o (dropack_full),
      .pop_i  (dropack_pop_i),
      .data_o (dropack_o),
      .empty_o(dropack_empty),
      .count_o(dropack_count)
  );

  assign dropack_valid_o = !dropack_empty;

  // Second beat of a flush must follow its header
  assign err_valid_d = beat1_q &&
      (dat_head_i.op != DIN_FLUSH || !dat_head_i.beat || dat_head_i.src != e2_q.agent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= err_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    err_o <= '{
        class_: ERR_PROTOCOL,
        set: line_index(e2_q.line),
        way: '0,
        line: e2_q.line,
        agent: e2_q.agent
    };
  end

  `SPH_ASSERT(dropack_no_overflow_a, !(e2_valid_q && dropack_full), clk_i, rst_ni)
  `SPH_ASSERT(evict_ready_a, hz_search_valid_o |-> lane_ready_i, clk_i, rst_ni)
  `SPH_ASSERT(flush_has_entry_a, take_flush |-> wb_free_valid_i, clk_i, rst_ni)
  `SPH_ASSERT(slot_writes_paired_a, to_tracker |=> e3_slot_q, clk_i, rst_ni)

endmodule
