// Outbound response and data links. Control flits from ingress and upgraded
// completions share the response link in turn. A fill, atomic-old or I/O read
// waits in a per-tracker table until no memory data is still due in its slot,
// or starts in the cycle in which its last memory beat is written, and goes
// out as two beats on consecutive cycles. A data-link packet starts only with
// two credits in hand, so it never splits, while an I/O read goes to the
// bridge, which always has room. A completion that has no done-ack name yet
// takes the one offered for its link in the cycle it starts. A stash fill
// has its line in the write-back buffer, so it needs no slot. It waits in a
// short queue and starts when the buffer's read port is granted, taking
// turns with the other packets. Packets of different trackers may leave in
// any order. Both links restart their credit count at link-up.
module sph_rsp_router
  import sph_cfg_pkg::*;
  import sph_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // Retry, resend and drop-ack flits from ingress
    input  logic          ctl_valid_i,
    output logic          ctl_ready_o,
    input  rsp_out_flit_t ctl_i,

    // Completions from the trackers
    input  logic                         comp_valid_i,
    output logic                         comp_ready_o,
    input  comp_req_t                    comp_i,
    input  logic                         comp_named_i,
    // The completion's tracker as a one-hot vector
    input  logic      [NUM_TRACKERS-1:0] comp_trackers_i,

    // Done-ack names offered for packets that start now, and the starts that take one
    input  logic      dat_name_valid_i,
    input  done_ack_t dat_name_i,
    output logic      dat_name_send_o,
    output tracker_t  dat_name_tracker_o,
    input  logic      rsp_name_valid_i,
    input  done_ack_t rsp_name_i,
    output logic      rsp_name_send_o,
    output tracker_t  rsp_name_tracker_o,

    // Memory data still due in each tracker's slot, and the last beat of a
    // read leaving the R queue
    input logic     [NUM_TRACKERS-1:0] slot_wait_i,
    input logic                        rd_last_valid_i,
    input tracker_t                    rd_last_tracker_i,

    // Last beat of a fill read out of its slot, and slots whose fill is taken
    output logic                        fill_done_valid_o,
    output tracker_t                    fill_done_tracker_o,
    output logic     [NUM_TRACKERS-1:0] slot_locked_o,

    // Write-back buffer, stash fill read port
    output logic  wb_rd_valid_o,
    input  logic  wb_rd_ready_i,
    output wb_t   wb_rd_entry_o,
    input  logic  wb_rd_data_valid_i,
    input  logic  wb_rd_data_beat_i,
    input  data_t wb_rd_data_i,

    // Data buffer, fill read port
    output logic     fill_rd_valid_o,
    input  logic     fill_rd_ready_i,
    output tracker_t fill_rd_slot_o,
    input  logic     fill_data_valid_i,
    input  logic     fill_data_beat_i,
    input  data_t    fill_data_i,

    // Response link out
    output logic          rsp_out_valid_o,
    output rsp_out_flit_t rsp_out_flit_o,
    input  logic          rsp_out_credit_i,

    // Data link out
    output logic          dat_out_valid_o,
    output dat_out_flit_t dat_out_flit_o,
    input  logic          dat_out_credit_i,

    // I/O read data to the bridge
    output logic                 io_rd_valid_o,
    output logic  [IO_TXN_W-1:0] io_rd_txn_o,
    output logic                 io_rd_beat_o,
    output data_t                io_rd_data_o
);

  `include "sph_assert.svh"

  localparam int unsigned UPG_DEPTH = 2;
  localparam int unsigned STASH_DEPTH = 4;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [NUM_TRACKERS-1:0] tracker_vec_t;

  localparam credit_t CREDIT_MAX = '1;
  localparam credit_t PACKET_CREDITS = credit_t'(BEATS_PER_LINE);

  // Data packet header as kept per tracker
  typedef struct packed {
    comp_kind_e kind;
    hid_t       ack_hid;
    agent_t     dst;
    txn_t       txn;
    state_e     state;
    line_addr_t line;
  } fill_header_t;

  typedef struct packed {
    tracker_t     tracker;
    logic         named;
    wb_t          entry;
    fill_header_t header;
  } stash_fill_t;

  // Completion intake
  logic comp_upgraded;
  logic comp_take;
  logic fill_take;
  logic slot_take;
  tracker_vec_t slot_take_trackers;
  fill_header_t comp_header;

  // Stash fills
  logic stash_take;
  logic stash_full;
  logic stash_empty;
  stash_fill_t stash_head;
  logic stash_ask;
  logic stash_start;
  logic stash_second_q;
  logic stash_prio_q;
  logic started_q;

  // Upgraded completions
  logic upg_full;
  logic upg_empty;
  logic upg_pop;
  logic upg_named;
  hid_t upg_hid;
  // verilator lint_off UNUSEDSIGNAL
  // Kind and state of an upgraded completion are not sent
  comp_req_t upg_head;
  // verilator lint_on UNUSEDSIGNAL

  // Response link
  credit_t rsp_credit_q;
  credit_t rsp_credit_d;
  logic rsp_send;
  logic rsp_pick_upg;
  logic rsp_prio_upg_q;
  logic rsp_valid_q;
  rsp_out_flit_t rsp_flit_q;

  // Waiting fills and the next one picked
  tracker_vec_t locked_q;
  tracker_vec_t named_q;
  tracker_vec_t waiting_q;
  tracker_vec_t waiting_d;
  tracker_vec_t io_read_q;
  tracker_vec_t ready;
  tracker_vec_t pick_grant;
  tracker_t pick_index;
  logic pick_any;
  logic pick_load;
  logic pick_valid_q;
  tracker_t pick_q;
  logic pick_read_now;
  logic pick_header_due_q;
  logic pick_start;

  // Start in the cycle of the last memory beat
  logic direct_fill;
  logic direct_room;
  logic credit_room;
  logic pick_last;
  logic direct_ready;
  logic direct_try;
  logic direct_start;
  logic direct_fresh_q;

  logic header_read;
  tracker_t header_read_index;
  fill_header_t header_ram_data;
  fill_header_t header;

  // Data link
  credit_t dat_credit_q;
  credit_t dat_credit_d;
  logic start_io;
  logic packet_room;
  logic slot_start;
  logic dat_start;
  tracker_t start_tracker;
  logic beat_valid;
  logic beat;
  data_t beat_data;
  logic start_unnamed;
  logic rename_q;
  hid_t rename_hid_q;
  hid_t dat_hid;
  fill_header_t header_q;
  tracker_t header_tracker_q;
  logic dat_valid_q;
  dat_out_flit_t dat_flit_q;
  logic fill_done_valid_q;
  tracker_t fill_done_tracker_q;

  // Bridge
  logic io_valid_q;
  logic [IO_TXN_W-1:0] io_txn_q;
  logic io_beat_q;
  data_t io_data_q;

  // verilator lint_off UNUSEDSIGNAL
  // Queue occupancy is only needed as full and empty here
  logic [$clog2(UPG_DEPTH+1)-1:0] upg_count;
  logic [$clog2(STASH_DEPTH+1)-1:0] stash_count;
  // verilator lint_on UNUSEDSIGNAL

  // Completion split. Fills from a slot are always taken, because each
  // tracker has its own place in the table. Stash fills are rare and leave
  // within a few cycles, so like upgraded completions they share a short
  // queue and are refused while it is full.
  assign comp_upgraded = (comp_i.kind == COMP_UPGRADED);
  assign comp_ready_o = link_up_i && !(comp_upgraded && upg_full) && !(comp_i.from_wb && stash_full);
  assign comp_take = comp_valid_i && comp_ready_o;
  assign fill_take = comp_take && !comp_upgraded;
  assign slot_take = fill_take && !comp_i.from_wb;
  assign stash_take = fill_take && comp_i.from_wb;

  assign comp_header = '{
          kind: comp_i.kind,
          ack_hid: comp_i.ack_hid,
          dst: comp_i.dst,
          txn: comp_i.txn,
          state: comp_i.state,
          line: comp_i.line
      };

  sph_fifo #(
      .WIDTH($bits(comp_req_t) + 1),
      .DEPTH(UPG_DEPTH)
  ) u_upg_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (comp_take && comp_upgraded),
      .data_i ({comp_named_i, comp_i}),
      .full_o (upg_full),
      .pop_i  (upg_pop),
      .data_o ({upg_named, upg_head}),
      .empty_o(upg_empty),
      .count_o(upg_count)
  );

  // Response link: control flits and upgraded completions take turns
  assign rsp_send = link_up_i && (rsp_credit_q != '0) && (ctl_valid_i || !upg_empty);
  assign rsp_pick_upg = !upg_empty && (!ctl_valid_i || rsp_prio_upg_q);
  assign ctl_ready_o = rsp_send && !rsp_pick_upg;
  assign upg_pop = rsp_send && rsp_pick_upg;

  // Name of an upgraded completion, chosen as it goes
  assign rsp_name_send_o = upg_pop && !upg_named;
  assign rsp_name_tracker_o = upg_head.tracker;
  assign upg_hid = (!upg_named && rsp_name_valid_i) ?
      hid_t'(DONE_ACK_HID_BASE + int'(rsp_name_i)) : upg_head.ack_hid;

  always_comb begin
    rsp_credit_d = rsp_credit_q;
    if (rsp_send) begin
      rsp_credit_d = rsp_credit_d - 1'b1;
    end
    if (rsp_out_credit_i) begin
      rsp_credit_d = rsp_credit_d + 1'b1;
    end
    if (!link_up_i) begin
      rsp_credit_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q <= '0;
      rsp_prio_upg_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_flit_q <= '0;
    end else begin
      rsp_credit_q <= rsp_credit_d;
      rsp_valid_q  <= rsp_send;
      if (rsp_send) begin
        rsp_prio_upg_q <= !rsp_pick_upg;
        if (rsp_pick_upg) begin
          rsp_flit_q <= '{
              op: ROUT_UPGRADED,
              dst: upg_head.dst,
              txn: upg_head.txn,
              hid: upg_hid,
              line: upg_head.line
          };
        end else begin
          rsp_flit_q <= ctl_i;
        end
      end
    end
  end

  assign rsp_out_valid_o = rsp_valid_q;
  assign rsp_out_flit_o = rsp_flit_q;

  // Fill headers by tracker. A pick's header is read when the pick loads and
  // stays on the RAM output until its packet starts, because nothing else
  // reads the RAM while a pick is held. A direct start reads its header in
  // the start cycle and takes it from the RAM output one cycle later. A pick
  // that loads in that cycle reads its header in the next one, and cannot
  // start before.
  // The RAM is given to the direct start whenever one could start, before
  // we know whether its beat is dropped, to keep the R queue head out of the
  // address select. The head's tracker is also the address whenever the
  // arbiter has nothing, which covers a pick of the fill being written.
  assign pick_read_now = pick_load && (pick_any || pick_last) && !direct_ready;
  assign header_read = direct_ready || pick_read_now || pick_header_due_q;

  always_comb begin
    if (direct_ready || (!pick_header_due_q && !pick_any)) begin
      header_read_index = rd_last_tracker_i;
    end else if (pick_header_due_q) begin
      header_read_index = pick_q;
    end else begin
      header_read_index = pick_index;
    end
  end

  sph_ram_1r1w #(
      .WIDTH($bits(fill_header_t)),
      .DEPTH(NUM_TRACKERS)
  ) u_header_ram (
      .clk_i    (clk_i),
      .wr_en_i  (slot_take),
      .wr_addr_i(comp_i.tracker),
      .wr_data_i(comp_header),
      .rd_en_i  (header_read),
      .rd_addr_i(header_read_index),
      .rd_data_o(header_ram_data)
  );

  // A fill whose last memory beat is being written can start at once, if no
  // pick is held and the slot's read port and the credits are there. The
  // beat-0 row was written earlier and the beat-1 row is read one cycle later,
  // after this write. A last beat leaving the R queue is written unless its
  // read is dropped, and then slot_wait is low for its tracker.
  assign direct_ready = rd_last_valid_i && waiting_q[rd_last_tracker_i] && !pick_valid_q &&
      direct_room && fill_rd_ready_i && !stash_second_q;
  assign direct_fill = rd_last_valid_i && slot_wait_i[rd_last_tracker_i] &&
      waiting_q[rd_last_tracker_i];
  assign direct_try = direct_ready && slot_wait_i[rd_last_tracker_i];

  // Otherwise waiting fills whose slot holds all its data are picked in turn.
  // The arbiter sees only slots that are already full, to keep the R queue
  // head out of its requests. A fill whose last beat is being written and that
  // cannot start directly is picked in that cycle when the arbiter has nothing
  // else, since its first read comes a cycle later, and joins the arbiter
  // from the next cycle on. Either way the link loses no cycle.
  assign ready = waiting_q & ~slot_wait_i;
  assign pick_load = !pick_valid_q || pick_start;
  assign pick_last = pick_load && !pick_any && direct_fill && !direct_ready;

  sph_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_pick_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (ready),
      .update_i     (pick_load),
      .grant_o      (pick_grant),
      .grant_index_o(pick_index),
      .grant_valid_o(pick_any)
  );

  // A fill from a slot marks its tracker through the completion's one-hot
  // vector, which keeps the tracker field's decode off the per-tracker flags
  assign slot_take_trackers = slot_take ? comp_trackers_i : '0;

  always_comb begin
    waiting_d = waiting_q;
    if (pick_load) begin
      waiting_d = waiting_d & ~pick_grant;
    end
    if (direct_start || pick_last) begin
      waiting_d[rd_last_tracker_i] = 1'b0;
    end
    waiting_d = waiting_d | slot_take_trackers;
  end

  // I/O reads are marked apart from the header RAM, because a start must know
  // whether it needs credits before its header is read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_read_q <= '0;
      named_q   <= '0;
    end else begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (slot_take_trackers[t]) begin
          io_read_q[t] <= (comp_i.kind == COMP_IO_READ);
          named_q[t]   <= comp_named_i;
        end
      end
    end
  end

  // A taken fill's slot takes no link data until its last beat is out, so a
  // flush or snoop answer that arrives after the fill was settled can neither
  // tear the line nor meet the fill's read of the same row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (slot_take_trackers[t]) begin
          locked_q[t] <= 1'b1;
        end else if (fill_done_valid_q && fill_done_tracker_q == tracker_t'(t)) begin
          locked_q[t] <= 1'b0;
        end
      end
    end
  end

  assign slot_locked_o = locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      pick_valid_q <= 1'b0;
      pick_q <= '0;
      pick_header_due_q <= 1'b0;
    end else begin
      waiting_q <= waiting_d;
      if (pick_load) begin
        pick_valid_q <= pick_any || pick_last;
        pick_q <= pick_any ? pick_index : rd_last_tracker_i;
      end
      pick_header_due_q <= pick_load && pick_any && direct_ready;
    end
  end

  // Stash fills, in the order taken
  sph_fifo #(
      .WIDTH($bits(stash_fill_t)),
      .DEPTH(STASH_DEPTH)
  ) u_stash_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stash_take),
      .data_i ({comp_i.tracker, comp_named_i, comp_i.wb_entry, comp_header}),
      .full_o (stash_full),
      .pop_i  (stash_start),
      .data_o (stash_head),
      .empty_o(stash_empty),
      .count_o(stash_count)
  );

  // A stash fill asks for the read port only where it could start at once:
  // credits in hand and no packet started in the last cycle. On the other
  // packets' turn it asks only while no pick is held. A refused ask costs
  // the link nothing, because the pick or direct start goes instead.
  assign stash_ask = !stash_empty && credit_room && !started_q && (stash_prio_q || !pick_valid_q);
  assign stash_start = stash_ask && wb_rd_ready_i;
  assign wb_rd_valid_o = stash_ask;
  assign wb_rd_entry_o = stash_head.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_second_q <= 1'b0;
      stash_prio_q <= 1'b1;
      started_q <= 1'b0;
    end else begin
      stash_second_q <= stash_start;
      started_q <= dat_start;
      if (stash_start) begin
        stash_prio_q <= 1'b0;
      end else if (slot_start && !stash_empty) begin
        stash_prio_q <= 1'b1;
      end
    end
  end

  // A packet starts with its slot read and, on the data link, both credits
  // taken. A stash fill holds the link for the cycle after its start.
  assign credit_room = link_up_i && dat_credit_q >= PACKET_CREDITS;
  assign direct_room = link_up_i && (io_read_q[rd_last_tracker_i] || credit_room);
  assign start_io = pick_valid_q ? io_read_q[pick_q] : io_read_q[rd_last_tracker_i];
  assign packet_room = link_up_i && (start_io || credit_room) && !stash_start && !stash_second_q;
  assign pick_start = packet_room && pick_valid_q && !pick_header_due_q && fill_rd_ready_i;
  assign direct_start = direct_try && !stash_start;
  assign fill_rd_valid_o = packet_room &&
      ((pick_valid_q && !pick_header_due_q) || (direct_fill && !pick_valid_q));
  assign fill_rd_slot_o = pick_valid_q ? pick_q : rd_last_tracker_i;
  assign slot_start = pick_start || direct_start;
  assign dat_start = slot_start || stash_start;
  assign start_tracker = stash_start ? stash_head.tracker : fill_rd_slot_o;

  // Name of a data packet, chosen in its start cycle and kept for both beats.
  // Without an offer the header's own name, the tracker, stays.
  assign start_unnamed = stash_start ? !stash_head.named : !named_q[fill_rd_slot_o];
  assign dat_name_send_o = dat_start && start_unnamed;
  assign dat_name_tracker_o = start_tracker;
  assign dat_hid = rename_q ? rename_hid_q : header.ack_hid;
  assign header = direct_fresh_q ? header_ram_data : header_q;

  always_comb begin
    dat_credit_d = dat_credit_q;
    if (stash_start || (slot_start && !start_io)) begin
      dat_credit_d = dat_credit_d - PACKET_CREDITS;
    end
    if (dat_out_credit_i) begin
      dat_credit_d = dat_credit_d + 1'b1;
    end
    if (!link_up_i) begin
      dat_credit_d = '0;
    end
  end

  // Beats come back one and two cycles after the start, from the slot or the
  // write-back buffer. The next header can load in the cycle of the second
  // beat, which still goes out with the old one.
  assign beat_valid = fill_data_valid_i || wb_rd_data_valid_i;
  assign beat = wb_rd_data_valid_i ? wb_rd_data_beat_i : fill_data_beat_i;
  assign beat_data = wb_rd_data_valid_i ? wb_rd_data_i : fill_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_credit_q <= '0;
      direct_fresh_q <= 1'b0;
      header_q <= '0;
      header_tracker_q <= '0;
      dat_valid_q <= 1'b0;
      dat_flit_q <= '0;
      fill_done_valid_q <= 1'b0;
      fill_done_tracker_q <= '0;
      rename_q <= 1'b0;
      rename_hid_q <= '0;
    end else begin
      dat_credit_q   <= dat_credit_d;
      direct_fresh_q <= direct_start;
      if (stash_start) begin
        header_q <= stash_head.header;
      end else if (pick_start || direct_fresh_q) begin
        header_q <= header_ram_data;
      end
      if (dat_start) begin
        header_tracker_q <= start_tracker;
        rename_q <= start_unnamed && dat_name_valid_i;
        rename_hid_q <= hid_t'(DONE_ACK_HID_BASE + int'(dat_name_i));
      end
      dat_valid_q <= beat_valid && (header.kind != COMP_IO_READ);
      if (beat_valid) begin
        dat_flit_q <= '{
            op: (header.kind == COMP_ATOMIC_OLD) ? DOUT_ATOMIC_OLD : DOUT_FILL,
            dst: header.dst,
            txn: header.txn,
            hid: dat_hid,
            state: header.state,
            line: header.line,
            beat: beat,
            data: beat_data
        };
      end
      // Beat 0 comes out of the RAM while the beat-1 row is read, so the
      // slot is free from the next cycle on
      fill_done_valid_q <= beat_valid && !beat;
      if (beat_valid && !beat) begin
        fill_done_tracker_q <= header_tracker_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_valid_q <= 1'b0;
    end else begin
      io_valid_q <= fill_data_valid_i && (header.kind == COMP_IO_READ);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_data_valid_i) begin
      io_txn_q  <= header.txn[IO_TXN_W-1:0];
      io_beat_q <= fill_data_beat_i;
      io_data_q <= fill_data_i;
    end
  end

  assign dat_out_valid_o = dat_valid_q;
  assign dat_out_flit_o = dat_flit_q;
  assign io_rd_valid_o = io_valid_q;
  assign io_rd_txn_o = io_txn_q;
  assign io_rd_beat_o = io_beat_q;
  assign io_rd_data_o = io_data_q;
  assign fill_done_valid_o = fill_done_valid_q;
  assign fill_done_tracker_o = fill_done_tracker_q;

  // Assertions
  `SPH_ASSERT_STABLE(ctl_stable_a, ctl_valid_i, ctl_ready_o, ctl_i, clk_i, rst_ni)
  `SPH_ASSERT_STABLE(comp_stable_a, comp_valid_i, comp_ready_o, comp_i, clk_i, rst_ni)
  `SPH_ASSERT(pick_held_a, (pick_valid_q && !pick_start) |=> (pick_valid_q && $stable(pick_q)),
              clk_i, rst_ni)
  `SPH_ASSERT(start_granted_a, slot_start |-> (fill_rd_valid_o && fill_rd_ready_i), clk_i, rst_ni)
  `SPH_ASSERT(
      one_fill_per_tracker_a,
      fill_take |-> !(waiting_q[comp_i.tracker] || (pick_valid_q && pick_q == comp_i.tracker)),
      clk_i, rst_ni)
  `SPH_ASSERT(pick_slot_full_a, pick_valid_q |-> !slot_wait_i[pick_q], clk_i, rst_ni)
  `SPH_ASSERT(stash_fill_kind_a, (comp_valid_i && comp_i.from_wb) |-> comp_i.kind == COMP_FILL,
              clk_i, rst_ni)
  `SPH_ASSERT(stash_one_start_a, !(stash_start && slot_start), clk_i, rst_ni)
  `SPH_ASSERT(stash_credits_a, stash_start |-> credit_room, clk_i, rst_ni)
  `SPH_ASSERT(
      stash_data_follows_a,
      stash_start |=> (wb_rd_data_valid_i && !wb_rd_data_beat_i) ##1
                                      (wb_rd_data_valid_i && wb_rd_data_beat_i),
      clk_i, rst_ni)
  `SPH_ASSERT(one_beat_source_a, !(fill_data_valid_i && wb_rd_data_valid_i), clk_i, rst_ni)
  `SPH_ASSERT(comp_trackers_a,
              comp_valid_i |-> comp_trackers_i == (tracker_vec_t'(1) << comp_i.tracker), clk_i,
              rst_ni)
  `SPH_ASSERT(io_read_named_a, (fill_take && comp_i.kind == COMP_IO_READ) |-> comp_named_i, clk_i,
              rst_ni)
  `SPH_ASSERT(start_locked_a, slot_start |-> locked_q[fill_rd_slot_o], clk_i, rst_ni)
  `SPH_ASSERT(rsp_credit_overflow_a,
              !(rsp_out_credit_i && !rsp_send && rsp_credit_q == CREDIT_MAX), clk_i, rst_ni)
  `SPH_ASSERT(dat_credit_overflow_a,
              !(dat_out_credit_i && !dat_start && dat_credit_q == CREDIT_MAX), clk_i, rst_ni)
  `SPH_ASSERT(no_credit_before_link_up_a, !link_up_i |-> !(rsp_out_credit_i || dat_out_credit_i),
              clk_i, rst_ni)
  `SPH_ASSERT(
      comp_kind_a,
      comp_valid_i |-> comp_i.kind inside {COMP_UPGRADED, COMP_FILL, COMP_ATOMIC_OLD, COMP_IO_READ},
      clk_i, rst_ni)
  `SPH_ASSERT(io_txn_range_a,
              (comp_valid_i && comp_i.kind == COMP_IO_READ) |-> (32'(comp_i.txn) < IO_TXNS), clk_i,
              rst_ni)
  `SPH_ASSERT(
      fill_data_follows_a,
      slot_start |=> (fill_data_valid_i && !fill_data_beat_i) ##1
                                      (fill_data_valid_i && fill_data_beat_i),
      clk_i, rst_ni)
  `SPH_ASSERT(
      dat_beats_back_to_back_a,
      (dat_out_valid_o && !dat_out_flit_o.beat) |=> (dat_out_valid_o && dat_out_flit_o.beat),
      clk_i, rst_ni)
  `SPH_ASSERT(io_beats_back_to_back_a,
              (io_rd_valid_o && !io_rd_beat_o) |=> (io_rd_valid_o && io_rd_beat_o && $stable
              (io_rd_txn_o)), clk_i, rst_ni)
  // verilog_format: off
  `SPH_ASSERT(fill_done_with_beat_zero_a,
              fill_done_valid_o |-> ((dat_out_valid_o && !dat_out_flit_o.beat) ||
                                     (io_rd_valid_o && !io_rd_beat_o)), clk_i, rst_ni)
  // verilog_format: on
  `SPH_ASSERT(one_output_a, !(dat_out_valid_o && io_rd_valid_o), clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(ctl_valid_known_a, ctl_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(comp_valid_known_a, comp_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(slot_wait_known_a, slot_wait_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(wb_rd_ready_known_a, wb_rd_ready_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(wb_rd_data_valid_known_a, wb_rd_data_valid_i, clk_i, rst_ni)
  `SPH_ASSERT_KNOWN(credit_known_a, {rsp_out_credit_i, dat_out_credit_i}, clk_i, rst_ni)

endmodule
