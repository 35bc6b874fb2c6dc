// Front end testbench: ingress and hazard unit against models of the links and units around them
module tb_ingress;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned MAX_TXN_PER_AGENT = 8;
  localparam int unsigned LINK_UP_DELAY = 20;
  localparam int unsigned CLAIM_PRIORITY_CYCLES = 8;

  typedef logic [SF_LINE_W-1:0] cam_line_t;

  // Request as the agents track it
  typedef struct {
    req_flit_t flit;
    bit        retried;
  } agent_req_t;

  // Tracker as the engine model tracks it, with the agents whose snoop data
  // its slot takes, those with a packet on the way that it takes, and the
  // packets to it still in the link buffer
  typedef struct {
    bit         busy;
    bit         looked_up;
    int         hold;
    trk_req_t   req;
    cam_line_t  line;
    agent_vec_t owes;
    agent_vec_t pending;
    int         owed;
    int         queued;
  } engine_trk_t;

  typedef struct {
    bit         flush;
    agent_t     agent;
    txn_t       txn;
    line_addr_t line;
    bit         decided;
  } evict_rec_t;

  // Back-invalidation slot as the slot model tracks it: the agents whose
  // snoop data it takes, those with a packet on the way that it takes, and
  // the packets to it still in the link buffer
  typedef struct {
    bit         busy;
    int         hold;
    int         owed;
    wb_t        wb_entry;
    cam_line_t  line;
    line_addr_t full_line;
    agent_vec_t owes;
    agent_vec_t pending;
    int         queued;
  } slot_rec_t;

  // Protocol error the ingress must log
  typedef struct {
    agent_t     agent;
    line_addr_t line;
  } err_rec_t;

  // Snoop data packet as sent, for the header and data checks
  typedef struct {
    hid_t   hid;
    state_e state;
    data_t  beat0;
    data_t  beat1;
    wb_t    wb_entry;
    line_addr_t slot_line;
  } snoop_rec_t;

  // Snoop data packet to a tracker or slot in the link buffer, decided when it
  // starts
  typedef struct {
    dat_in_flit_t beat;
    snoop_rec_t   rec;
  } link_packet_t;

  // Response flit sent against agent 2's packet to a tracker: its op and
  // sender, whether it names another home id, its gap in cycles to the
  // packet's first beat, and whether the packet must be dropped
  typedef struct {
    rin_op_e     op;
    agent_t      src;
    bit          other_hid;
    int unsigned gap;
    bit          dropped;
  } race_t;

  logic clk;
  logic rst_n;
  logic link_up;

  // Links
  logic req_valid;
  req_flit_t req_flit;
  logic req_credit;
  logic rsp_in_valid;
  rsp_in_flit_t rsp_in_flit;
  logic rsp_in_credit;
  logic dat_in_valid;
  dat_in_flit_t dat_in_flit;
  logic dat_in_credit;

  // Engine
  logic [NUM_TRACKERS-1:0] trk_free;
  logic alloc_valid;
  tracker_t alloc_tracker;
  trk_req_t alloc_req;
  atomic_args_t alloc_args;
  logic alloc_active;
  logic evict_event;
  logic spec_issued_valid;
  tracker_t spec_issued_tracker;
  logic absorb_valid;
  absorb_t absorb;
  logic rsp_out_valid;
  rsp_in_flit_t rsp_out;
  logic snoop_data_valid;
  snoop_data_t snoop_data;
  line_addr_t snoop_data_slot_line;

  // Snoop filter, memory, data buffer
  logic lane_ready;
  logic lane_lk_valid;
  sf_lookup_t lane_lk;
  logic lane_rmw_valid;
  sf_rmw_t lane_rmw;
  logic spec_valid;
  mem_rd_t spec;
  logic spec_ready;
  logic wb_free_valid;
  wb_t wb_free_entry;
  logic wb_alloc_valid;
  line_addr_t wb_alloc_line;
  logic wb_data_valid;
  wb_t wb_data_entry;
  logic wb_data_beat;
  data_t wb_data;
  logic link_wr_valid;
  tracker_t link_wr_slot;
  logic link_wr_beat;
  data_t link_wr_data;

  // Hazard wiring
  logic hz_r_search_valid;
  line_addr_t hz_r_search_line;
  logic hz_r_busy;
  logic hz_r_insert_valid;
  hid_t hz_r_insert_hid;
  logic hz_e_search_valid;
  line_addr_t hz_e_search_line;
  logic hz_e_busy;
  hid_t hz_e_hid;
  logic wake_valid;
  hid_t wake_hid;
  logic release_valid;
  hid_t release_hid;
  logic hz_r_stall;
  logic claim_valid;
  logic claim_ready;
  hid_t claim_hid;
  line_addr_t claim_line;
  logic claim_done_valid;
  logic claim_done_busy;
  hid_t claim_done_hid;
  logic slot_release_valid;
  hid_t slot_release_hid;
  wb_t [NUM_BI_SLOTS-1:0] slot_wb_entry;
  agent_vec_t [NUM_BI_SLOTS-1:0] slot_data_owed;
  agent_vec_t [NUM_TRACKERS-1:0] trk_data_owed;
  line_addr_t [NUM_TRACKERS-1:0] trk_line;
  line_addr_t [NUM_BI_SLOTS-1:0] slot_line;
  line_addr_t [NUM_DONE_ACKS-1:0] done_ack_line;

  logic spec_enable;
  logic io_valid;
  logic io_ready;
  trk_req_t io_req;
  logic ctl_valid;
  logic ctl_ready;
  rsp_out_flit_t ctl;
  logic err_valid;
  err_event_t err;

  sph_ingress dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .link_up_i            (link_up),
      .spec_enable_i        (spec_enable),
      .req_valid_i          (req_valid),
      .req_flit_i           (req_flit),
      .req_credit_o         (req_credit),
      .rsp_in_valid_i       (rsp_in_valid),
      .rsp_in_flit_i        (rsp_in_flit),
      .rsp_in_credit_o      (rsp_in_credit),
      .dat_in_valid_i       (dat_in_valid),
      .dat_in_flit_i        (dat_in_flit),
      .dat_in_credit_o      (dat_in_credit),
      .trk_free_i           (trk_free),
      .trk_data_owed_i      (trk_data_owed),
      .trk_line_i           (trk_line),
      .done_ack_line_i      (done_ack_line),
      .alloc_valid_o        (alloc_valid),
      .alloc_tracker_o      (alloc_tracker),
      .alloc_req_o          (alloc_req),
      .alloc_args_o         (alloc_args),
      .alloc_active_o       (alloc_active),
      .spec_issued_valid_o  (spec_issued_valid),
      .spec_issued_tracker_o(spec_issued_tracker),
      .absorb_valid_o       (absorb_valid),
      .absorb_o             (absorb),
      .rsp_in_valid_o       (rsp_out_valid),
      .rsp_in_o             (rsp_out),
      .snoop_data_valid_o   (snoop_data_valid),
      .snoop_data_o         (snoop_data),
      .snoop_slot_line_o(snoop_data_slot_line),
      .lane_ready_i         (lane_ready),
      .lane_lk_valid_o      (lane_lk_valid),
      .lane_lk_o            (lane_lk),
      .lane_rmw_valid_o     (lane_rmw_valid),
      .lane_rmw_o           (lane_rmw),
      .spec_valid_o         (spec_valid),
      .spec_o               (spec),
      .spec_ready_i         (spec_ready),
      .wb_free_valid_i      (wb_free_valid),
      .wb_free_entry_i      (wb_free_entry),
      .wb_alloc_valid_o     (wb_alloc_valid),
      .wb_alloc_line_o      (wb_alloc_line),
      .wb_data_valid_o      (wb_data_valid),
      .wb_data_entry_o      (wb_data_entry),
      .wb_data_beat_o       (wb_data_beat),
      .wb_data_o            (wb_data),
      .slot_wb_entry_i      (slot_wb_entry),
      .slot_data_owed_i     (slot_data_owed),
      .slot_line_i          (slot_line),
      .link_wr_valid_o      (link_wr_valid),
      .link_wr_slot_o       (link_wr_slot),
      .link_wr_beat_o       (link_wr_beat),
      .link_wr_data_o       (link_wr_data),
      .hz_r_search_valid_o  (hz_r_search_valid),
      .hz_r_search_line_o   (hz_r_search_line),
      .hz_r_busy_i          (hz_r_busy),
      .hz_r_insert_valid_o  (hz_r_insert_valid),
      .hz_r_insert_hid_o    (hz_r_insert_hid),
      .r_stall_i            (hz_r_stall),
      .hz_e_search_valid_o  (hz_e_search_valid),
      .hz_e_search_line_o   (hz_e_search_line),
      .hz_e_busy_i          (hz_e_busy),
      .hz_e_hid_i           (hz_e_hid),
      .wake_valid_i         (wake_valid),
      .wake_hid_i           (wake_hid),
      .io_valid_i           (io_valid),
      .io_ready_o           (io_ready),
      .io_i                 (io_req),
      .ctl_valid_o          (ctl_valid),
      .ctl_ready_i          (ctl_ready),
      .ctl_o                (ctl),
      .evict_event_o        (evict_event),
      .err_valid_o          (err_valid),
      .err_o                (err)
  );

  sph_hazard u_hazard (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .r_search_valid_i    (hz_r_search_valid),
      .r_search_line_i     (hz_r_search_line),
      .r_busy_o            (hz_r_busy),
      .r_insert_valid_i    (hz_r_insert_valid),
      .r_insert_hid_i      (hz_r_insert_hid),
      .r_stall_o           (hz_r_stall),
      .e_search_valid_i    (hz_e_search_valid),
      .e_search_line_i     (hz_e_search_line),
      .e_busy_o            (hz_e_busy),
      .e_active_hid_o      (hz_e_hid),
      .claim_valid_i       (claim_valid),
      .claim_ready_o       (claim_ready),
      .claim_hid_i         (claim_hid),
      .claim_line_i        (claim_line),
      .claim_done_valid_o  (claim_done_valid),
      .claim_done_busy_o   (claim_done_busy),
      .claim_done_hid_o    (claim_done_hid),
      .release_valid_i     (release_valid),
      .release_hid_i       (release_hid),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_hid_i  (slot_release_hid),
      .handoff_valid_i     (1'b0),
      .handoff_hid_i       ('0),
      .handoff_trackers_i  ('0),
      .handoff_to_i        ('0),
      .wake_valid_o        (wake_valid),
      .wake_hid_o          (wake_hid)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Knobs
  int unsigned seed;
  int unsigned pct_lane_ready, pct_spec_ready, pct_wb_free, pct_ctl_ready, pct_send, pct_claim;
  int unsigned pct_io, pct_bad_op;
  int unsigned pct_stash, pct_spec_off;
  int unsigned hold_min, hold_max, free_delay;
  bit generate_on;
  line_addr_t pool[$];

  // Agent side
  agent_req_t outstanding[NUM_AGENTS][txn_t];
  int unsigned grants[NUM_AGENTS];
  int unsigned next_txn[NUM_AGENTS];
  req_flit_t req_send_q[$];
  dat_in_flit_t dat_send_q[$];
  rsp_in_flit_t rsp_send_q[$];
  rsp_in_flit_t rsp_expect_q[$];
  trk_req_t io_q[$];
  trk_req_t io_expect_q[$];
  int unsigned io_txn;
  int req_credits, rsp_credits, dat_credits;

  // Units around the front end
  engine_trk_t trk[NUM_TRACKERS];
  slot_rec_t slot[NUM_BI_SLOTS];

  // Done-ack entries as the engine model holds them: the line of each, zero
  // while it is free, and the packets to it still in the link buffer
  line_addr_t done_ack_held[NUM_DONE_ACKS];
  int done_ack_queued[NUM_DONE_ACKS];
  logic [NUM_TRACKERS-1:0] free_pipe[4];
  hid_t wait_list[cam_line_t][$];
  evict_rec_t evicts[$];
  snoop_rec_t snoop_expect_q[$];
  snoop_rec_t buffer_expect_q[$];
  snoop_rec_t slot_wb_expect_q[$];
  link_packet_t snoop_link_q[$];
  bit flush_beat1_due;
  bit slot_beat1_due;
  wb_t flush_wb_entry;
  bit claim_pending;
  int claim_slot;
  line_addr_t claim_pending_line;
  int unsigned claim_wait;

  int unsigned errors, cycle;
  int unsigned n_err_events, n_resets;
  err_rec_t err_expect_q[$];
  int unsigned n_alloc, n_retry, n_resend_grant, n_resent, n_wait, n_woken, n_spec, n_absorb;
  int unsigned n_rmw, n_dropack, n_snoop, n_rsp, n_slot_writes, n_io;
  int unsigned n_claims, n_claims_busy, n_stalls, n_slot_absorb, n_slot_snoop, n_slot_dirty;
  int unsigned n_bad_snoop, n_first_done_ack_snoop, n_slot_wakes, n_slot_stray, n_slot_repeat;
  int unsigned n_trk_snoop, n_trk_stray, n_trk_repeat, n_trk_answer_race;
  int unsigned n_atomic, n_io_read_spec, n_io_wait, n_evict_events, n_bad_op;
  int unsigned n_parked, n_kept_parked, n_kept_straight, n_pass, n_io_turn, n_park_peak;
  int unsigned n_bad_resend;
  int unsigned tracker_start_cycle;

  // Response flit that leaves the link buffer in this cycle, driven a cycle ago
  logic rsp_leaving_valid;
  rsp_in_flit_t rsp_leaving;
  int unsigned n_stash_lookups, n_stash_woken, n_stash_spec, n_stash_full, n_spec_off;

  // Link requests in arrival order, and those passed by a later one, which
  // must each be refused
  int arrival_q[$];
  bit overtaken[int];

  function automatic home_op_e expected_op(req_op_e op);
    unique case (op)
      REQ_FETCH_OWNED: return HOP_FETCH_OWNED;
      REQ_UPGRADE:     return HOP_UPGRADE;
      REQ_ATOMIC:      return HOP_ATOMIC;
      default:         return HOP_FETCH_SHARED;
    endcase
  endfunction

  function automatic bit stashed(trk_req_t req);
    return req.op == HOP_IO_WRITE && req.stash;
  endfunction

  // A stashed partial write needs the rest of its line, as an atomic does
  function automatic bit wants_spec(trk_req_t req);
    return req.op inside {HOP_FETCH_SHARED, HOP_FETCH_OWNED, HOP_ATOMIC, HOP_IO_READ} ||
        (stashed(req) && !req.io_full);
  endfunction

  function automatic int request_key(agent_t agent, txn_t txn);
    return int'(agent) * (1 << TXN_W) + int'(txn);
  endfunction
  int unsigned io_wait_cycles;
  int unsigned io_park_ahead;

  // Cycles in which an I/O request was first offered, looked up and given
  // its speculative read, by txn
  int unsigned io_offer_at[int];
  int unsigned io_lookup_at[int];
  int unsigned io_spec_at[int];

  function automatic cam_line_t cam(line_addr_t line);
    return line[LINE_ADDR_W-1:SLICE_BITS];
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void build_pool(int unsigned size);
    line_addr_t line;
    pool.delete();
    for (int i = 0; i < size; i++) begin
      line = '0;
      line[SLICE_BITS+:SF_INDEX_W] = SF_INDEX_W'(i * 5);
      line[LINE_ADDR_W-1-:SF_TAG_W] = SF_TAG_W'(i + 1);
      pool.push_back(line);
    end
  endfunction

  function automatic int count_outstanding();
    int total = 0;
    for (int a = 0; a < NUM_AGENTS; a++) total += outstanding[a].num();
    return total;
  endfunction

  // New traffic from the agents and the fabric
  function automatic void generate_traffic();
    req_flit_t flit;
    dat_in_flit_t beat;
    rsp_in_flit_t rsp;
    agent_t agent;
    int busy[$];

    if (!generate_on) return;
    agent = agent_t'($urandom_range(NUM_AGENTS - 1));
    if ($urandom_range(99) < 40 && outstanding[agent].num() < MAX_TXN_PER_AGENT) begin
      flit = '0;
      unique case ($urandom_range(
          9
      ))
        0, 1, 2: flit.op = REQ_FETCH_SHARED;
        3, 4:    flit.op = REQ_FETCH_OWNED;
        5:       flit.op = REQ_UPGRADE;
        6:       flit.op = REQ_ATOMIC;
        default: flit.op = REQ_DROP;
      endcase
      flit.src = agent;
      do begin
        flit.txn = txn_t'(next_txn[agent]++);
      end while (outstanding[agent].exists(
          flit.txn
      ));
      flit.line = pool[$urandom_range(pool.size()-1)];
      flit.atomic_op = atomic_op_e'($urandom_range(2));
      flit.atomic_wide = 1'($urandom);
      flit.atomic_word = 4'($urandom);
      flit.operand = {$urandom, $urandom};
      flit.compare = {$urandom, $urandom};
      outstanding[agent][flit.txn] = '{flit: flit, retried: 0};
      req_send_q.push_back(flit);
      if (flit.op == REQ_DROP) begin
        evicts.push_back('{flush: 0, agent: agent, txn: flit.txn, line: flit.line, decided: 0
                         });
      end
    end

    // Unused op codes are dropped and logged
    if ($urandom_range(999) < pct_bad_op) begin
      flit = '0;
      flit.op = req_op_e'($urandom_range(7, 5));
      flit.src = agent_t'($urandom_range(NUM_AGENTS - 1));
      flit.txn = txn_t'($urandom);
      flit.line = pool[$urandom_range(pool.size()-1)];
      req_send_q.push_back(flit);
      err_expect_q.push_back('{agent: flit.src, line: flit.line});
      n_bad_op++;
    end

    // I/O bridge accesses
    if ($urandom_range(99) < pct_io && io_q.size() < 2) begin
      trk_req_t io;
      io = '0;
      io.op = $urandom_range(1) ? HOP_IO_WRITE : HOP_IO_READ;
      io.txn = txn_t'(io_txn++);
      io.line = pool[$urandom_range(pool.size()-1)];
      // Stash hints only in the stash phase, so the earlier phases draw as before
      if (io.op == HOP_IO_WRITE && pct_stash != 0) begin
        io.io_full = 1'($urandom);
        io.stash = $urandom_range(99) < pct_stash;
        io.stash_target = agent_t'($urandom_range(NUM_AGENTS - 1));
      end
      io_q.push_back(io);
    end

    // Flushes and snoop data
    if ($urandom_range(99) < 8 && dat_send_q.size() < 8) begin
      beat = '0;
      beat.op = DIN_FLUSH;
      beat.src = agent_t'($urandom_range(NUM_AGENTS - 1));
      beat.txn = txn_t'($urandom);
      beat.state = ST_M;
      beat.line = pool[$urandom_range(pool.size()-1)];
      beat.data = {8{$urandom}};
      dat_send_q.push_back(beat);
      evicts.push_back('{flush: 1, agent: beat.src, txn: beat.txn, line: beat.line, decided: 0
                       });
      beat.beat = 1'b1;
      beat.data = ~beat.data;
      dat_send_q.push_back(beat);
    end else if ($urandom_range(99) < 6 && dat_send_q.size() < 8) begin
      // busy slots get half the snoop data, as they are few
      for (int i = 0; i < NUM_BI_SLOTS; i++) begin
        if (slot[i].busy) busy.push_back(SLOT_HID_BASE + i);
      end
      if (busy.size() == 0 || $urandom_range(1)) begin
        busy.delete();
        for (int t = 0; t < NUM_TRACKERS; t++) if (trk[t].busy) busy.push_back(t);
      end
      if (busy.size() != 0) begin
        snoop_rec_t rec;
        beat = '0;
        beat.op = DIN_SNOOP_DATA;
        beat.src = agent_t'($urandom_range(NUM_AGENTS - 1));
        beat.hid = hid_t'(busy[$urandom_range(busy.size()-1)]);
        beat.state = state_e'($urandom_range(4));
        beat.line = pool[$urandom_range(pool.size()-1)];
        beat.data = {8{$urandom}};
        // now and then a home id that takes no snoop data
        if ($urandom_range(99) < 4) begin
          beat.hid = $urandom_range(1) ? hid_t'(DONE_ACK_HID_BASE) :
              hid_t'($urandom_range(DONE_ACK_HID_BASE, (1 << HID_W) - 1));
        end
        rec = '{hid: beat.hid, state: beat.state, beat0: beat.data, beat1: ~beat.data, wb_entry: '0, slot_line: '0};
        if (hid_is_tracker(beat.hid)) begin
          queue_snoop_packet(beat, rec);
        end else if (hid_is_slot(beat.hid)) begin
          queue_snoop_packet(beat, rec);
        end else begin
          unowned_snoop_data(beat);
        end
        dat_send_q.push_back(beat);
        beat.beat = 1'b1;
        beat.data = ~beat.data;
        dat_send_q.push_back(beat);
      end
    end

    // done-ack entries take and give up lines, but not while a packet to
    // them waits in the link buffer
    if ($urandom_range(99) < 5) begin
      int e = $urandom_range(NUM_DONE_ACKS - 1);
      if (done_ack_queued[e] == 0) begin
        done_ack_held[e] = $urandom_range(1) ? pool[$urandom_range(pool.size()-1)] : '0;
      end
    end

    // slot claims from the back-invalidation model
    if (!claim_pending && $urandom_range(99) < pct_claim) begin
      for (int i = 0; i < NUM_BI_SLOTS; i++) begin
        if (!slot[i].busy && !(claim_done_valid_pending(i))) begin
          claim_pending = 1'b1;
          claim_slot = i;
          claim_pending_line = pool[$urandom_range(pool.size()-1)];
          break;
        end
      end
    end

    if ($urandom_range(99) < 20) begin
      rsp = '0;
      rsp.op = rin_op_e'($urandom_range(2));
      rsp.src = agent_t'($urandom_range(NUM_AGENTS - 1));
      rsp.hid = hid_t'($urandom_range(NUM_HOME_IDS - 1));
      rsp_send_q.push_back(rsp);
    end
  endfunction

  // Snoop data to a slot is taken only from an agent that the slot owes and
  // that has no packet taken on the way, and is otherwise dropped and logged
  // with the slot's line (zero for a free slot)
  function automatic void slot_snoop_data(link_packet_t packet);
    dat_in_flit_t beat = packet.beat;
    snoop_rec_t rec = packet.rec;
    int i = int'(beat.hid) - SLOT_HID_BASE;
    if (slot[i].busy && slot[i].owes[beat.src] && !slot[i].pending[beat.src]) begin
      slot[i].owed++;
      slot[i].pending[beat.src] = 1'b1;
      rec.wb_entry = slot[i].wb_entry;
      rec.slot_line = slot[i].full_line;
      if (beat.state inside {ST_M, ST_O}) slot_wb_expect_q.push_back(rec);
      snoop_expect_q.push_back(rec);
      n_slot_snoop++;
    end else begin
      err_expect_q.push_back('{agent: beat.src, line: slot[i].busy ? slot[i].full_line : '0});
      n_slot_stray++;
    end
  endfunction

  function automatic void queue_snoop_packet(dat_in_flit_t beat, snoop_rec_t rec);
    if (hid_is_slot(beat.hid)) slot[int'(beat.hid)-SLOT_HID_BASE].queued++;
    else trk[int'(beat.hid)].queued++;
    snoop_link_q.push_back('{beat: beat, rec: rec});
  endfunction

  function automatic bit answers(logic valid, rsp_in_flit_t rsp, dat_in_flit_t beat);
    return valid && rsp.op inside {RIN_SNOOP_ACK, RIN_FWD_DONE} && rsp.hid == beat.hid &&
        rsp.src == beat.src;
  endfunction

  // Snoop data to a tracker is written to its data slot only from an agent
  // that the tracker takes data from and that has no packet taken on the way,
  // and is otherwise dropped and logged once with the tracker's line (zero for
  // a free tracker). The tracker's vector drops the agent a cycle after its
  // snoop-ack or forward-done leaves the link buffer, and a packet that starts
  // as that answer leaves, or as it arrives, is dropped as well.
  function automatic void tracker_snoop_data(link_packet_t packet);
    dat_in_flit_t beat = packet.beat;
    int t = int'(beat.hid);
    bit race;
    race = answers(rsp_leaving_valid, rsp_leaving, beat) ||
        answers(rsp_in_valid, rsp_in_flit, beat);
    if (trk[t].busy && trk[t].owes[beat.src] && !trk[t].pending[beat.src] && !race) begin
      trk[t].owed++;
      trk[t].pending[beat.src] = 1'b1;
      buffer_expect_q.push_back(packet.rec);
      snoop_expect_q.push_back(packet.rec);
      n_trk_snoop++;
    end else begin
      err_expect_q.push_back('{agent: beat.src, line: trk[t].busy ? trk[t].req.line : '0});
      n_trk_stray++;
      if (trk[t].busy && trk[t].owes[beat.src] && !trk[t].pending[beat.src]) n_trk_answer_race++;
    end
  endfunction

  // Snoop data naming a done-ack entry or an unused home id is dropped and
  // logged with the entry's line, which is zero while the entry is free and
  // for an unused id
  function automatic void unowned_snoop_data(dat_in_flit_t beat);
    line_addr_t line = '0;
    if (hid_is_done_ack(beat.hid)) begin
      done_ack_queued[int'(beat.hid)-DONE_ACK_HID_BASE]++;
      line = done_ack_held[int'(beat.hid)-DONE_ACK_HID_BASE];
    end
    err_expect_q.push_back('{agent: beat.src, line: line});
    n_bad_snoop++;
    if (beat.hid == hid_t'(DONE_ACK_HID_BASE)) n_first_done_ack_snoop++;
  endfunction

  // A slot whose claim is in cycle 2 is not free yet
  bit claim_in_flight;
  int claim_in_flight_slot;
  function automatic bit claim_done_valid_pending(int i);
    return claim_in_flight && claim_in_flight_slot == i;
  endfunction

  // An agent resends once it holds both a retry and a grant, or with
  // resend_hold set only once nothing is parked. While bad_resends is set,
  // that many resends go out with an unused op code instead, and their
  // refused requests are given up.
  bit resend_hold;
  int unsigned bad_resends;

  function automatic void resend_retried();
    if (resend_hold && dut.park_used_o != '0) return;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (grants[a] == 0) continue;
      foreach (outstanding[a][txn]) begin
        if (outstanding[a][txn].retried && !outstanding[a][txn].flit.resend) begin
          req_flit_t flit;
          flit = outstanding[a][txn].flit;
          flit.resend = 1'b1;
          if (bad_resends != 0) begin
            flit.op = req_op_e'($urandom_range(7, 5));
            outstanding[a].delete(txn);
            err_expect_q.push_back('{agent: flit.src, line: flit.line});
            bad_resends--;
            n_bad_resend++;
          end else begin
            outstanding[a][txn].flit.resend = 1'b1;
          end
          req_send_q.push_back(flit);
          grants[a]--;
          n_resent++;
          break;
        end
      end
    end
  endfunction

  // Inputs for the coming cycle
  task automatic drive();
    int ready[$];
    rsp_leaving_valid = rsp_in_valid;
    rsp_leaving = rsp_in_flit;
    req_valid = 1'b0;
    dat_in_valid = 1'b0;
    rsp_in_valid = 1'b0;
    if (link_up && req_credits > 0 && req_send_q.size() != 0 && $urandom_range(99) < pct_send) begin
      req_valid = 1'b1;
      req_flit  = req_send_q.pop_front();
      req_credits--;
    end
    // the two beats of a packet go out back to back
    if (link_up && dat_send_q.size() != 0 && dat_credits > 0 &&
        (dat_send_q[0].beat || (dat_credits >= 2 && $urandom_range(
            99
        ) < pct_send))) begin
      dat_in_valid = 1'b1;
      dat_in_flit  = dat_send_q.pop_front();
      dat_credits--;
    end
    if (link_up && rsp_credits > 0 && rsp_send_q.size() != 0) begin
      rsp_in_valid = 1'b1;
      rsp_in_flit  = rsp_send_q.pop_front();
      rsp_credits--;
      rsp_expect_q.push_back(rsp_in_flit);
    end

    io_valid = (io_q.size() != 0);
    if (io_valid) io_req = io_q[0];
    lane_ready = ($urandom_range(99) < pct_lane_ready);
    spec_ready = ($urandom_range(99) < pct_spec_ready);
    if (pct_spec_off != 0) spec_enable = ($urandom_range(99) >= pct_spec_off);
    wb_free_valid = ($urandom_range(99) < pct_wb_free);
    wb_free_entry = wb_t'($urandom);
    ctl_ready = ($urandom_range(99) < pct_ctl_ready);
    trk_free = free_pipe[free_delay];

    // one release a cycle, from a tracker that has done its lookup and its work
    release_valid = 1'b0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (trk[t].busy && trk[t].looked_up && trk[t].hold == 0 && trk[t].owed == 0 &&
          trk[t].queued == 0) begin
        ready.push_back(t);
      end
    end
    if (ready.size() != 0) begin
      release_valid = 1'b1;
      release_hid   = hid_t'(ready[$urandom_range(ready.size()-1)]);
    end

    // a slot ends once its time is up and its snoop data is in
    ready.delete();
    slot_release_valid = 1'b0;
    for (int i = 0; i < NUM_BI_SLOTS; i++) begin
      if (slot[i].busy && slot[i].hold == 0 && slot[i].owed == 0 && slot[i].queued == 0) begin
        ready.push_back(i);
      end
    end
    if (ready.size() != 0) begin
      slot_release_valid = 1'b1;
      slot_release_hid = hid_t'(SLOT_HID_BASE + ready[$urandom_range(ready.size()-1)]);
    end

    claim_valid = claim_pending;
    claim_hid = hid_t'(SLOT_HID_BASE + claim_slot);
    claim_line = claim_pending_line;
    for (int i = 0; i < NUM_BI_SLOTS; i++) begin
      slot_wb_entry[i] = slot[i].wb_entry;
      slot_data_owed[i] = slot[i].busy ? slot[i].owes : '0;
      slot_line[i] = slot[i].busy ? slot[i].full_line : '0;
    end
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      trk_data_owed[t] = trk[t].busy ? trk[t].owes : '0;
      trk_line[t] = trk[t].busy ? trk[t].req.line : '0;
    end
    for (int e = 0; e < NUM_DONE_ACKS; e++) done_ack_line[e] = done_ack_held[e];
  endtask

  // Outputs of this cycle against the models
  task automatic check();
    tracker_t  t;
    cam_line_t line;

    // snoop data to a tracker or slot leaves the link buffer, and a repeat of
    // a taken packet that the vector does not show yet
    if (dut.snp_start && (hid_is_slot(dut.dat_head.hid) || hid_is_tracker(dut.dat_head.hid))) begin
      if (snoop_link_q.size() == 0 || snoop_link_q[0].beat.hid != dut.dat_head.hid ||
          snoop_link_q[0].beat.src != dut.dat_head.src) begin
        fail("snoop data started out of order");
      end else if (hid_is_slot(dut.dat_head.hid)) begin
        slot[int'(dut.dat_head.hid)-SLOT_HID_BASE].queued--;
        if (dut.snp_in_flight) n_slot_repeat++;
        slot_snoop_data(snoop_link_q.pop_front());
      end else begin
        trk[int'(dut.dat_head.hid)].queued--;
        if (dut.snp_in_flight) n_trk_repeat++;
        tracker_start_cycle = cycle;
        tracker_snoop_data(snoop_link_q.pop_front());
      end
    end
    if (dut.snp_start && hid_is_done_ack(dut.dat_head.hid)) begin
      done_ack_queued[int'(dut.dat_head.hid)-DONE_ACK_HID_BASE]--;
    end

    // credits
    if (!link_up && (req_credit || rsp_in_credit || dat_in_credit)) fail("credit while link down");
    if (req_credit) req_credits++;
    if (rsp_in_credit) rsp_credits++;
    if (dat_in_credit) dat_credits++;
    if (req_credits > REQ_LINK_DEPTH || rsp_credits > RSP_LINK_DEPTH ||
        dat_credits > DAT_LINK_DEPTH) begin
      fail("more credits than buffer slots");
    end

    // releases first, then lane E, then lane R
    if (release_valid) begin
      t = tracker_t'(release_hid);
      line = trk[t].line;
      if (wait_list[line][0] != release_hid) fail($sformatf("tracker %0d released but not active", t));
      void'(wait_list[line].pop_front());
      if (wait_list[line].size() == 0) wait_list.delete(line);
      trk[t].busy = 1'b0;
      trk[t].looked_up = 1'b0;
    end
    if (slot_release_valid) begin
      int i = int'(slot_release_hid) - SLOT_HID_BASE;
      line = slot[i].line;
      if (wait_list[line][0] != slot_release_hid) fail($sformatf("slot %0d released but not active", i));
      void'(wait_list[line].pop_front());
      if (wait_list[line].size() == 0) wait_list.delete(line);
      else n_slot_wakes++;
      slot[i].busy = 1'b0;
    end

    // lane E cycle 2, each eviction counted once
    if (evict_event != (absorb_valid || lane_rmw_valid)) fail("eviction event");
    if (evict_event) n_evict_events++;
    if (absorb_valid || lane_rmw_valid) begin
      int index = -1;
      line_addr_t eline;
      agent_t eagent;
      eline  = absorb_valid ? 'x : lane_rmw.line;
      eagent = absorb_valid ? absorb.agent : lane_rmw.agent;
      foreach (evicts[i]) begin
        if (!evicts[i].decided && evicts[i].agent == eagent &&
            evicts[i].flush == (absorb_valid ? absorb.flush : lane_rmw.flush) &&
            (absorb_valid || evicts[i].line == eline)) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        fail("eviction outcome without an eviction");
      end else begin
        line = cam(evicts[index].line);
        evicts[index].decided = 1'b1;
        if (absorb_valid) begin
          n_absorb++;
          if (!wait_list.exists(line) || wait_list[line][0] != absorb.hid) begin
            fail($sformatf("absorb by %0d is not the active entry", absorb.hid));
          end
          if (hid_is_slot(absorb.hid)) n_slot_absorb++;
        end else begin
          n_rmw++;
          if (wait_list.exists(line)) fail("read-modify-write on a busy line");
        end
      end
    end
    if (absorb_valid && lane_rmw_valid) fail("absorb and read-modify-write together");

    // lane R cycle 2
    if (alloc_valid) begin
      req_flit_t flit;
      t = alloc_tracker;
      n_alloc++;
      if (trk[t].busy) fail($sformatf("tracker %0d allocated twice", t));
      if (alloc_req.op inside {HOP_IO_READ, HOP_IO_WRITE}) begin
        n_io++;
        if (io_expect_q.size() == 0 || io_expect_q[0] != alloc_req) begin
          fail("I/O allocation out of order");
        end else begin
          void'(io_expect_q.pop_front());
        end
      end else if (!outstanding[alloc_req.agent].exists(alloc_req.txn)) begin
        fail("allocation for no outstanding request");
      end else begin
        int key;
        key = request_key(alloc_req.agent, alloc_req.txn);
        while (arrival_q.size() != 0 && arrival_q[0] != key) begin
          overtaken[arrival_q.pop_front()] = 1'b1;
        end
        if (arrival_q.size() == 0) fail("allocated request never arrived");
        else void'(arrival_q.pop_front());
        flit = outstanding[alloc_req.agent][alloc_req.txn].flit;
        if (alloc_req.line != flit.line || alloc_req.op != expected_op(flit.op) ||
            alloc_req.io_full || alloc_req.stash) begin
          fail("allocated request differs from the flit");
        end
        if (alloc_req.op == HOP_ATOMIC) begin
          n_atomic++;
          if (alloc_args.op != flit.atomic_op || alloc_args.wide != flit.atomic_wide ||
              alloc_args.word != flit.atomic_word || alloc_args.operand != flit.operand ||
              alloc_args.compare != flit.compare) begin
            fail("atomic arguments differ from the flit");
          end
        end
        outstanding[alloc_req.agent].delete(alloc_req.txn);
      end
      line = cam(alloc_req.line);
      trk[t] = '{
          busy: 1,
          looked_up: 0,
          hold: $urandom_range(hold_max, hold_min),
          req: alloc_req,
          line: line,
          owes: agent_vec_t'({$urandom, $urandom}),
          pending: '0,
          owed: 0,
          queued: 0
      };
      if (alloc_active != !wait_list.exists(line)) begin
        fail($sformatf(
             "tracker %0d active %b, line busy %b", t, alloc_active, wait_list.exists(line)));
      end
      wait_list[line].push_back(hid_t'(t));
      if (!alloc_active) n_wait++;
    end

    // claim outcome in cycle 2, then the claim port with its bound
    claim_in_flight = 1'b0;
    if (claim_done_valid) begin
      int i = int'(claim_done_hid) - SLOT_HID_BASE;
      line = slot[i].line;
      n_claims++;
      if (alloc_valid) fail("claim and allocation in one cycle");
      if (claim_done_busy != wait_list.exists(line)) begin
        fail($sformatf("claim of slot %0d busy %b, line busy %b", i, claim_done_busy,
                       wait_list.exists(line)));
      end
      if (claim_done_busy) begin
        n_claims_busy++;
      end else begin
        wait_list[line].push_back(claim_done_hid);
        slot[i].busy = 1'b1;
        slot[i].hold = $urandom_range(hold_max, hold_min);
        slot[i].owed = 0;
        slot[i].wb_entry = wb_t'($urandom);
        slot[i].owes = '1;
        slot[i].pending = '0;
      end
    end
    if (hz_r_stall) begin
      n_stalls++;
      if (hz_r_search_valid) fail("lane R searched in a stall cycle");
    end
    if (claim_valid && claim_ready) begin
      claim_pending = 1'b0;
      claim_wait = 0;
      claim_in_flight = 1'b1;
      claim_in_flight_slot = claim_slot;
      slot[claim_slot].line = cam(claim_line);
      slot[claim_slot].full_line = claim_line;
    end else if (claim_valid) begin
      claim_wait++;
      if (claim_wait > CLAIM_PRIORITY_CYCLES) fail("claim waited past its bound");
    end

    // lookups: a new active request or the oldest waiter of a line
    if (lane_lk_valid) begin
      t = tracker_t'(lane_lk.hid);
      if (!trk[t].busy || trk[t].looked_up) fail($sformatf("lookup for tracker %0d", t));
      if (!wait_list.exists(trk[t].line) || wait_list[trk[t].line][0] != t) begin
        fail($sformatf("lookup for tracker %0d, which is not its line's oldest", t));
      end
      if (!(alloc_valid && alloc_tracker == t)) n_woken++;
      if (lane_lk.alloc != (trk[t].req.op inside {HOP_FETCH_SHARED, HOP_FETCH_OWNED, HOP_UPGRADE}))
          begin
        fail("lookup alloc bit");
      end
      if (lane_lk.stash != stashed(trk[t].req)) fail($sformatf("lookup stash bit, tracker %0d", t));
      if (lane_lk.stash) begin
        n_stash_lookups++;
        if (!(alloc_valid && alloc_tracker == t)) n_stash_woken++;
      end
      trk[t].looked_up = 1'b1;
    end
    if (alloc_valid && alloc_active && !(lane_lk_valid && lane_lk.hid == hid_t'(alloc_tracker)))
        begin
      fail("active allocation without its lookup");
    end
    // Reads go out ahead of every lookup that may need memory data, and
    // speculative reads are off while the enable is low. Unstashed I/O writes
    // and stashed writes of the whole line never need one.
    if (lane_lk_valid) begin
      t = tracker_t'(lane_lk.hid);
      if (spec_enable && spec_ready && wants_spec(trk[t].req) && !spec_valid) begin
        fail($sformatf("no speculative read for tracker %0d", t));
      end
      if (!spec_enable && wants_spec(trk[t].req)) n_spec_off++;
      if (stashed(trk[t].req) && trk[t].req.io_full && spec_enable && spec_ready) n_stash_full++;
    end
    if (spec_valid) begin
      n_spec++;
      if (!lane_lk_valid || spec.tracker != tracker_t'(lane_lk.hid) || !spec_ready ||
          !spec_enable || spec.line != trk[spec.tracker].req.line ||
          !wants_spec(trk[spec.tracker].req)) begin
        fail("speculative read");
      end
      if (trk[spec.tracker].req.op == HOP_IO_READ) n_io_read_spec++;
      if (stashed(trk[spec.tracker].req)) n_stash_spec++;
    end
    if (spec_issued_valid != spec_valid) fail("spec issued");

    // write-back entry takes both flush beats, or both beats of a slot's M or O snoop data
    if (link_wr_valid) n_slot_writes++;
    if (flush_beat1_due) begin
      if (!wb_data_valid || !wb_data_beat || wb_data_entry != flush_wb_entry) begin
        fail("second flush beat to the write-back entry");
      end
      flush_beat1_due = 1'b0;
    end else if (slot_beat1_due) begin
      if (!wb_data_valid || !wb_data_beat || wb_data_entry != slot_wb_expect_q[0].wb_entry ||
          wb_data != slot_wb_expect_q[0].beat1) begin
        fail("second beat of slot snoop data to its write-back entry");
      end
      void'(slot_wb_expect_q.pop_front());
      slot_beat1_due = 1'b0;
      n_slot_dirty++;
    end else if (wb_alloc_valid) begin
      if (!wb_free_valid || !wb_data_valid || wb_data_beat || wb_data_entry != wb_free_entry) begin
        fail("first flush beat to the write-back entry");
      end
      flush_beat1_due = 1'b1;
      flush_wb_entry  = wb_free_entry;
    end else if (wb_data_valid) begin
      if (slot_wb_expect_q.size() == 0) begin
        fail("write-back data without a flush or slot snoop data");
      end else if (wb_data_beat || wb_data_entry != slot_wb_expect_q[0].wb_entry ||
                   wb_data != slot_wb_expect_q[0].beat0) begin
        fail("first beat of slot snoop data to its write-back entry");
      end
      slot_beat1_due = 1'b1;
    end

    // response link passes straight through
    if (rsp_out_valid) begin
      n_rsp++;
      if (rsp_expect_q.size() == 0 || rsp_out != rsp_expect_q[0]) fail("response flit");
      else void'(rsp_expect_q.pop_front());
    end

    // a tracker's vector drops the agent of any snoop-ack or forward-done
    if (rsp_leaving_valid && rsp_leaving.op inside {RIN_SNOOP_ACK, RIN_FWD_DONE} &&
        hid_is_tracker(rsp_leaving.hid)) begin
      trk[int'(rsp_leaving.hid)].owes[rsp_leaving.src] = 1'b0;
    end

    // control stream
    if (ctl_valid && ctl_ready) begin
      unique case (ctl.op)
        ROUT_RETRY: begin
          n_retry++;
          if (!outstanding[ctl.dst].exists(ctl.txn)) fail("retry for nothing outstanding");
          else if (outstanding[ctl.dst][ctl.txn].flit.resend) fail("resent request retried");
          else if (outstanding[ctl.dst][ctl.txn].retried) fail("request retried twice");
          else outstanding[ctl.dst][ctl.txn].retried = 1'b1;
          begin
            int key;
            key = request_key(ctl.dst, ctl.txn);
            if (overtaken.exists(key)) begin
              overtaken.delete(key);
            end else begin
              foreach (arrival_q[i]) begin
                if (arrival_q[i] == key) begin
                  arrival_q.delete(i);
                  break;
                end
              end
            end
          end
        end
        ROUT_RESEND: begin
          n_resend_grant++;
          grants[ctl.dst]++;
        end
        ROUT_DROP_ACK: begin
          int index = -1;
          n_dropack++;
          foreach (evicts[i]) begin
            if (evicts[i].decided && evicts[i].agent == ctl.dst && evicts[i].txn == ctl.txn &&
                evicts[i].line == ctl.line) begin
              index = i;
              break;
            end
          end
          if (index < 0) begin
            fail("drop-ack for no decided eviction");
          end else begin
            if (!evicts[index].flush) outstanding[ctl.dst].delete(ctl.txn);
            evicts.delete(index);
          end
        end
        default: fail("upgraded on the control stream");
      endcase
    end

    // A waiting bridge access lets at most one parked request go first
    if (io_valid && dut.u_lane_r.take_park) begin
      io_park_ahead++;
      if (io_park_ahead > 1) fail("bridge access waited behind a second parked request");
    end
    if (io_valid && !io_offer_at.exists(int'(io_req.txn))) io_offer_at[int'(io_req.txn)] = cycle;
    if (lane_lk_valid && trk[tracker_t'(lane_lk.hid)].req.op inside {HOP_IO_READ, HOP_IO_WRITE})
    begin
      io_lookup_at[int'(trk[tracker_t'(lane_lk.hid)].req.txn)] = cycle;
    end
    if (spec_valid && trk[spec.tracker].req.op inside {HOP_IO_READ, HOP_IO_WRITE}) begin
      io_spec_at[int'(trk[spec.tracker].req.txn)] = cycle;
    end
    if (io_valid && io_ready) begin
      io_park_ahead = 0;
      io_expect_q.push_back(io_q.pop_front());
      if (io_wait_cycles > 20) n_io_wait++;
      io_wait_cycles = 0;
    end else if (io_valid) begin
      io_wait_cycles++;
    end

    // Arrivals and park events
    if (req_valid && req_flit.op inside {REQ_FETCH_SHARED, REQ_FETCH_OWNED, REQ_UPGRADE, REQ_ATOMIC})
    begin
      arrival_q.push_back(request_key(req_flit.src, req_flit.txn));
    end
    if (dut.park_push) n_parked++;
    if (dut.kept_use_valid && dut.park_push) n_kept_parked++;
    if (dut.kept_use_valid && !dut.park_push) n_kept_straight++;
    if (dut.u_lane_r.take_io && dut.park_valid) n_io_turn++;
    if (int'(dut.park_used_o) > n_park_peak) n_park_peak = int'(dut.park_used_o);
    if (int'(dut.park_used_o) + int'(dut.park_kept_o) > PARK_ENTRIES) fail("park over its size");

    // Protocol errors carry the agent and the line, in any order between sources
    if (err_valid) begin
      int index = -1;
      foreach (err_expect_q[i]) begin
        if (err_expect_q[i].agent == err.agent && err_expect_q[i].line == err.line) begin
          index = i;
          break;
        end
      end
      if (err.class_ != ERR_PROTOCOL || index < 0 || err.set != line_index(err.line) ||
          err.way != '0) begin
        fail($sformatf("error event class %0d agent %0d line %h set %h way %0d", err.class_,
                       err.agent, err.line, err.set, err.way));
      end else begin
        err_expect_q.delete(index);
        n_err_events++;
      end
    end
  endtask

  // Snoop data header after both beats are written
  always @(negedge clk) begin
    if (rst_n) begin
      if (snoop_data_valid) begin
        n_snoop++;
        if (snoop_expect_q.size() == 0 || snoop_data.hid != snoop_expect_q[0].hid ||
            snoop_data.state != snoop_expect_q[0].state) begin
          fail("snoop data header");
        end else begin
          if (hid_is_slot(snoop_data.hid)) begin
            if (snoop_data_slot_line != snoop_expect_q[0].slot_line) begin
              fail($sformatf("snoop data to slot %0d carries line %h, expected %h taken at its start",
                             snoop_data.hid - SLOT_HID_BASE, snoop_data_slot_line,
                             snoop_expect_q[0].slot_line));
            end
            slot[snoop_data.hid-SLOT_HID_BASE].owed--;
            slot[snoop_data.hid-SLOT_HID_BASE].owes[snoop_data.agent] = 1'b0;
            slot[snoop_data.hid-SLOT_HID_BASE].pending[snoop_data.agent] = 1'b0;
          end else if (hid_is_tracker(snoop_data.hid)) begin
            trk[snoop_data.hid].owed--;
            trk[snoop_data.hid].owes[snoop_data.agent] = 1'b0;
            trk[snoop_data.hid].pending[snoop_data.agent] = 1'b0;
          end
          void'(snoop_expect_q.pop_front());
        end
      end
    end
  end

  // Flush slot writes follow the absorb in the next two cycles
  int absorb_age  [$];
  int absorb_hid_q[$];
  always @(negedge clk) begin
    if (rst_n) begin
      bit flush_write_now;
      flush_write_now = 1'b0;
      foreach (absorb_age[i]) absorb_age[i]++;
      if (absorb_age.size() != 0 && absorb_age[0] >= 1) begin
        flush_write_now = 1'b1;
        if (!link_wr_valid || int'(link_wr_slot) != absorb_hid_q[0] ||
            link_wr_beat != (absorb_age[0] == 2)) begin
          fail($sformatf(
               "flush beat %0d for tracker %0d missing", absorb_age[0] - 1, absorb_hid_q[0]));
        end
        if (absorb_age[0] == 2) begin
          void'(absorb_age.pop_front());
          void'(absorb_hid_q.pop_front());
        end
      end
      if (absorb_valid && absorb.flush && absorb.hid < hid_t'(NUM_TRACKERS)) begin
        absorb_age.push_back(0);
        absorb_hid_q.push_back(int'(absorb.hid));
      end
      // snoop data writes to a tracker's slot: beat 0 then beat 1
      if (link_wr_valid && !flush_write_now) begin
        if (buffer_expect_q.size() == 0) begin
          fail("snoop data written to the data buffer unasked");
        end else if (link_wr_slot != tracker_t'(buffer_expect_q[0].hid) ||
                     link_wr_data != (link_wr_beat ? buffer_expect_q[0].beat1 :
                                                     buffer_expect_q[0].beat0)) begin
          fail($sformatf("snoop data beat %0d for tracker %0d", link_wr_beat, link_wr_slot));
        end else if (link_wr_beat) begin
          void'(buffer_expect_q.pop_front());
        end
      end
    end
  end

  task automatic step();
    drive();
    @(negedge clk);
    check();
    resend_retried();
    generate_traffic();
    for (int i = 3; i > 0; i--) free_pipe[i] = free_pipe[i-1];
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      free_pipe[0][t] = !trk[t].busy;
      if (trk[t].busy && trk[t].looked_up && trk[t].hold > 0) trk[t].hold--;
    end
    for (int i = 0; i < NUM_BI_SLOTS; i++) begin
      if (slot[i].busy && slot[i].hold > 0) slot[i].hold--;
    end
    @(posedge clk);
    #1;
    cycle++;
  endtask

  // Pass-through of a tail write into the row read ahead (RAM builds)
  if (PARK_ENTRIES > 32) begin : gen_pass_count
    always @(negedge clk) if (rst_n && dut.u_park.gen_ram.pass_q && dut.park_valid) n_pass++;
  end

  // Reset with traffic in flight. The partners are reset with the home, so
  // every model drops its state and the credits start again from zero.
  task automatic reset_mid_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    link_up = 1'b0;
    req_valid = 1'b0;
    dat_in_valid = 1'b0;
    rsp_in_valid = 1'b0;
    rsp_leaving_valid = 1'b0;
    io_valid = 1'b0;
    release_valid = 1'b0;
    slot_release_valid = 1'b0;
    claim_valid = 1'b0;
    claim_pending = 1'b0;
    claim_in_flight = 1'b0;
    claim_wait = 0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      outstanding[a].delete();
      grants[a] = 0;
    end
    err_expect_q.delete();
    req_send_q.delete();
    dat_send_q.delete();
    rsp_send_q.delete();
    rsp_expect_q.delete();
    io_q.delete();
    io_expect_q.delete();
    io_park_ahead = 0;
    arrival_q.delete();
    overtaken.delete();
    wait_list.delete();
    evicts.delete();
    snoop_expect_q.delete();
    buffer_expect_q.delete();
    slot_wb_expect_q.delete();
    snoop_link_q.delete();
    absorb_age.delete();
    absorb_hid_q.delete();
    flush_beat1_due = 1'b0;
    slot_beat1_due = 1'b0;
    for (int i = 0; i < NUM_BI_SLOTS; i++) slot[i] = '{busy: 0, hold: 0, owed: 0, wb_entry: '0, line: '0, full_line: '0, owes: '0, pending: '0, queued: 0};
    done_ack_held = '{default: '0};
    done_ack_queued = '{default: 0};
    req_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    for (int i = 0; i < 4; i++) free_pipe[i] = '1;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      trk[t] = '{busy: 0, looked_up: 0, hold: 0, req: '0, line: '0, owes: '0, pending: '0, owed: 0, queued: 0};
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (LINK_UP_DELAY) step();
    link_up = 1'b1;
    n_resets++;
  endtask

  function automatic void check_errors_done();
    foreach (err_expect_q[i]) begin
      fail($sformatf("no error event for agent %0d line %h", err_expect_q[i].agent,
                     err_expect_q[i].line));
    end
    err_expect_q.delete();
  endfunction

  function automatic dat_in_flit_t data_flit(din_op_e op, agent_t src, line_addr_t line, bit beat);
    dat_in_flit_t flit;
    flit = '0;
    flit.op = op;
    flit.src = src;
    flit.txn = txn_t'($urandom);
    flit.state = ST_M;
    flit.line = line;
    flit.beat = beat;
    flit.data = {8{$urandom}};
    return flit;
  endfunction

  // Protocol errors from every source of the ingress back to back: unused op
  // codes, lone second beats, snoop data for a done-ack entry whose second beat
  // is wrong too (one record, with the entry's line), and flushes whose second
  // beat comes from another agent. Every one must be logged with its agent
  // and line.
  task automatic error_burst();
    pct_send = 100;
    pct_lane_ready = 100;
    pct_ctl_ready = 100;
    for (int i = 0; i < 16; i++) begin
      req_flit_t flit;
      flit = '0;
      flit.op = req_op_e'(5 + i % 3);
      flit.src = agent_t'(i % NUM_AGENTS);
      flit.txn = txn_t'(i);
      flit.line = pool[i%pool.size()];
      req_send_q.push_back(flit);
      err_expect_q.push_back('{agent: flit.src, line: flit.line});
    end
    for (int i = 0; i < 6; i++) begin
      dat_in_flit_t beat;
      agent_t agent;
      line_addr_t line;
      agent = agent_t'($urandom_range(NUM_AGENTS - 1));
      line = pool[$urandom_range(pool.size()-1)];
      unique case (i % 3)
        0: begin
          dat_send_q.push_back(data_flit(DIN_SNOOP_DATA, agent, line, 1'b1));
          err_expect_q.push_back('{agent: agent, line: line});
        end
        1: begin
          beat = data_flit(DIN_SNOOP_DATA, agent, line, 1'b0);
          beat.hid = hid_t'(DONE_ACK_HID_BASE);
          unowned_snoop_data(beat);
          dat_send_q.push_back(beat);
          dat_send_q.push_back(data_flit(DIN_FLUSH, agent_t'(agent + 1), line, 1'b1));
        end
        default: begin
          beat = data_flit(DIN_FLUSH, agent, line, 1'b0);
          evicts.push_back('{flush: 1, agent: agent, txn: beat.txn, line: line, decided: 0});
          dat_send_q.push_back(beat);
          dat_send_q.push_back(data_flit(DIN_FLUSH, agent_t'(agent + 1), line, 1'b1));
          err_expect_q.push_back('{agent: agent, line: line});
        end
      endcase
    end
    while ((req_send_q.size() != 0 || dat_send_q.size() != 0 || evicts.size() != 0) &&
           cycle < MAX_CYCLES - 1000) begin
      step();
    end
    repeat (40) step();
    check_errors_done();
  endtask

  // Requests to different lines, one per agent in turn
  function automatic void send_spread(int unsigned count, req_op_e op);
    build_pool(count);
    for (int i = 0; i < count; i++) begin
      req_flit_t flit;
      agent_t agent;
      agent = agent_t'(i % NUM_AGENTS);
      flit = '0;
      flit.op = op;
      flit.src = agent;
      flit.txn = txn_t'(next_txn[agent]++);
      flit.line = pool[i];
      outstanding[agent][flit.txn] = '{flit: flit, retried: 0};
      req_send_q.push_back(flit);
    end
  endfunction

  // More requests than trackers and park entries, with long holds, and
  // resends held back while anything is parked
  function automatic void overfill(int unsigned hold_low, int unsigned hold_high,
                                   int unsigned extra);
    pct_send = 100;
    pct_lane_ready = 100;
    pct_ctl_ready = 100;
    hold_min = hold_low;
    hold_max = hold_high;
    resend_hold = 1'b1;
    send_spread(NUM_TRACKERS + PARK_ENTRIES + extra, REQ_FETCH_SHARED);
  endfunction

  // After the drain no park entry may stay kept for a grant: as many requests
  // as trackers and park entries, to different lines, are all served unrefused
  task automatic all_trackers_free();
    int unsigned retries_before;
    retries_before = n_retry;
    hold_min = 200;
    hold_max = 200;
    repeat (20) step();
    send_spread(NUM_TRACKERS + PARK_ENTRIES, REQ_FETCH_OWNED);
    while ((count_outstanding() != 0 || wait_list.num() != 0) && cycle < MAX_CYCLES - 1000) begin
      step();
    end
    repeat (10) step();
    if (n_retry != retries_before) fail("a park entry stayed kept after the drain");
    hold_min = 2;
    hold_max = 30;
  endtask

  // Trackers and park full with long holds, then a few more requests, which
  // are refused. Their resends wait until the park has drained, and then go
  // straight to free trackers and give back their kept entries.
  task automatic resend_straight_on();
    int unsigned retries_before, straight_before;
    retries_before = n_retry;
    straight_before = n_kept_straight;
    overfill(300, 300, 4);
    while ((count_outstanding() != 0 || wait_list.num() != 0) && cycle < MAX_CYCLES - 1000) begin
      step();
    end
    repeat (10) step();
    if (n_retry == retries_before) fail("no request refused with trackers and park full");
    if (n_kept_straight == straight_before) fail("no resend went straight to a tracker");
    if (dut.park_used_o != '0 || dut.park_kept_o != '0) fail("park not empty after drain");
    resend_hold = 1'b0;
    hold_min = 2;
    hold_max = 30;
  endtask

  // Resends with unused op codes from agents that hold grants. Each is logged
  // and dropped and gives back its kept entry, so after the drain nothing is
  // kept and a full load of requests is served without a refusal.
  task automatic resend_unused_op();
    int unsigned bad_before;
    bad_before = n_bad_resend;
    overfill(300, 300, 4);
    bad_resends = 2;
    while ((count_outstanding() != 0 || wait_list.num() != 0) && cycle < MAX_CYCLES - 1000) begin
      step();
    end
    repeat (10) step();
    if (n_bad_resend != bad_before + 2) fail("resends with unused op codes not all sent");
    if (dut.park_kept_o != '0) fail("a resend with an unused op code left its entry kept");
    if (dut.park_used_o != '0) fail("park not empty after drain");
    bad_resends = 0;
    resend_hold = 1'b0;
    hold_min = 2;
    hold_max = 30;
    check_errors_done();
    all_trackers_free();
  endtask

  // One request at a quiet front end, from the cycle it is on the link to its
  // allocation. It must go straight on.
  task automatic lone_request(output int unsigned latency);
    req_flit_t flit;
    int unsigned parked_before, sent_cycle;
    bit sent;
    parked_before = n_parked;
    pct_send = 100;
    pct_lane_ready = 100;
    flit = '0;
    flit.op = REQ_FETCH_SHARED;
    flit.src = '0;
    flit.txn = txn_t'(next_txn[0]++);
    flit.line = pool[0];
    outstanding[0][flit.txn] = '{flit: flit, retried: 0};
    req_send_q.push_back(flit);
    sent = 1'b0;
    sent_cycle = 0;
    latency = 0;
    while (outstanding[0].exists(flit.txn) && cycle < MAX_CYCLES - 1000) begin
      step();
      if (!sent && req_valid && req_flit.src == flit.src && req_flit.txn == flit.txn) begin
        sent = 1'b1;
        sent_cycle = cycle - 1;
      end
    end
    latency = cycle - 1 - sent_cycle;
    if (n_parked != parked_before) fail("a request at a quiet front end was parked");
    while (wait_list.num() != 0 && cycle < MAX_CYCLES - 1000) step();
  endtask

  // One I/O request at a quiet front end. The latencies count from the cycle
  // in which the bridge offers it, and are -1 for a step that never came.
  task automatic lone_io(home_op_e op, bit full, bit stash, output int lookup_latency,
                         output int spec_latency);
    trk_req_t io;
    int key;
    pct_lane_ready = 100;
    pct_spec_ready = 100;
    io_offer_at.delete();
    io_lookup_at.delete();
    io_spec_at.delete();
    io = '0;
    io.op = op;
    io.txn = txn_t'(io_txn++);
    io.line = pool[0];
    io.io_full = full;
    io.stash = stash;
    io.stash_target = agent_t'(NUM_AGENTS - 1);
    io_q.push_back(io);
    while ((io_q.size() != 0 || io_expect_q.size() != 0 || wait_list.num() != 0) &&
           cycle < MAX_CYCLES - 1000) begin
      step();
    end
    key = int'(io.txn);
    lookup_latency = io_lookup_at.exists(key) ? int'(io_lookup_at[key] - io_offer_at[key]) : -1;
    spec_latency = io_spec_at.exists(key) ? int'(io_spec_at[key] - io_offer_at[key]) : -1;
  endtask

  // A stashed partial write issues its lookup and speculative read exactly
  // when an I/O read does, and a stashed full write or an unstashed write its
  // lookup alone, all within the 3-cycle bound to ARVALID
  task automatic lone_stash_latency();
    int read_lookup, read_spec, partial_lookup, partial_spec, full_lookup, full_spec;
    int plain_lookup, plain_spec;
    generate_on = 1'b0;
    spec_enable = 1'b1;
    hold_min = 2;
    hold_max = 4;
    build_pool(6);
    lone_io(HOP_IO_READ, 1'b0, 1'b0, read_lookup, read_spec);
    lone_io(HOP_IO_WRITE, 1'b0, 1'b1, partial_lookup, partial_spec);
    lone_io(HOP_IO_WRITE, 1'b1, 1'b1, full_lookup, full_spec);
    lone_io(HOP_IO_WRITE, 1'b0, 1'b0, plain_lookup, plain_spec);
    $display("lone I/O lookup and speculative read: read %0d %0d, stashed partial write %0d %0d",
             read_lookup, read_spec, partial_lookup, partial_spec);
    $display("lone I/O lookup: stashed full write %0d, unstashed write %0d", full_lookup,
             plain_lookup);
    if (read_lookup < 0 || read_lookup > 2 || read_spec != read_lookup) begin
      fail("lone I/O read missed its lookup or speculative read cycle");
    end
    if (partial_lookup != read_lookup || partial_spec != read_spec) begin
      fail("stashed partial write did not look up and read as an I/O read does");
    end
    if (full_lookup != read_lookup || full_spec != -1) begin
      fail("stashed full write: lookup cycle or an unwanted speculative read");
    end
    if (plain_lookup != read_lookup || plain_spec != -1) begin
      fail("unstashed write: lookup cycle or an unwanted speculative read");
    end
  endtask

  // Reset while requests are parked, grants are owed and entries are kept.
  // Nothing of it may survive: no grant or retry comes out afterwards, and a
  // request sent with the first credit back goes on as at a quiet front end.
  task automatic reset_with_park_full();
    int unsigned quiet_latency, first_latency, waited, retries_before;
    lone_request(quiet_latency);
    overfill(150, 250, 8);
    waited = 0;
    while (!(dut.park_used_o != '0 && dut.park_kept_o != '0 && dut.u_grant.owed_q != '0) &&
           waited < 5000) begin
      step();
      waited++;
    end
    if (waited >= 5000) fail("park never held requests with grants owed and entries kept");
    $display("reset with %0d parked, %0d kept, %0d grants owed", dut.park_used_o,
             dut.park_kept_o, dut.u_grant.owed_q);
    reset_mid_traffic();
    resend_hold = 1'b0;
    hold_min = 2;
    hold_max = 30;
    if (dut.park_used_o != '0 || dut.park_kept_o != '0 || dut.u_grant.owed_q != '0) begin
      fail("park or grant counts survived the reset");
    end
    retries_before = n_retry;
    build_pool(6);
    lone_request(first_latency);
    repeat (20) step();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (grants[a] != 0) fail($sformatf("agent %0d got a grant from before the reset", a));
    end
    if (n_retry != retries_before) fail("a retry came out after the reset");
    if (first_latency != quiet_latency) begin
      fail($sformatf("first request after the reset took %0d cycles, %0d at a quiet front end",
                     first_latency, quiet_latency));
    end
    $display("request latency %0d cycles quiet, %0d first after the reset", quiet_latency,
             first_latency);
  endtask

  // Both beats of a snoop-data packet to a slot, with its expected outcome
  function automatic void send_slot_packet(int unsigned slot_index, agent_t agent, state_e state);
    dat_in_flit_t beat;
    beat = data_flit(DIN_SNOOP_DATA, agent, pool[0], 1'b0);
    beat.hid = hid_t'(SLOT_HID_BASE + slot_index);
    beat.state = state;
    queue_snoop_packet(beat, '{hid: beat.hid, state: state, beat0: beat.data, beat1: ~beat.data,
                               wb_entry: '0, slot_line: '0});
    dat_send_q.push_back(beat);
    beat.beat = 1'b1;
    beat.data = ~beat.data;
    dat_send_q.push_back(beat);
  endfunction

  task automatic drain_data();
    int unsigned waited = 0;
    while ((dat_send_q.size() != 0 || snoop_expect_q.size() != 0 ||
            slot_wb_expect_q.size() != 0) && waited < 2000) begin
      step();
      waited++;
    end
    repeat (10) step();
  endtask

  // Snoop data naming slots: one that has not run since reset, an active one
  // that owes only one agent, a repeat right behind that agent's taken packet,
  // and the same slot once it has ended. Only the owed packet reaches the
  // write-back entry, and every other one is dropped and logged once, with
  // the slot's line while it is active and line zero while it is free.
  task automatic slot_data_checks();
    int unsigned waited;
    int unsigned stray_before, repeat_before, dirty_before;
    pct_send = 100;
    pct_lane_ready = 100;
    pct_ctl_ready = 100;
    pct_claim = 0;
    stray_before = n_slot_stray;
    repeat_before = n_slot_repeat;
    dirty_before = n_slot_dirty;
    for (int i = 0; i < NUM_BI_SLOTS; i++) begin
      if (slot[i].busy || slot[i].queued != 0) fail($sformatf("slot %0d busy at a quiet front end", i));
    end

    // a slot that has not run since reset
    send_slot_packet(NUM_BI_SLOTS - 1, agent_t'(NUM_AGENTS - 1), ST_M);
    drain_data();

    // slot 0 active, owing agent 2 only, and held until the packets are in
    hold_min = 1000;
    hold_max = 1000;
    claim_pending = 1'b1;
    claim_slot = 0;
    claim_pending_line = pool[1];
    waited = 0;
    while (!slot[0].busy && waited < 200) begin
      step();
      waited++;
    end
    if (!slot[0].busy) fail("slot 0 was never claimed");
    slot[0].owes = agent_vec_t'(1) << 2;
    step();
    send_slot_packet(0, agent_t'(3), ST_M);
    send_slot_packet(0, agent_t'(2), ST_M);
    send_slot_packet(0, agent_t'(2), ST_O);
    send_slot_packet(0, agent_t'(3), ST_S);
    drain_data();
    send_slot_packet(0, agent_t'(2), ST_M);
    drain_data();

    // the slot ends, and its old entry number takes nothing
    slot[0].hold = 0;
    waited = 0;
    while (slot[0].busy && waited < 200) begin
      step();
      waited++;
    end
    if (slot[0].busy) fail("slot 0 never ended");
    send_slot_packet(0, agent_t'(2), ST_O);
    drain_data();
    hold_min = 2;
    hold_max = 30;

    check_errors_done();
    if (n_slot_stray - stray_before != 6 || n_slot_dirty - dirty_before != 1 ||
        n_slot_repeat == repeat_before) begin
      fail($sformatf("slot data checks: %0d dropped, %0d written, %0d repeats in flight",
                     n_slot_stray - stray_before, n_slot_dirty - dirty_before,
                     n_slot_repeat - repeat_before));
    end
    $display("slot data checks done at cycle %0d", cycle);
  endtask

  // Both beats of a snoop-data packet to a tracker, with its expected outcome
  function automatic void send_tracker_packet(int unsigned tracker, agent_t agent, state_e state);
    dat_in_flit_t beat;
    beat = data_flit(DIN_SNOOP_DATA, agent, pool[0], 1'b0);
    beat.hid = hid_t'(tracker);
    beat.state = state;
    queue_snoop_packet(beat, '{hid: beat.hid, state: state, beat0: beat.data, beat1: ~beat.data,
                               wb_entry: '0, slot_line: '0});
    dat_send_q.push_back(beat);
    beat.beat = 1'b1;
    beat.data = ~beat.data;
    dat_send_q.push_back(beat);
  endfunction

  // Response flits against agent 2's packet to a tracker that takes data from
  // agents 2 and 4, each reaching the port a given number of cycles after the
  // packet's first beat. At a quiet link the packet starts two cycles after its
  // first beat. The tracker counts a snoop-ack or forward-done as it leaves
  // the link buffer, and the packet must then not reach its data slot. The
  // answer leaves in the cycle before the start (the tracker's vector shows
  // it), in the start cycle, or in the cycle after it (it is on the port at
  // the start). An answer that leaves two cycles after the start, other
  // response ops, another agent's answer and an answer to another home id
  // leave the packet to the tracker.
  race_t answer_races[$] = '{
      '{RIN_SNOOP_ACK, 2, 0, 0, 1},
      '{RIN_SNOOP_ACK, 2, 0, 1, 1},
      '{RIN_SNOOP_ACK, 2, 0, 2, 1},
      '{RIN_FWD_DONE, 2, 0, 1, 1},
      '{RIN_FWD_DONE, 2, 0, 2, 1},
      '{RIN_SNOOP_ACK, 2, 0, 3, 0},
      '{RIN_DONE_ACK, 2, 0, 1, 0},
      '{RIN_STASH_ACCEPT, 2, 0, 2, 0},
      '{RIN_SNOOP_ACK, 4, 0, 1, 0},
      '{RIN_SNOOP_ACK, 2, 1, 2, 0}
  };

  // Snoop data naming a busy tracker. It first takes data from agents 2 and 4,
  // and agent 2's packets meet the response flits of answer_races. It then
  // takes data from agent 2 only, and gets a packet from agent 3, agent 2's
  // packet with a repeat right behind it, a later one from agent 2, and one
  // once the tracker is free. The packets name another line than the
  // tracker's. Of these only agent 2's first packet is written to the data
  // slot, and every other one is dropped and logged once, with the tracker's
  // line while it is busy and line zero while it is free.
  task automatic tracker_data_checks();
    req_flit_t flit;
    int tracker;
    int unsigned waited;
    int unsigned stray_before, taken_before, repeat_before, race_before;
    rsp_in_flit_t rsp;
    int unsigned first_beat;
    string what;
    pct_send = 100;
    pct_lane_ready = 100;
    pct_ctl_ready = 100;
    pct_claim = 0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (trk[t].busy || trk[t].queued != 0) fail($sformatf("tracker %0d busy at a quiet front end", t));
    end

    // one tracker busy, and held until the packets are in
    hold_min = 1000;
    hold_max = 1000;
    flit = '0;
    flit.op = REQ_FETCH_SHARED;
    flit.src = '0;
    flit.txn = txn_t'(next_txn[0]++);
    flit.line = pool[1];
    outstanding[0][flit.txn] = '{flit: flit, retried: 0};
    req_send_q.push_back(flit);
    waited = 0;
    while (outstanding[0].exists(flit.txn) && waited < 200) begin
      step();
      waited++;
    end
    tracker = -1;
    for (int t = 0; t < NUM_TRACKERS; t++) if (trk[t].busy) tracker = t;
    if (tracker < 0) begin
      fail("no tracker was allocated");
      return;
    end

    // answers against agent 2's packets
    race_before = n_trk_answer_race;
    foreach (answer_races[i]) begin
      what = $sformatf("%s from agent %0d, %0d cycles after the first beat%s",
                       answer_races[i].op.name(), answer_races[i].src, answer_races[i].gap,
                       answer_races[i].other_hid ? ", to another home id" : "");
      stray_before = n_trk_stray;
      taken_before = n_trk_snoop;
      trk[tracker].owes = (agent_vec_t'(1) << 2) | (agent_vec_t'(1) << 4);
      rsp = '0;
      rsp.op = answer_races[i].op;
      rsp.src = answer_races[i].src;
      rsp.hid = answer_races[i].other_hid ? hid_t'(tracker ^ 1) : hid_t'(tracker);
      rsp.state = ST_I;
      send_tracker_packet(tracker, agent_t'(2), ST_M);
      first_beat = cycle;
      for (int unsigned k = 0; k < answer_races[i].gap + 16; k++) begin
        if (k == answer_races[i].gap) rsp_send_q.push_back(rsp);
        step();
      end
      check_errors_done();
      if (snoop_expect_q.size() != 0 || buffer_expect_q.size() != 0) begin
        fail($sformatf("%s: packet left over", what));
      end
      if (tracker_start_cycle != first_beat + 2) begin
        fail($sformatf("%s: the packet started %0d cycles after its first beat", what,
                       tracker_start_cycle - first_beat));
      end
      if (n_trk_stray - stray_before != int'(answer_races[i].dropped) ||
          n_trk_snoop - taken_before != int'(!answer_races[i].dropped)) begin
        fail($sformatf("%s: %0d dropped, %0d written", what, n_trk_stray - stray_before,
                       n_trk_snoop - taken_before));
      end
    end
    if (n_trk_answer_race - race_before != 4) begin
      fail($sformatf("%0d packets dropped for an answer in their start window",
                     n_trk_answer_race - race_before));
    end

    stray_before = n_trk_stray;
    taken_before = n_trk_snoop;
    repeat_before = n_trk_repeat;
    trk[tracker].owes = agent_vec_t'(1) << 2;
    step();
    send_tracker_packet(tracker, agent_t'(3), ST_M);
    send_tracker_packet(tracker, agent_t'(2), ST_M);
    send_tracker_packet(tracker, agent_t'(2), ST_O);
    send_tracker_packet(tracker, agent_t'(3), ST_S);
    drain_data();
    send_tracker_packet(tracker, agent_t'(2), ST_M);
    drain_data();

    // the tracker is released, and takes nothing
    trk[tracker].hold = 0;
    waited = 0;
    while (trk[tracker].busy && waited < 200) begin
      step();
      waited++;
    end
    if (trk[tracker].busy) fail($sformatf("tracker %0d was never released", tracker));
    while (wait_list.num() != 0 && waited < 400) begin
      step();
      waited++;
    end
    send_tracker_packet(tracker, agent_t'(2), ST_O);
    drain_data();
    hold_min = 2;
    hold_max = 30;

    check_errors_done();
    if (n_trk_stray - stray_before != 5 || n_trk_snoop - taken_before != 1 ||
        n_trk_repeat == repeat_before) begin
      fail($sformatf("tracker data checks: %0d dropped, %0d written, %0d repeats in flight",
                     n_trk_stray - stray_before, n_trk_snoop - taken_before,
                     n_trk_repeat - repeat_before));
    end
    $display("tracker data checks done at cycle %0d", cycle);
  endtask

  // Snoop data naming done-ack entries and unused home ids at a quiet front
  // end: the first entry while it holds a line, a free entry, the last entry
  // holding another line, and the first, a middle and the last unused id. The
  // packets name a third line. Each is dropped and logged once with its home
  // id's line, which is zero for the free entry and the unused ids.
  task automatic done_ack_data_checks();
    int unsigned top_hid = (1 << HID_W) - 1;
    int unsigned hids[$];
    int unsigned bad_before;
    pct_send = 100;
    pct_lane_ready = 100;
    pct_ctl_ready = 100;
    pct_claim = 0;
    bad_before = n_bad_snoop;
    done_ack_held = '{default: '0};
    done_ack_held[0] = pool[1];
    done_ack_held[NUM_DONE_ACKS-1] = pool[2];
    hids = '{DONE_ACK_HID_BASE, DONE_ACK_HID_BASE + 1, NUM_HOME_IDS - 1, NUM_HOME_IDS,
             (NUM_HOME_IDS + top_hid) / 2, top_hid};
    foreach (hids[i]) begin
      dat_in_flit_t beat;
      beat = data_flit(DIN_SNOOP_DATA, agent_t'(i % NUM_AGENTS), pool[0], 1'b0);
      beat.hid = hid_t'(hids[i]);
      unowned_snoop_data(beat);
      dat_send_q.push_back(beat);
      beat.beat = 1'b1;
      beat.data = ~beat.data;
      dat_send_q.push_back(beat);
    end
    drain_data();
    check_errors_done();
    if (n_bad_snoop - bad_before != hids.size() || snoop_expect_q.size() != 0) begin
      fail($sformatf("done-ack data checks: %0d of %0d packets dropped", n_bad_snoop - bad_before,
                     hids.size()));
    end
    done_ack_held = '{default: '0};
    $display("done-ack data checks done at cycle %0d", cycle);
  endtask

  // The hazard unit's link check must flag a broken wait list. It is run on a
  // hand-built table of one line with three entries, whose middle entry is
  // then made free while the head still points at it.
  task automatic check_hazard_checks();
    logic [NUM_HOME_IDS-1:0] valid, active, tail;
    hid_t next[NUM_HOME_IDS];
    next = '{default: '0};
    next[0] = hid_t'(1);
    next[1] = hid_t'(2);
    valid = 'b111;
    active = 'b001;
    tail = 'b100;
    if (u_hazard.links_to_free(valid, active, tail, next) !== 1'b0) begin
      fail("hazard link check fires on a good list");
    end
    valid = 'b101;
    if (u_hazard.links_to_free(valid, active, tail, next) !== 1'b1) begin
      fail("hazard link check misses a link to a free entry");
    end
  endtask

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ingress: seed %0d, %0d agents, %0d trackers", seed, NUM_AGENTS, NUM_TRACKERS);

    errors = 0;
    cycle = 0;
    io_wait_cycles = 0;
    io_park_ahead = 0;
    n_err_events = 0;
    n_resets = 0;
    req_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    generate_on = 1'b0;
    flush_beat1_due = 1'b0;
    slot_beat1_due = 1'b0;
    claim_pending = 1'b0;
    claim_in_flight = 1'b0;
    claim_slot = 0;
    claim_pending_line = '0;
    claim_wait = 0;
    claim_valid = 1'b0;
    slot_release_valid = 1'b0;
    slot_release_hid = '0;
    pct_claim = 0;
    pct_io = 3;
    pct_bad_op = 0;
    pct_stash = 0;
    pct_spec_off = 0;
    spec_enable = 1'b1;
    for (int i = 0; i < NUM_BI_SLOTS; i++) slot[i] = '{busy: 0, hold: 0, owed: 0, wb_entry: '0, line: '0, full_line: '0, owes: '0, pending: '0, queued: 0};
    done_ack_held = '{default: '0};
    done_ack_queued = '{default: 0};
    for (int i = 0; i < 4; i++) free_pipe[i] = '1;
    for (int t = 0; t < NUM_TRACKERS; t++)
    trk[t] = '{busy: 0, looked_up: 0, hold: 0, req: '0, line: '0, owes: '0, pending: '0, owed: 0, queued: 0};
    for (int a = 0; a < NUM_AGENTS; a++) begin
      grants[a]   = 0;
      next_txn[a] = 0;
    end
    io_txn = 0;
    resend_hold = 1'b0;
    io_valid = 0;
    io_req = '0;
    req_valid = 0;
    rsp_in_valid = 0;
    rsp_leaving_valid = 0;
    dat_in_valid = 0;
    req_flit = '0;
    rsp_in_flit = '0;
    dat_in_flit = '0;
    release_valid = 0;
    release_hid = '0;
    link_up = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // link stays down for a while, and nothing may come back
    repeat (LINK_UP_DELAY) step();
    link_up = 1'b1;

    // phases: normal load, trackers scarce and slow (retries), one hot line, and
    // a reset in the middle of the retry-heavy load
    for (int phase = 0; phase < 5; phase++) begin
      build_pool(phase == 2 ? 1 : 6);
      pct_lane_ready = (phase == 0) ? 90 : 70;
      pct_spec_ready = 70;
      pct_wb_free = 80;
      pct_ctl_ready = (phase == 1) ? 60 : 90;
      pct_send = 80;
      pct_claim = (phase == 2) ? 40 : 10;
      hold_min = (phase == 1) ? 30 : 2;
      hold_max = (phase == 1) ? 120 : 30;
      free_delay = (phase == 3) ? 1 : (phase == 4) ? 2 : phase;
      pct_io = (phase == 4) ? 25 : (phase == 1) ? 10 : 3;
      pct_bad_op = (phase == 0) ? 5 : 0;
      // Trackers scarce and retries piling up behind a slow control stream
      if (phase == 4) begin
        pct_ctl_ready = 10;
        hold_min = 20;
        hold_max = 80;
      end
      if (phase == 3) begin
        hold_min = 30;
        hold_max = 120;
        pct_ctl_ready = 60;
        generate_on = 1'b1;
        repeat (3000) step();
        reset_mid_traffic();
        hold_min = 2;
        hold_max = 30;
        pct_ctl_ready = 90;
      end
      generate_on = 1'b1;
      repeat (6000) step();
      generate_on = 1'b0;
      while ((count_outstanding() != 0 || evicts.size() != 0 || req_send_q.size() != 0 ||
              dat_send_q.size() != 0 || wait_list.num() != 0 || io_q.size() != 0 ||
              io_expect_q.size() != 0 || claim_pending || claim_in_flight) &&
             cycle < MAX_CYCLES - 1000) begin
        step();
      end
      repeat (40) step();
      if (count_outstanding() != 0 || evicts.size() != 0 || wait_list.num() != 0 ||
          snoop_expect_q.size() != 0 || buffer_expect_q.size() != 0 ||
          slot_wb_expect_q.size() != 0) begin
        fail("traffic left after drain");
      end
      if (io_q.size() != 0 || io_expect_q.size() != 0) fail("I/O request left after drain");
      if (dut.park_used_o != '0 || dut.park_kept_o != '0) fail("park not empty after drain");
      if (overtaken.num() != 0) fail("request overtaken by a later one and never refused");
      check_errors_done();
      $display("phase %0d done at cycle %0d", phase, cycle);
    end

    // a burst of requests keeps lane R searching while a slot claims, so the
    // claim has to take the R port by stalling the lane
    begin
      pct_send = 100;
      pct_lane_ready = 100;
      pct_claim = 0;
      hold_min = 40;
      hold_max = 60;
      build_pool(16);
      for (int i = 0; i < 12; i++) begin
        req_flit_t flit;
        agent_t agent;
        agent = agent_t'(i % NUM_AGENTS);
        flit = '0;
        flit.op = REQ_FETCH_SHARED;
        flit.src = agent;
        flit.txn = txn_t'(next_txn[agent]++);
        flit.line = pool[i];
        outstanding[agent][flit.txn] = '{flit: flit, retried: 0};
        req_send_q.push_back(flit);
      end
      repeat (4) step();
      claim_pending = 1'b1;
      claim_slot = 0;
      claim_pending_line = pool[15];
      while ((count_outstanding() != 0 || wait_list.num() != 0 || claim_pending ||
              claim_in_flight) && cycle < MAX_CYCLES - 1000) begin
        step();
      end
      repeat (10) step();
    end

    // a resend without a grant is reported and served as a new request
    begin
      req_flit_t flit;
      flit = '0;
      flit.op = REQ_FETCH_SHARED;
      flit.src = '0;
      flit.txn = txn_t'(next_txn[0]++);
      flit.line = pool[0];
      if (grants[0] != 0) fail("agent still holds a grant");
      outstanding[0][flit.txn] = '{flit: flit, retried: 0};
      flit.resend = 1'b1;
      req_send_q.push_back(flit);
      err_expect_q.push_back('{agent: flit.src, line: flit.line});
      while ((count_outstanding() != 0 || wait_list.num() != 0) && cycle < MAX_CYCLES - 1000) begin
        step();
      end
      repeat (10) step();
      check_errors_done();
    end

    error_burst();
    resend_straight_on();
    all_trackers_free();
    resend_unused_op();
    reset_with_park_full();
    slot_data_checks();
    tracker_data_checks();
    done_ack_data_checks();

    // Stashed I/O writes among the traffic, two hot lines so that stashed
    // writes wait and are woken, and the speculative-read enable toggling
    begin
      build_pool(2);
      pct_lane_ready = 80;
      pct_spec_ready = 70;
      pct_ctl_ready = 90;
      pct_claim = 10;
      hold_min = 2;
      hold_max = 30;
      free_delay = 0;
      pct_io = 30;
      pct_stash = 60;
      pct_spec_off = 20;
      generate_on = 1'b1;
      repeat (6000) step();
      generate_on = 1'b0;
      while ((count_outstanding() != 0 || evicts.size() != 0 || req_send_q.size() != 0 ||
              dat_send_q.size() != 0 || wait_list.num() != 0 || io_q.size() != 0 ||
              io_expect_q.size() != 0 || claim_pending || claim_in_flight) &&
             cycle < MAX_CYCLES - 1000) begin
        step();
      end
      repeat (40) step();
      if (count_outstanding() != 0 || wait_list.num() != 0 || io_q.size() != 0 ||
          io_expect_q.size() != 0) begin
        fail("traffic left after the stash phase");
      end
      check_errors_done();
      pct_stash = 0;
      pct_spec_off = 0;
      spec_enable = 1'b1;
      pct_io = 3;
      $display("stash phase done at cycle %0d", cycle);
      lone_stash_latency();
    end

    check_hazard_checks();

    $display("allocs %0d waits %0d woken %0d spec %0d retries %0d grants %0d resent %0d", n_alloc,
             n_wait, n_woken, n_spec, n_retry, n_resend_grant, n_resent);
    $display("I/O accesses %0d (speculative reads %0d, long waits %0d, turns against the park %0d)",
             n_io, n_io_read_spec, n_io_wait, n_io_turn);
    $display("stash lookups %0d (woken %0d), stash speculative reads %0d, full stashes %0d",
             n_stash_lookups, n_stash_woken, n_stash_spec, n_stash_full);
    $display("lookups that wanted a speculative read with it disabled %0d", n_spec_off);
    $display("parked %0d (peak %0d), resends parked %0d, straight on %0d, pass-throughs %0d",
             n_parked, n_park_peak, n_kept_parked, n_kept_straight, n_pass);
    $display("atomics %0d, unused op codes %0d (resent %0d), error events %0d, resets in traffic %0d",
             n_atomic, n_bad_op, n_bad_resend, n_err_events, n_resets);
    $display("absorbs %0d rmw %0d drop-acks %0d snoop data %0d responses %0d slot writes %0d",
             n_absorb, n_rmw, n_dropack, n_snoop, n_rsp, n_slot_writes);
    $display("claims %0d (busy %0d), lane R stalls %0d, slot absorbs %0d, slot wakes %0d",
             n_claims, n_claims_busy, n_stalls, n_slot_absorb, n_slot_wakes);
    $display("slot snoop data %0d (to write-back %0d), refused home ids %0d (first done-ack id %0d)",
             n_slot_snoop, n_slot_dirty, n_bad_snoop, n_first_done_ack_snoop);
    $display("slot snoop data dropped %0d (repeats in flight %0d)", n_slot_stray, n_slot_repeat);
    $display("tracker snoop data %0d, dropped %0d (repeats in flight %0d, answers at the start %0d)",
             n_trk_snoop, n_trk_stray, n_trk_repeat, n_trk_answer_race);
    if (n_retry == 0 || n_resent == 0 || n_wait == 0 || n_woken == 0 || n_absorb == 0 ||
        n_rmw == 0 || n_snoop == 0 || n_io == 0 || n_claims == 0 || n_claims_busy == 0 ||
        n_stalls == 0 || n_slot_absorb == 0 || n_slot_wakes == 0 || n_slot_dirty == 0 ||
        n_bad_snoop == 0 || n_first_done_ack_snoop == 0 || n_atomic == 0 || n_io_read_spec == 0 ||
        n_io_wait == 0 || n_bad_op == 0 || n_bad_resend == 0 || n_evict_events != n_absorb + n_rmw ||
        n_parked == 0 || n_kept_parked == 0 || n_kept_straight == 0 || n_io_turn == 0 ||
        n_park_peak != PARK_ENTRIES || (PARK_ENTRIES > 32 && n_pass == 0) ||
        n_stash_lookups == 0 || n_stash_woken == 0 || n_stash_spec == 0 || n_stash_full == 0 ||
        n_spec_off == 0 || n_slot_stray == 0 || n_slot_repeat == 0 || n_trk_snoop == 0 ||
        n_trk_stray == 0 || n_trk_repeat == 0 || n_trk_answer_race == 0) begin
      fail("a cover point was not reached");
    end
    if (req_credits != REQ_LINK_DEPTH || dat_credits != DAT_LINK_DEPTH ||
        rsp_credits != RSP_LINK_DEPTH) begin
      fail($sformatf("credits at the end %0d %0d %0d", req_credits, dat_credits, rsp_credits));
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
