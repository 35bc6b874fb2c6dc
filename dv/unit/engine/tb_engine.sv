// Directed tests of the protocol engine at the tracker array's ports
module tb_engine;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned MEMORY_LATENCY = 12;
  localparam int unsigned TRACKER_BOUND = 5000;
  // Each partner hold outlasts the trackers' bound, and the run's watchdog
  // allows for every hold
  localparam int unsigned PARTNER_HOLD_CYCLES = TRACKER_BOUND + 500;
  localparam int unsigned PARTNER_HOLDS = 8;
  localparam int unsigned WATCHDOG_CYCLES = 20000 + PARTNER_HOLDS * PARTNER_HOLD_CYCLES;
  localparam int unsigned PARTNER_CREDITS = 4;
  localparam int unsigned FILL_DELAY = 3;

  logic clk;
  logic rst_n;
  logic link_up;
  int unsigned cycle;
  int unsigned failures;

  // Front end
  logic [NUM_TRACKERS-1:0] trk_free;
  agent_vec_t [NUM_TRACKERS-1:0] trk_data_owed;
  // Busy trackers' lines go only to the ingress's records
  /* verilator lint_off UNUSEDSIGNAL */
  line_addr_t [NUM_TRACKERS-1:0] trk_line;
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t [NUM_DONE_ACKS-1:0] done_ack_line;
  logic alloc_valid;
  tracker_t alloc_tracker;
  trk_req_t alloc_req;
  logic alloc_active;
  logic spec_issued_valid;
  tracker_t spec_issued_tracker;
  logic absorb_valid;
  absorb_t absorb;
  logic rsp_in_valid;
  rsp_in_flit_t rsp_in;
  logic snoop_data_valid;
  snoop_data_t snoop_data;

  // Snoop filter and hazard unit
  logic lk_rsp_valid;
  sf_lookup_rsp_t lk_rsp;
  logic relk_valid;
  logic relk_ready;
  sf_lookup_t relk;
  logic wr_valid;
  logic wr_ready;
  sf_write_t wr;
  logic [SF_BANKS-1:0] wake;
  logic release_valid;
  hid_t release_hid;

  // Memory master and router
  logic rd_valid;
  logic rd_ready;
  mem_rd_t rd;
  logic rd_done_valid;
  tracker_t rd_done_tracker;
  logic [NUM_TRACKERS-1:0] rd_drop;
  logic mw_valid;
  logic mw_ready;
  mem_wr_t mw;
  logic mw_done_valid;
  tracker_t mw_done_tracker;
  wb_t mw_done_entry;
  logic stash_end_valid;
  wb_t stash_end_entry;
  logic stash_accepted;
  logic stash_declined;
  logic stash_dropped;
  logic io_done_valid;
  txn_t io_done_txn;
  logic comp_valid;
  logic comp_ready;
  comp_req_t comp;
  logic fill_done_valid;
  tracker_t fill_done_tracker;
  logic comp_named;
  logic dat_name_valid;
  done_ack_t dat_name;
  logic dat_name_send;
  tracker_t dat_name_tracker;
  logic rsp_name_valid;
  done_ack_t rsp_name;
  logic rsp_name_send;
  tracker_t rsp_name_tracker;

  // Back-invalidation engine and hazard hand-off
  logic bi_job_valid;
  logic bi_job_ready;
  snp_job_t bi_job;
  logic bi_slot_free;
  logic bi_go_valid;
  tracker_t bi_go_tracker;
  logic bi_go_refused;
  logic bi_done_valid;
  tracker_t bi_done_tracker;
  logic handoff_valid;
  hid_t handoff_hid;
  hid_t handoff_to;

  // Snoop link and errors
  logic snp_valid;
  snp_flit_t snp_flit;
  logic snp_credit;
  logic [ENGINE_ERR_SOURCES-1:0] err_valid;
  err_event_t [ENGINE_ERR_SOURCES-1:0] err;

  // Home ids decoded to the trackers, as the front end passes them
  function automatic logic [NUM_TRACKERS-1:0] tracker_bits(hid_t hid);
    logic [NUM_TRACKERS-1:0] bits;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      bits[t] = (hid == hid_t'(t));
    end
    return bits;
  endfunction

  sph_tracker_array #(
      .FREE_BOUND(TRACKER_BOUND)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .link_up_i            (link_up),
      .trk_free_o           (trk_free),
      .alloc_valid_i        (alloc_valid),
      .alloc_tracker_i      (alloc_tracker),
      .alloc_req_i          (alloc_req),
      .alloc_active_i       (alloc_active),
      .spec_issued_valid_i  (spec_issued_valid),
      .spec_issued_tracker_i(spec_issued_tracker),
      .absorb_valid_i       (absorb_valid),
      .absorb_i             (absorb),
      .rsp_in_valid_i       (rsp_in_valid),
      .rsp_in_i             (rsp_in),
      .snoop_data_valid_i   (snoop_data_valid),
      .snoop_data_i         (snoop_data),
      .absorb_trackers_i    (tracker_bits(absorb.hid)),
      .rsp_in_trackers_i    (rsp_in_valid ? tracker_bits(rsp_in.hid) : '0),
      .snoop_data_trackers_i(snoop_data_valid ? tracker_bits(snoop_data.hid) : '0),
      .trk_data_owed_o      (trk_data_owed),
      .trk_line_o           (trk_line),
      .done_ack_line_o      (done_ack_line),
      .handoff_valid_o      (handoff_valid),
      .handoff_hid_o        (handoff_hid),
      .handoff_to_o         (handoff_to),
      .lk_rsp_valid_i       (lk_rsp_valid),
      .lk_rsp_i             (lk_rsp),
      .lk_rsp_trackers_i    (tracker_bits(lk_rsp.hid)),
      .relk_valid_o         (relk_valid),
      .relk_ready_i         (relk_ready),
      .relk_o               (relk),
      .wr_valid_o           (wr_valid),
      .wr_ready_i           (wr_ready),
      .wr_o                 (wr),
      .wake_i               (wake),
      .release_valid_o      (release_valid),
      .release_hid_o        (release_hid),
      .rd_valid_o           (rd_valid),
      .rd_ready_i           (rd_ready),
      .rd_o                 (rd),
      .rd_done_valid_i      (rd_done_valid),
      .rd_done_tracker_i    (rd_done_tracker),
      .rd_done_error_i      (1'b0),
      .rd_drop_o            (rd_drop),
      .mw_valid_o           (mw_valid),
      .mw_ready_i           (mw_ready),
      .mw_o                 (mw),
      .mw_done_valid_i      (mw_done_valid),
      .mw_done_tracker_i    (mw_done_tracker),
      .mw_done_entry_i      (mw_done_entry),
      .stash_end_valid_o    (stash_end_valid),
      .stash_end_entry_o    (stash_end_entry),
      .io_done_valid_o      (io_done_valid),
      .io_done_txn_o        (io_done_txn),
      .comp_valid_o         (comp_valid),
      .comp_ready_i         (comp_ready),
      .comp_o               (comp),
      .comp_named_o         (comp_named),
      .fill_done_valid_i    (fill_done_valid),
      .fill_done_tracker_i  (fill_done_tracker),
      .dat_name_valid_o     (dat_name_valid),
      .dat_name_o           (dat_name),
      .dat_name_send_i      (dat_name_send),
      .dat_name_tracker_i   (dat_name_tracker),
      .rsp_name_valid_o     (rsp_name_valid),
      .rsp_name_o           (rsp_name),
      .rsp_name_send_i      (rsp_name_send),
      .rsp_name_tracker_i   (rsp_name_tracker),
      .bi_job_valid_i       (bi_job_valid),
      .bi_job_ready_o       (bi_job_ready),
      .bi_job_i             (bi_job),
      .bi_slot_free_i       (bi_slot_free),
      .bi_go_valid_i        (bi_go_valid),
      .bi_go_tracker_i      (bi_go_tracker),
      .bi_go_refused_i      (bi_go_refused),
      .bi_done_valid_i      (bi_done_valid),
      .bi_done_tracker_i    (bi_done_tracker),
      .snp_valid_o          (snp_valid),
      .snp_flit_o           (snp_flit),
      .snp_credit_i         (snp_credit),
      .err_valid_o          (err_valid),
      .err_o                (err),
      .stash_accepted_o     (stash_accepted),
      .stash_declined_o     (stash_declined),
      .stash_dropped_o      (stash_dropped)
  );

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Observed outputs, stamped with the cycle in which they were valid
  typedef struct {
    int unsigned cycle;
    snp_flit_t   flit;
  } snoop_seen_t;

  typedef struct {
    int unsigned cycle;
    comp_req_t   comp;
  } comp_seen_t;

  typedef struct {
    int unsigned cycle;
    sf_write_t   write;
  } write_seen_t;

  typedef struct {
    int unsigned cycle;
    mem_rd_t     read;
  } read_seen_t;

  snoop_seen_t snoops[$];
  comp_seen_t  comps [$];
  write_seen_t writes[$];
  read_seen_t  reads [$];

  typedef struct {
    int unsigned cycle;
    mem_wr_t     write;
  } mem_write_seen_t;

  typedef struct {
    int unsigned cycle;
    hid_t        hid;
    hid_t        to;
  } handoff_seen_t;

  typedef struct {
    int unsigned cycle;
    txn_t        txn;
  } io_done_seen_t;

  mem_write_seen_t mem_writes[$];
  hid_t            releases  [$];
  int unsigned     release_cycles[$];
  handoff_seen_t   handoffs  [$];
  int unsigned     fill_done_cycles[$];
  sf_lookup_t      relooks   [$];
  err_event_t      errors    [$];

  // Every record with its source and cycle, cleared only with the rest
  typedef struct {
    int unsigned cycle;
    int unsigned source;
    err_event_t  record;
  } error_seen_t;

  error_seen_t     error_log [$];
  io_done_seen_t   io_dones  [$];
  int unsigned     mw_done_cycles[$];
  wb_t             mw_done_entries[$];
  int unsigned     rd_done_cycles[$];

  typedef struct {
    int unsigned cycle;
    wb_t         entry;
  } stash_end_seen_t;

  stash_end_seen_t stash_ends[$];
  int unsigned     stash_accepts;
  int unsigned     stash_declines;
  int unsigned     stash_drops;

  // Name that each agent and tracker must see acknowledged, from the last
  // completion or forward snoop that carried one
  hid_t ack_of_agent  [int unsigned];
  hid_t ack_of_tracker[int unsigned];
  int unsigned comp_slot[int unsigned];

  function automatic void name_at_send(tracker_t tracker, logic offered, done_ack_t entry);
    hid_t name;
    if (!comp_slot.exists(tracker) || comp_slot[tracker] >= comps.size()) return;
    name = offered ? hid_t'(DONE_ACK_HID_BASE + int'(entry)) : comps[comp_slot[tracker]].comp.ack_hid;
    comps[comp_slot[tracker]].comp.ack_hid = name;
    ack_of_agent[comps[comp_slot[tracker]].comp.dst] = name;
    ack_of_tracker[tracker] = name;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (snp_valid) begin
        snoops.push_back('{cycle, snp_flit});
        if (snp_flit.op inside {SNP_FWD_SHARED, SNP_FWD_OWNED}) begin
          ack_of_agent[snp_flit.requester] = snp_flit.ack_hid;
          ack_of_tracker[snp_flit.hid] = snp_flit.ack_hid;
        end
      end
      if (comp_valid && comp_ready) begin
        comps.push_back('{cycle, comp});
        comp_slot[comp.tracker] = comps.size() - 1;
        ack_of_agent[comp.dst] = comp.ack_hid;
        ack_of_tracker[comp.tracker] = comp.ack_hid;
      end
      // A completion without a name takes the offer of its link as it starts
      if (dat_name_send) name_at_send(dat_name_tracker, dat_name_valid, dat_name);
      if (rsp_name_send) name_at_send(rsp_name_tracker, rsp_name_valid, rsp_name);
      if (wr_valid && wr_ready) writes.push_back('{cycle, wr});
      if (rd_valid && rd_ready) reads.push_back('{cycle, rd});
      if (mw_valid && mw_ready) mem_writes.push_back('{cycle, mw});
      if (release_valid) begin
        releases.push_back(release_hid);
        release_cycles.push_back(cycle);
      end
      if (handoff_valid) handoffs.push_back('{cycle, handoff_hid, handoff_to});
      if (fill_done_valid) fill_done_cycles.push_back(cycle);
      if (relk_valid && relk_ready) relooks.push_back(relk);
      for (int s = 0; s < ENGINE_ERR_SOURCES; s++) begin
        if (err_valid[s]) begin
          errors.push_back(err[s]);
          error_log.push_back('{cycle, s, err[s]});
          // Every record of the engine is a protocol error of its line's set
          if (err[s].class_ != ERR_PROTOCOL || err[s].way != '0 ||
              err[s].set != line_index(err[s].line)) begin
            failures++;
            $error("cycle %0d: source %0d record class %0d set %h way %0d line %h", cycle, s,
                   err[s].class_, err[s].set, err[s].way, err[s].line);
          end
        end
      end
      if (io_done_valid) io_dones.push_back('{cycle, io_done_txn});
      if (mw_done_valid) begin
        mw_done_cycles.push_back(cycle);
        mw_done_entries.push_back(mw_done_entry);
      end
      if (stash_end_valid) stash_ends.push_back('{cycle, stash_end_entry});
      if (stash_accepted) stash_accepts++;
      if (stash_declined) stash_declines++;
      if (stash_dropped) stash_drops++;
      if (rd_done_valid) rd_done_cycles.push_back(cycle);
    end
  end

  // Snoop link partner: initial credits after link-up, then one back per flit
  int unsigned credits_owed;
  int unsigned initial_credits;
  logic credit_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_owed <= 0;
      initial_credits <= 0;
      snp_credit <= 1'b0;
    end else begin
      snp_credit <= 1'b0;
      if (link_up && initial_credits < PARTNER_CREDITS) begin
        initial_credits <= initial_credits + 1;
        snp_credit <= 1'b1;
        credits_owed <= credits_owed + (snp_valid ? 1 : 0);
      end else if (credit_hold) begin
        credits_owed <= credits_owed + (snp_valid ? 1 : 0);
      end else if (credits_owed + (snp_valid ? 1 : 0) > 0) begin
        snp_credit   <= 1'b1;
        credits_owed <= credits_owed + (snp_valid ? 1 : 0) - 1;
      end
    end
  end

  // Memory writes are done a few cycles after they are taken
  int unsigned write_latency = 4;
  int unsigned write_done_due;
  tracker_t write_done_tracker;
  wb_t write_done_entry;
  wb_t next_write_entry;

  // Each write takes another write-back entry, so the entry a stash fill
  // names shows that the tracker kept its own
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_done_due <= 0;
      write_done_tracker <= '0;
      write_done_entry <= '0;
      next_write_entry <= wb_t'(5);
    end else if (mw_valid && mw_ready) begin
      write_done_due <= cycle + write_latency;
      write_done_tracker <= mw.tracker;
      write_done_entry <= next_write_entry;
      next_write_entry <= next_write_entry + wb_t'(3);
    end
  end

  assign mw_done_valid   = write_done_due != 0 && write_done_due == cycle;
  assign mw_done_tracker = write_done_tracker;
  assign mw_done_entry   = write_done_entry;

  // Random stalls on the outbound handshakes. The tests also set these ports,
  // so they are assigned blocking here, half a cycle away from any sampling edge.
  logic stall_ports;

  always @(negedge clk) begin
    if (stall_ports) begin
      relk_ready = $urandom_range(0, 3) != 0;
      rd_ready   = $urandom_range(0, 3) != 0;
      comp_ready = $urandom_range(0, 3) != 0;
      wr_ready   = $urandom_range(0, 3) != 0;
      mw_ready   = $urandom_range(0, 3) != 0;
    end
  end

  // Memory: every read, speculative or not, returns after a fixed latency,
  // which a test may lengthen
  int unsigned read_latency = MEMORY_LATENCY;
  int unsigned read_due[NUM_TRACKERS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) read_due[t] <= 0;
    end else begin
      if (rd_valid && rd_ready) read_due[rd.tracker] <= cycle + read_latency;
      if (spec_issued_valid) read_due[spec_issued_tracker] <= cycle + read_latency;
    end
  end

  always_comb begin
    rd_done_valid   = 1'b0;
    rd_done_tracker = '0;
    for (int t = NUM_TRACKERS - 1; t >= 0; t--) begin
      if (read_due[t] != 0 && read_due[t] == cycle) begin
        rd_done_valid   = 1'b1;
        rd_done_tracker = tracker_t'(t);
      end
    end
  end

  // Router: the last beat of a fill leaves a few cycles after both the
  // completion and the tracker's memory data are in
  int unsigned fill_due[NUM_TRACKERS];
  logic fill_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) fill_due[t] <= 0;
    end else begin
      if (comp_valid && comp_ready && comp.kind != COMP_UPGRADED) begin
        fill_due[comp.tracker] <= ((read_due[comp.tracker] > cycle) ? read_due[comp.tracker] : cycle)
            + FILL_DELAY;
      end
      if (fill_done_valid) fill_due[fill_done_tracker] <= 0;
    end
  end

  // Starts on the links: a fill two cycles before its last beat leaves its
  // slot, an upgraded completion in the cycle after it is taken. One start a
  // cycle on each link, and only a completion without a name asks for one.
  int unsigned send_due[NUM_TRACKERS];
  logic send_upgraded[NUM_TRACKERS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        send_due[t] <= 0;
        send_upgraded[t] <= 1'b0;
      end
    end else begin
      if (comp_valid && comp_ready && !comp_named) begin
        send_upgraded[comp.tracker] <= (comp.kind == COMP_UPGRADED);
        send_due[comp.tracker] <= (comp.kind == COMP_UPGRADED) ? cycle + 1 :
            ((read_due[comp.tracker] > cycle) ? read_due[comp.tracker] : cycle) + FILL_DELAY - 2;
      end
      if (dat_name_send) send_due[dat_name_tracker] <= 0;
      if (rsp_name_send) send_due[rsp_name_tracker] <= 0;
    end
  end

  always_comb begin
    dat_name_send = 1'b0;
    dat_name_tracker = '0;
    rsp_name_send = 1'b0;
    rsp_name_tracker = '0;
    for (int t = NUM_TRACKERS - 1; t >= 0; t--) begin
      if (send_due[t] != 0 && send_due[t] <= cycle) begin
        if (send_upgraded[t]) begin
          rsp_name_send = 1'b1;
          rsp_name_tracker = tracker_t'(t);
        end else begin
          dat_name_send = 1'b1;
          dat_name_tracker = tracker_t'(t);
        end
      end
    end
  end

  always_comb begin
    fill_done_valid   = 1'b0;
    fill_done_tracker = '0;
    for (int t = NUM_TRACKERS - 1; t >= 0; t--) begin
      if (fill_due[t] != 0 && fill_due[t] <= cycle && !fill_hold) begin
        fill_done_valid   = 1'b1;
        fill_done_tracker = tracker_t'(t);
      end
    end
  end

  // The drivers, checks and tests are static methods of a class, because a
  // class method is compiled once where a module task is inlined at every call.
  class EngineTests;

    // Drivers
    static task step(int unsigned n = 1);
      repeat (n) @(posedge clk);
      #1;
    endtask

    static task idle_inputs();
      alloc_valid = 1'b0;
      alloc_tracker = '0;
      alloc_req = '0;
      alloc_active = 1'b0;
      spec_issued_valid = 1'b0;
      spec_issued_tracker = '0;
      absorb_valid = 1'b0;
      absorb = '0;
      rsp_in_valid = 1'b0;
      rsp_in = '0;
      snoop_data_valid = 1'b0;
      snoop_data = '0;
      lk_rsp_valid = 1'b0;
      lk_rsp = '0;
      wake = '0;
      bi_job_valid = 1'b0;
      bi_job = '0;
      bi_go_valid = 1'b0;
      bi_go_tracker = '0;
      bi_go_refused = 1'b0;
      bi_done_valid = 1'b0;
      bi_done_tracker = '0;
    endtask

    static function line_addr_t make_line(int unsigned n);
      return line_addr_t'(n) << SLICE_BITS;
    endfunction

    static function sf_dir_t make_dir(logic owner_valid, int unsigned owner, agent_vec_t sharers);
      dir_live_t live;
      live = '0;
      live.kind = DIR_EXACT;
      live.owner_valid = owner_valid;
      live.owner = agent_t'(owner);
      live.sharers = sharers;
      return dir_encode(live);
    endfunction

    static function sf_dir_t make_count_dir(logic owner_valid, int unsigned owner,
                                            int unsigned count);
      sf_dir_t dir;
      dir = '0;
      dir.kind = DIR_COUNT;
      dir.owner_valid = owner_valid;
      dir.owner = agent_t'(owner);
      dir.sharers[AGENT_CNT_W-1:0] = agent_cnt_t'(count);
      return dir;
    endfunction

    // Cycle 2 allocation, with a speculative read when asked. An I/O access
    // carries the bridge's transaction index and no agent.
    static task allocate(int unsigned tracker, home_op_e op, int unsigned agent, line_addr_t line,
                         bit spec, bit io_full = 1'b0);
      alloc_valid = 1'b1;
      alloc_tracker = tracker_t'(tracker);
      alloc_req = '0;
      alloc_req.op = op;
      alloc_req.agent = agent_t'(agent);
      alloc_req.txn = txn_t'(tracker + 8'h40);
      if (op inside {HOP_IO_READ, HOP_IO_WRITE}) begin
        alloc_req.agent = '0;
        alloc_req.txn = txn_t'(tracker % IO_TXNS);
      end
      alloc_req.io_full = io_full;
      alloc_req.line = line;
      alloc_active = 1'b1;
      spec_issued_valid = spec;
      spec_issued_tracker = tracker_t'(tracker);
      step();
      alloc_valid = 1'b0;
      alloc_active = 1'b0;
      spec_issued_valid = 1'b0;
    endtask

    static task lookup(int unsigned tracker, logic hit, sf_dir_t dir, logic park = 1'b0,
                       logic need_victim = 1'b0);
      lk_rsp_valid = 1'b1;
      lk_rsp = '0;
      lk_rsp.hid = hid_t'(tracker);
      lk_rsp.hit = hit;
      lk_rsp.way = way_t'(tracker % SF_WAYS);
      lk_rsp.dir = dir;
      lk_rsp.park = park;
      lk_rsp.need_victim = need_victim;
      step();
      lk_rsp_valid = 1'b0;
    endtask

    static task answer(int unsigned tracker, rin_op_e op, int unsigned agent, state_e state);
      rsp_in_valid = 1'b1;
      rsp_in = '{op: op, src: agent_t'(agent), hid: hid_t'(tracker), state: state};
      step();
      rsp_in_valid = 1'b0;
    endtask

    // Every completion taken so far has started on its link
    static task wait_sends(int unsigned limit = 100);
      int unsigned waited;
      bit pending;
      waited = 0;
      do begin
        pending = 0;
        for (int t = 0; t < NUM_TRACKERS; t++) pending |= (send_due[t] != 0);
        if (pending) begin
          step();
          waited++;
        end
      end while (pending && waited < limit);
      check(!pending, "completion never started on its link");
    endtask

    // Done-ack of an agent's last completion, to the name it carried
    static task done_ack(int unsigned agent);
      wait_sends();
      check(ack_of_agent.exists(agent), $sformatf("done-ack of agent %0d with no completion", agent));
      answer(ack_of_agent.exists(agent) ? ack_of_agent[agent] : 0, RIN_DONE_ACK, agent, ST_I);
    endtask

    static function hid_t tracker_ack_name(int unsigned tracker);
      return ack_of_tracker.exists(tracker) ? ack_of_tracker[tracker] : hid_t'(tracker);
    endfunction

    static task sent_ack_name(int unsigned tracker, output hid_t name);
      wait_sends();
      name = tracker_ack_name(tracker);
    endtask

    // The ingress writes a tracker's data slot only from an agent in its
    // vector, so every answer with data that the tests send must be in it
    static task send_snoop_data(int unsigned tracker, int unsigned agent, state_e state);
      if (tracker < NUM_TRACKERS) begin
        check(trk_data_owed[tracker][agent],
              $sformatf("tracker %0d does not take snoop data from agent %0d", tracker, agent));
      end
      snoop_data_valid = 1'b1;
      snoop_data = '{hid: hid_t'(tracker), agent: agent_t'(agent), state: state};
      step();
      snoop_data_valid = 1'b0;
    endtask

    static task evict(int unsigned tracker, int unsigned agent, logic flush, state_e state);
      absorb_valid = 1'b1;
      absorb = '0;
      absorb.hid = hid_t'(tracker);
      absorb.agent = agent_t'(agent);
      absorb.flush = flush;
      absorb.state = state;
      step();
      absorb_valid = 1'b0;
    endtask

    // Checks
    static task check(bit condition, string what);
      if (!condition) begin
        failures++;
        $error("cycle %0d: %s", cycle, what);
      end
    endtask

    typedef enum {
      SEEN_SNOOPS,
      SEEN_COMPS,
      SEEN_WRITES,
      SEEN_READS,
      SEEN_RELEASES,
      SEEN_MEM_WRITES,
      SEEN_RELOOKS,
      SEEN_HANDOFFS,
      SEEN_ERRORS
    } seen_e;

    static function int unsigned seen_count(seen_e which);
      case (which)
        SEEN_SNOOPS: return snoops.size();
        SEEN_COMPS: return comps.size();
        SEEN_WRITES: return writes.size();
        SEEN_READS: return reads.size();
        SEEN_RELEASES: return releases.size();
        SEEN_MEM_WRITES: return mem_writes.size();
        SEEN_HANDOFFS: return handoffs.size();
        SEEN_ERRORS: return errors.size();
        default: return relooks.size();
      endcase
    endfunction

    static task wait_for(seen_e which, int unsigned wanted, string what, int unsigned limit = 400);
      int unsigned waited;
      waited = 0;
      while (seen_count(
          which
      ) < wanted && waited < limit) begin
        step();
        waited++;
      end
      check(seen_count(which) >= wanted, {"timed out waiting for ", what});
    endtask

    static task clear_seen();
      snoops.delete();
      comps.delete();
      writes.delete();
      reads.delete();
      mem_writes.delete();
      releases.delete();
      release_cycles.delete();
      handoffs.delete();
      fill_done_cycles.delete();
      relooks.delete();
      errors.delete();
      error_log.delete();
      io_dones.delete();
      mw_done_cycles.delete();
      mw_done_entries.delete();
      rd_done_cycles.delete();
      stash_ends.delete();
      stash_accepts = 0;
      stash_declines = 0;
      stash_drops = 0;
      ack_of_agent.delete();
      ack_of_tracker.delete();
      comp_slot.delete();
    endtask

    static task expect_snoop(int unsigned index, snp_op_e op, int unsigned dst, int unsigned hid);
      if (index >= snoops.size()) begin
        check(0, $sformatf("snoop %0d missing", index));
        return;
      end
      check(
          snoops[index].flit.op == op && snoops[index].flit.dst == agent_t'(dst) &&
            snoops[index].flit.hid == hid_t'(hid),
          $sformatf(
          "snoop %0d: expected op %0d to %0d hid %0d, seen op %0d to %0d hid %0d",
          index,
          op,
          dst,
          hid,
          snoops[index].flit.op,
          snoops[index].flit.dst,
          snoops[index].flit.hid
          ));
    endtask

    static task expect_comp(int unsigned tracker, comp_kind_e kind, int unsigned dst,
                            state_e state);
      wait_for(SEEN_COMPS, 1, "completion");
      if (comps.size() == 0) return;
      check(
          comps[0].comp.tracker == tracker_t'(tracker) && comps[0].comp.kind == kind &&
            comps[0].comp.dst == agent_t'(dst) && comps[0].comp.state == state,
          $sformatf(
          "completion: expected kind %0d to %0d state %0d, seen kind %0d to %0d state %0d",
          kind,
          dst,
          state,
          comps[0].comp.kind,
          comps[0].comp.dst,
          comps[0].comp.state
          ));
    endtask

    // How a transaction leaves its snoop filter way: written, given back
    // unchanged, or untouched because a miss without allocation reserved none
    typedef enum {
      END_WRITE,
      END_GIVE_BACK,
      END_NO_WAY
    } end_write_e;

    // Completion write, release and free, with the entry compared field by field.
    // A tracker whose completion named a done-ack entry writes with the hand-off
    // flag, hands the line over, and the entry gives back the way before it
    // releases the line.
    static task expect_finish(int unsigned tracker, sf_dir_t expected,
                              end_write_e mode = END_WRITE);
      dir_live_t seen_live;
      dir_live_t expected_live;
      hid_t name;
      int found;
      int give_back;
      int others;
      bit handed;
      sent_ack_name(tracker, name);
      if (mode != END_NO_WAY) wait_for(SEEN_WRITES, 1, "snoop filter write");
      wait_for(SEEN_RELEASES, 1, "release");
      found = -1;
      give_back = -1;
      others = 0;
      foreach (writes[i]) begin
        if (writes[i].write.hid == hid_t'(tracker)) begin
          if (writes[i].write.write == (mode == END_WRITE)) found = i;
          else others++;
        end
        if (writes[i].write.hid == name && !writes[i].write.write && hid_is_done_ack(name)) begin
          give_back = i;
        end
      end
      if (mode == END_GIVE_BACK) begin
        check(found >= 0 && others == 0, "way not given back unchanged");
      end else if (mode == END_NO_WAY) begin
        check(found < 0 && others == 0 && give_back < 0, "snoop filter write without a reserved way");
      end else begin
        check(found >= 0, "completion write missing its write flag or home id");
      end
      if (found >= 0 && mode == END_WRITE) begin
        seen_live = dir_decode(writes[found].write.dir);
        expected_live = dir_decode(expected);
        check(writes[found].write.dir.kind == expected.kind && seen_live == expected_live,
              $sformatf(
              "entry: expected kind %0d owner %0d/%0d sharers %h count %0d, seen kind %0d owner %0d/%0d sharers %h count %0d",
              expected.kind,
              expected_live.owner_valid,
              expected_live.owner,
              expected_live.sharers,
              expected_live.count,
              writes[found].write.dir.kind,
              seen_live.owner_valid,
              seen_live.owner,
              seen_live.sharers,
              seen_live.count
              ));
        check(writes[found].write.handoff == hid_is_done_ack(name) &&
                  (!hid_is_done_ack(name) || writes[found].write.next_hid == name),
              $sformatf("completion write hand-off %0d to %0d, named %0d", writes[found].write.handoff,
                        writes[found].write.next_hid, name));
      end
      if (releases.size() != 0) begin
        check(releases[0] == name, $sformatf("release of home id %0d, expected %0d", releases[0], name));
      end
      if (hid_is_done_ack(name)) begin
        handed = 1'b0;
        foreach (handoffs[i]) begin
          if (handoffs[i].hid == hid_t'(tracker) && handoffs[i].to == name) handed = 1'b1;
        end
        check(handed, "no hand-off to the named done-ack entry");
        check(give_back >= 0 || mode == END_NO_WAY, "done-ack entry did not give its way back");
        if (give_back >= 0 && releases.size() != 0) begin
          check(writes[give_back].cycle < release_cycles[0], "line released before the way give-back");
          check(writes[give_back].write.line == writes[found].write.line &&
                    writes[give_back].write.way == writes[found].write.way,
                "way give-back for another line or way");
        end
        if (handoffs.size() != 0 && releases.size() != 0) begin
          check(handoffs[0].cycle < release_cycles[0], "done-ack entry released before its hand-off");
        end
      end else begin
        check(handoffs.size() == 0, "hand-off of a tracker that named itself");
      end
      step(MEMORY_LATENCY + 4);
      check(trk_free[tracker], "tracker not free at the end");
      check(errors.size() == 0, "unexpected error event");
    endtask

    `include "tb_engine_io.svh"
    `include "tb_engine_stash.svh"

    // Tests
    static task test_shared_alone();
      int unsigned start;
      $display("test: fetch-shared of an uncached line");
      clear_seen();
      start = cycle;
      allocate(5, HOP_FETCH_SHARED, 3, make_line(100), 1'b1);
      lookup(5, 1'b0, '0);
      expect_comp(5, COMP_FILL, 3, ST_E);
      check(comps.size() != 0 && comps[0].cycle < start + MEMORY_LATENCY,
            "fill not cut through ahead of the memory data");
      check(snoops.size() == 0 && reads.size() == 0, "snoop or second read for an uncached line");
      done_ack(3);
      expect_finish(5, make_dir(1'b1, 3, '0));
    endtask

    static task test_shared_forward();
      int unsigned decided;
      $display("test: fetch-shared forwarded by the owner");
      clear_seen();
      allocate(1, HOP_FETCH_SHARED, 2, make_line(101), 1'b0);
      step();
      decided = cycle;
      lookup(1, 1'b1, make_dir(1'b1, 7, '0));
      wait_for(SEEN_SNOOPS, 1, "forward snoop");
      expect_snoop(0, SNP_FWD_SHARED, 7, 1);
      check(snoops.size() != 0 && snoops[0].cycle == decided + 2,
            "forward snoop not two cycles after the decision");
      check(snoops.size() != 0 && snoops[0].flit.requester == agent_t'(2),
            "forward without requester");
      done_ack(2);
      answer(1, RIN_FWD_DONE, 7, ST_O);
      step(2);
      check(comps.size() == 0, "home completion for forwarded data");
      expect_finish(1, make_dir(1'b1, 7, agent_vec_t'(1) << 2));
    endtask

    static task test_shared_forward_clean();
      $display("test: fetch-shared forwarded by a clean owner, which keeps S");
      clear_seen();
      allocate(1, HOP_FETCH_SHARED, 6, make_line(117), 1'b1);
      lookup(1, 1'b1, make_dir(1'b1, 0, '0));
      wait_for(SEEN_SNOOPS, 1, "forward snoop");
      expect_snoop(0, SNP_FWD_SHARED, 0, 1);
      answer(1, RIN_FWD_DONE, 0, ST_S);
      done_ack(6);
      expect_finish(1, make_dir(1'b0, 0, (agent_vec_t'(1) << 0) | (agent_vec_t'(1) << 6)));
    endtask

    static task test_read_latency();
      int unsigned decided;
      $display("test: memory read one cycle after the decision");
      clear_seen();
      allocate(2, HOP_FETCH_SHARED, 4, make_line(102), 1'b0);
      step();
      decided = cycle;
      lookup(2, 1'b1, make_dir(1'b0, 0, agent_vec_t'(1) << 6));
      wait_for(SEEN_READS, 1, "memory read");
      check(reads.size() != 0 && reads[0].cycle == decided + 1,
            "read not one cycle after the decision");
      check(reads.size() != 0 && reads[0].read.tracker == tracker_t'(2),
            "read for the wrong tracker");
      expect_comp(2, COMP_FILL, 4, ST_S);
      done_ack(4);
      expect_finish(2, make_dir(1'b0, 0, (agent_vec_t'(1) << 6) | (agent_vec_t'(1) << 4)));
    endtask

    static task test_owned_recall();
      $display("test: fetch-owned with sharers and a dirty owner");
      clear_seen();
      allocate(3, HOP_FETCH_OWNED, 0, make_line(103), 1'b1);
      lookup(3, 1'b1, make_dir(1'b1, 6, (agent_vec_t'(1) << 1) | (agent_vec_t'(1) << 4)));
      wait_for(SEEN_SNOOPS, 3, "kill and recall snoops");
      expect_snoop(0, SNP_KILL, 1, 3);
      expect_snoop(1, SNP_KILL, 4, 3);
      expect_snoop(2, SNP_RECALL, 6, 3);
      check(rd_drop[3], "memory data not dropped under a recall");
      answer(3, RIN_SNOOP_ACK, 1, ST_S);
      send_snoop_data(3, 6, ST_M);
      step(MEMORY_LATENCY);
      check(comps.size() == 0, "fill before every kill was answered");
      answer(3, RIN_SNOOP_ACK, 4, ST_S);
      expect_comp(3, COMP_FILL, 0, ST_M);
      done_ack(0);
      expect_finish(3, make_dir(1'b1, 0, '0));
    endtask

    static task test_upgrade_in_place();
      $display("test: upgrade from a listed sharer");
      clear_seen();
      allocate(4, HOP_UPGRADE, 2, make_line(104), 1'b1);
      lookup(4, 1'b1, make_dir(1'b0, 0, (agent_vec_t'(1) << 2) | (agent_vec_t'(1) << 5)));
      wait_for(SEEN_SNOOPS, 1, "kill");
      expect_snoop(0, SNP_KILL, 5, 4);
      step(3);
      check(comps.size() == 0, "upgraded before the kill was answered");
      answer(4, RIN_SNOOP_ACK, 5, ST_S);
      expect_comp(4, COMP_UPGRADED, 2, ST_M);
      done_ack(2);
      expect_finish(4, make_dir(1'b1, 2, '0));
    endtask

    static task test_upgrade_from_owner();
      $display("test: upgrade from the recorded owner kills only the sharers");
      clear_seen();
      allocate(4, HOP_UPGRADE, 3, make_line(125), 1'b0);
      lookup(4, 1'b1, make_dir(1'b1, 3, '0));
      expect_comp(4, COMP_UPGRADED, 3, ST_M);
      check(snoops.size() == 0, "snoop for an owner alone with its line");
      done_ack(3);
      expect_finish(4, make_dir(1'b1, 3, '0));
      clear_seen();
      allocate(4, HOP_UPGRADE, 3, make_line(126), 1'b0);
      lookup(4, 1'b1, make_dir(1'b1, 3, agent_vec_t'(1) << 6));
      wait_for(SEEN_SNOOPS, 1, "kill of the sharer");
      expect_snoop(0, SNP_KILL, 6, 4);
      step(4);
      check(snoops.size() == 1, "the upgrading owner was snooped");
      answer(4, RIN_SNOOP_ACK, 6, ST_S);
      expect_comp(4, COMP_UPGRADED, 3, ST_M);
      done_ack(3);
      expect_finish(4, make_dir(1'b1, 3, '0));
    endtask

    static task test_forward_flush_race();
      $display("test: owner flushes while it owes the forward");
      clear_seen();
      allocate(6, HOP_FETCH_SHARED, 1, make_line(105), 1'b1);
      lookup(6, 1'b1, make_dir(1'b1, 7, '0));
      evict(6, 7, 1'b1, ST_M);
      check(rd_drop[6], "flush did not drop memory data at once");
      wait_for(SEEN_SNOOPS, 1, "forward snoop");
      expect_snoop(0, SNP_FWD_SHARED, 7, 6);
      answer(6, RIN_SNOOP_ACK, 7, ST_I);
      expect_comp(6, COMP_FILL, 1, ST_S);
      check(reads.size() == 0, "memory read although flush data was in the slot");
      done_ack(1);
      expect_finish(6, make_dir(1'b0, 0, agent_vec_t'(1) << 1));
    endtask

    static task test_absorb_before_decision();
      $display("test: sharer drop absorbed before the lookup result");
      clear_seen();
      allocate(7, HOP_FETCH_SHARED, 0, make_line(106), 1'b1);
      evict(7, 4, 1'b0, ST_S);
      lookup(7, 1'b1, make_dir(1'b0, 0, agent_vec_t'(1) << 4));
      expect_comp(7, COMP_FILL, 0, ST_E);
      done_ack(0);
      expect_finish(7, make_dir(1'b1, 0, '0));
    endtask

    static task test_requester_drop_before_write();
      $display("test: requester drops its copy before the completion write");
      clear_seen();
      wr_ready = 1'b0;
      allocate(8, HOP_FETCH_SHARED, 5, make_line(107), 1'b1);
      lookup(8, 1'b1, make_dir(1'b0, 0, agent_vec_t'(1) << 3));
      expect_comp(8, COMP_FILL, 5, ST_S);
      done_ack(5);
      step(3);
      evict(8, 5, 1'b0, ST_S);
      wr_ready = 1'b1;
      expect_finish(8, make_dir(1'b0, 0, agent_vec_t'(1) << 3));
    endtask

    static task test_drop_at_release();
      $display("test: sharer drop in the cycle the line would be released");
      clear_seen();
      wr_ready = 1'b0;
      allocate(10, HOP_FETCH_SHARED, 2, make_line(118), 1'b1);
      lookup(10, 1'b1, make_dir(1'b0, 0, agent_vec_t'(1) << 7));
      expect_comp(10, COMP_FILL, 2, ST_S);
      done_ack(2);
      while (!wr_valid) step();
      wr_ready = 1'b1;
      step();
      wr_ready = 1'b0;
      evict(10, 7, 1'b0, ST_S);
      step(2);
      check(releases.size() == 0, "line released although its entry changed");
      wr_ready = 1'b1;
      check(writes.size() == 1, "first completion write missing");
      writes.delete();
      expect_finish(10, make_dir(1'b0, 0, agent_vec_t'(1) << 2));
    endtask

    static task test_park_and_relook();
      $display("test: lookup that needs a victim gives its way back and looks up again");
      clear_seen();
      allocate(9, HOP_FETCH_OWNED, 1, make_line(108), 1'b1);
      lookup(9, 1'b0, '0, 1'b0, 1'b1);
      wait_for(SEEN_WRITES, 1, "way give-back");
      check(writes.size() != 0 && !writes[0].write.write, "give-back carried a write");
      step(4);
      check(relooks.size() == 0, "looked up again before a wake");
      wake[line_bank(make_line(108))] = 1'b1;
      step();
      wake = '0;
      wait_for(SEEN_RELOOKS, 1, "relook");
      check(relooks.size() != 0 && relooks[0].hid == hid_t'(9) && relooks[0].line == make_line(108),
            "relook for the wrong line");
      writes.delete();
      lookup(9, 1'b0, '0);
      expect_comp(9, COMP_FILL, 1, ST_M);
      done_ack(1);
      expect_finish(9, make_dir(1'b1, 1, '0));
    endtask

    static task test_unowed_answer();
      $display("test: answer that nobody owes");
      clear_seen();
      answer(10, RIN_SNOOP_ACK, 3, ST_I);
      step(3);
      check(errors.size() == 1 && errors[0].class_ == ERR_PROTOCOL && errors[0].agent == agent_t'(3),
            "no protocol error for an unowed answer");
      errors.delete();
    endtask

    // Error causes of several sources at one tracker in one cycle, and again
    // in the next cycle. Each cause gives its own record on its own source,
    // all of one cycle together, with the tracker's line and the agent of
    // the cause's lane, or the requester for a decision.
    typedef struct {
      int unsigned source;
      int unsigned agent;
    } record_wanted_t;

    static task expect_records_by_cycle(record_wanted_t wanted[$], int unsigned per_cycle[$],
                                        line_addr_t line, string what);
      int unsigned first;
      int unsigned index;
      step(4);
      check(error_log.size() == wanted.size(),
            $sformatf("%s: %0d records, expected %0d", what, error_log.size(), wanted.size()));
      if (error_log.size() != wanted.size()) return;
      first = error_log[0].cycle;
      index = 0;
      foreach (per_cycle[c]) begin
        for (int r = 0; r < int'(per_cycle[c]); r++) begin
          check(error_log[index].cycle == first + c && error_log[index].source == wanted[index].source &&
                    error_log[index].record.agent == agent_t'(wanted[index].agent) &&
                    error_log[index].record.line == line,
                $sformatf("%s: record %0d in cycle +%0d source %0d agent %0d line %h, expected cycle +%0d source %0d agent %0d line %h",
                          what, index, error_log[index].cycle - first, error_log[index].source,
                          error_log[index].record.agent, error_log[index].record.line, c,
                          wanted[index].source, wanted[index].agent, line));
          index++;
        end
      end
      errors.delete();
      error_log.delete();
    endtask

    static task test_error_causes_meet();
      line_addr_t line = make_line(320);
      line_addr_t owned_line = make_line(321);
      record_wanted_t wanted[$];
      $display("test: error causes of one tracker meet in one cycle and the next");
      clear_seen();

      // A stray snoop-ack, stray snoop data and a drop from an unlisted agent
      // while the owner's forward is out, then a stray forward-done and more
      // stray data in the next cycle
      allocate(12, HOP_FETCH_SHARED, 2, line, 1'b0);
      lookup(12, 1'b1, make_dir(1'b1, 7, '0));
      wait_for(SEEN_SNOOPS, 1, "forward snoop");
      rsp_in_valid = 1'b1;
      rsp_in = '{op: RIN_SNOOP_ACK, src: agent_t'(4), hid: hid_t'(12), state: ST_I};
      snoop_data_valid = 1'b1;
      snoop_data = '{hid: hid_t'(12), agent: agent_t'(5), state: ST_M};
      absorb_valid = 1'b1;
      absorb = '0;
      absorb.hid = hid_t'(12);
      absorb.agent = agent_t'(6);
      absorb.state = ST_S;
      step();
      absorb_valid = 1'b0;
      rsp_in = '{op: RIN_FWD_DONE, src: agent_t'(3), hid: hid_t'(12), state: ST_I};
      snoop_data = '{hid: hid_t'(12), agent: agent_t'(1), state: ST_E};
      step();
      rsp_in_valid = 1'b0;
      snoop_data_valid = 1'b0;
      wanted = '{'{sph_engine_pkg::ERR_SOURCE_ANSWER, 4}, '{sph_engine_pkg::ERR_SOURCE_SNOOP_DATA, 5},
                 '{sph_engine_pkg::ERR_SOURCE_ABSORB, 6}, '{sph_engine_pkg::ERR_SOURCE_ANSWER, 3},
                 '{sph_engine_pkg::ERR_SOURCE_SNOOP_DATA, 1}};
      expect_records_by_cycle(wanted, '{3, 2}, line, "causes while the forward is out");
      answer(12, RIN_FWD_DONE, 7, ST_S);
      done_ack(2);
      expect_finish(12, make_dir(1'b0, 0, (agent_vec_t'(1) << 2) | (agent_vec_t'(1) << 7)));

      // All four tracker causes in the deciding cycle of a fetch-owned from
      // the agent that the entry names as owner
      clear_seen();
      allocate(13, HOP_FETCH_OWNED, 3, owned_line, 1'b0);
      lookup(13, 1'b1, make_dir(1'b1, 3, '0));
      rsp_in_valid = 1'b1;
      rsp_in = '{op: RIN_SNOOP_ACK, src: agent_t'(5), hid: hid_t'(13), state: ST_I};
      snoop_data_valid = 1'b1;
      snoop_data = '{hid: hid_t'(13), agent: agent_t'(6), state: ST_M};
      absorb_valid = 1'b1;
      absorb = '0;
      absorb.hid = hid_t'(13);
      absorb.agent = agent_t'(4);
      absorb.state = ST_S;
      step();
      rsp_in_valid = 1'b0;
      snoop_data_valid = 1'b0;
      absorb_valid = 1'b0;
      wanted = '{'{sph_engine_pkg::ERR_SOURCE_ANSWER, 5}, '{sph_engine_pkg::ERR_SOURCE_SNOOP_DATA, 6},
                 '{sph_engine_pkg::ERR_SOURCE_ABSORB, 4}, '{sph_engine_pkg::ERR_SOURCE_DECISION, 3}};
      expect_records_by_cycle(wanted, '{4}, owned_line, "causes in the deciding cycle");
      expect_comp(13, COMP_FILL, 3, ST_M);
      done_ack(3);
      expect_finish(13, make_dir(1'b1, 3, '0));
    endtask

    // Stray snoop-acks in every cycle up to a tracker's last busy cycle, and
    // the tracker taken again with another line in the next cycle. Every
    // record gives the first line.
    static task test_error_tracker_taken_again();
      line_addr_t line = make_line(322);
      line_addr_t next_line = make_line(323);
      hid_t name;
      int unsigned sent;
      $display("test: stray answers until a tracker frees, tracker taken again in the next cycle");
      clear_seen();
      fill_hold = 1'b1;
      allocate(14, HOP_FETCH_SHARED, 2, line, 1'b0);
      lookup(14, 1'b0, '0);
      expect_comp(14, COMP_FILL, 2, ST_E);
      sent_ack_name(14, name);
      check(hid_is_done_ack(name), "the fill named no done-ack entry");
      fill_hold = 1'b0;
      sent = 0;
      while (!trk_free[14] && sent < 64) begin
        rsp_in_valid = 1'b1;
        rsp_in = '{op: RIN_SNOOP_ACK, src: agent_t'(6), hid: hid_t'(14), state: ST_I};
        step();
        rsp_in_valid = 1'b0;
        sent++;
      end
      check(trk_free[14], "tracker did not free");
      allocate(14, HOP_FETCH_SHARED, 5, next_line, 1'b0);
      step(4);
      check(sent != 0 && error_log.size() == sent,
            $sformatf("%0d records for %0d stray answers", error_log.size(), sent));
      foreach (error_log[i]) begin
        check(error_log[i].source == sph_engine_pkg::ERR_SOURCE_ANSWER &&
                  error_log[i].record.agent == agent_t'(6) && error_log[i].record.line == line,
              $sformatf("record %0d of %0d from source %0d agent %0d line %h", i, error_log.size(),
                        error_log[i].source, error_log[i].record.agent, error_log[i].record.line));
      end
      errors.delete();
      error_log.delete();
      done_ack(2);
      wait_for(SEEN_RELEASES, 1, "release of the first line");
      step(2);
      clear_seen();
      lookup(14, 1'b0, '0);
      expect_comp(14, COMP_FILL, 5, ST_E);
      done_ack(5);
      expect_finish(14, make_dir(1'b1, 5, '0));
    endtask

    static task test_owned_forward();
      $display("test: fetch-owned forwarded by a lone owner, memory read still in flight");
      clear_seen();
      allocate(13, HOP_FETCH_OWNED, 4, make_line(111), 1'b1);
      lookup(13, 1'b1, make_dir(1'b1, 2, '0));
      wait_for(SEEN_SNOOPS, 1, "forward-owned snoop");
      expect_snoop(0, SNP_FWD_OWNED, 2, 13);
      answer(13, RIN_FWD_DONE, 2, ST_I);
      if (hid_is_done_ack(tracker_ack_name(13))) begin
        wait_for(SEEN_HANDOFFS, 1, "hand-off");
        check(!trk_free[13], "tracker freed before its speculative read returned");
        done_ack(4);
      end else begin
        done_ack(4);
        wait_for(SEEN_RELEASES, 1, "release");
        check(!trk_free[13], "tracker freed before its speculative read returned");
      end
      check(comps.size() == 0, "home completion for forwarded data");
      expect_finish(13, make_dir(1'b1, 4, '0));
    endtask

    static task test_recall_clean_owner();
      $display("test: recalled owner had dropped a clean copy, so memory is read again");
      clear_seen();
      allocate(14, HOP_FETCH_OWNED, 1, make_line(112), 1'b1);
      lookup(14, 1'b1, make_dir(1'b1, 3, agent_vec_t'(1) << 5));
      evict(14, 3, 1'b0, ST_E);
      wait_for(SEEN_SNOOPS, 2, "kill and recall");
      expect_snoop(0, SNP_KILL, 5, 14);
      expect_snoop(1, SNP_RECALL, 3, 14);
      answer(14, RIN_SNOOP_ACK, 5, ST_S);
      answer(14, RIN_SNOOP_ACK, 3, ST_I);
      wait_for(SEEN_READS, 1, "memory read after the recall came back empty", 60);
      check(!rd_drop[14] || reads.size() == 0, "memory read issued while its data would be dropped");
      expect_comp(14, COMP_FILL, 1, ST_M);
      check(comps.size() != 0 && reads.size() != 0 && comps[0].cycle > reads[0].cycle,
            "fill before the second memory read was issued");
      done_ack(1);
      expect_finish(14, make_dir(1'b1, 1, '0));
    endtask

    static task test_upgrade_not_listed();
      $display("test: upgrade from an agent that lost its copy is served with data");
      clear_seen();
      allocate(0, HOP_UPGRADE, 6, make_line(113), 1'b1);
      lookup(0, 1'b1, make_dir(1'b0, 0, agent_vec_t'(1) << 2));
      wait_for(SEEN_SNOOPS, 1, "kill");
      expect_snoop(0, SNP_KILL, 2, 0);
      answer(0, RIN_SNOOP_ACK, 2, ST_S);
      expect_comp(0, COMP_FILL, 6, ST_M);
      done_ack(6);
      expect_finish(0, make_dir(1'b1, 6, '0));
    endtask

    static task test_credit_stall();
      $display("test: snoops wait while the link has no credits");
      clear_seen();
      credit_hold = 1'b1;
      step(PARTNER_CREDITS + 2);
      allocate(15, HOP_FETCH_OWNED, 0, make_line(114), 1'b1);
      lookup(15, 1'b1, make_dir(
             1'b1,
             6,
             (agent_vec_t'(1) << 1) | (agent_vec_t'(1) << 2) |
                                         (agent_vec_t'(1) << 3) | (agent_vec_t'(1) << 4)
             ));
      step(20);
      check(snoops.size() == PARTNER_CREDITS, $sformatf(
            "%0d snoops sent on %0d credits", snoops.size(), PARTNER_CREDITS));
      credit_hold = 1'b0;
      wait_for(SEEN_SNOOPS, 5, "snoops after credits returned");
      for (int a = 1; a <= 4; a++) begin
        expect_snoop(a - 1, SNP_KILL, a, 15);
        answer(15, RIN_SNOOP_ACK, a, ST_S);
      end
      expect_snoop(4, SNP_RECALL, 6, 15);
      send_snoop_data(15, 6, ST_O);
      expect_comp(15, COMP_FILL, 0, ST_M);
      done_ack(0);
      done_ack(0);
      step(3);
      check(errors.size() == 1, "second done-ack not reported");
      errors.delete();
      expect_finish(15, make_dir(1'b1, 0, '0));
    endtask

    static task test_recover();
      int unsigned first_write;
      $display("test: lost directory field recovered by broadcast, owner data written to memory");
      clear_seen();
      allocate(3, HOP_FETCH_SHARED, 2, make_line(115), 1'b1);
      lk_rsp_valid = 1'b1;
      lk_rsp = '0;
      lk_rsp.hid = hid_t'(3);
      lk_rsp.hit = 1'b1;
      lk_rsp.dir.kind = DIR_SHARED_ALL;
      lk_rsp.recover = 1'b1;
      step();
      lk_rsp_valid = 1'b0;
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        expect_snoop(a, SNP_RECOVER, a, 3);
      end
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a == 5) send_snoop_data(3, a, ST_M);
        else answer(3, RIN_SNOOP_ACK, a, ST_I);
      end
      expect_comp(3, COMP_FILL, 2, ST_E);
      done_ack(2);
      wait_for(SEEN_MEM_WRITES, 1, "memory write of the recovered data");
      check(mem_writes.size() != 0 && mem_writes[0].write.tracker == tracker_t'(3),
            "memory write for the wrong tracker");
      check(writes.size() == 0, "entry written before the recovered data reached memory");
      expect_finish(3, make_dir(1'b1, 2, '0));
    endtask

    static task test_count_owned_evict();
      int unsigned holders[$];
      $display("test: fetch-owned in count mode, a counted sharer drops during the broadcast");
      clear_seen();
      holders = '{4, 7, 9};
      allocate(16, HOP_FETCH_OWNED, 1, make_line(116), 1'b1);
      lookup(16, 1'b1, make_count_dir(1'b0, 0, holders.size()));
      evict(16, 7, 1'b0, ST_S);
      wait_for(SEEN_SNOOPS, NUM_AGENTS - 1, "kill-all broadcast", 600);
      for (int a = 0; a < NUM_AGENTS - 1; a++) begin
        expect_snoop(a, SNP_KILL_ALL, a < 1 ? a : a + 1, 16);
      end
      step(MEMORY_LATENCY);
      answer(16, RIN_SNOOP_ACK, 4, ST_S);
      step(3);
      check(comps.size() == 0, "fill after one of three holders");
      answer(16, RIN_SNOOP_ACK, 9, ST_S);
      expect_comp(16, COMP_FILL, 1, ST_M);
      done_ack(1);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a != 1 && a != 4 && a != 9) answer(16, RIN_SNOOP_ACK, a, ST_I);
      end
      expect_finish(16, make_dir(1'b1, 1, '0));
    endtask

    static task test_forwarder_drops();
      $display("test: clean owner forwards, then drops its S copy before forward-done arrives");
      clear_seen();
      allocate(2, HOP_FETCH_SHARED, 3, make_line(119), 1'b1);
      lookup(2, 1'b1, make_dir(1'b1, 5, '0));
      wait_for(SEEN_SNOOPS, 1, "forward snoop");
      evict(2, 5, 1'b0, ST_S);
      answer(2, RIN_FWD_DONE, 5, ST_S);
      done_ack(3);
      check(comps.size() == 0, "home completion although the owner forwarded");
      expect_finish(2, make_dir(1'b0, 0, agent_vec_t'(1) << 3));
    endtask

    // The owner's eviction and its forward-done reach the slice in one cycle
    static task evict_with_forward_done(int unsigned tracker, int unsigned agent, logic flush,
                                        state_e new_state);
      absorb_valid = 1'b1;
      absorb = '0;
      absorb.hid = hid_t'(tracker);
      absorb.agent = agent_t'(agent);
      absorb.flush = flush;
      absorb.state = flush ? ST_O : ST_S;
      rsp_in_valid = 1'b1;
      rsp_in = '{op: RIN_FWD_DONE, src: agent_t'(agent), hid: hid_t'(tracker), state: new_state};
      step();
      absorb_valid = 1'b0;
      rsp_in_valid = 1'b0;
    endtask

    static task test_forwarder_drops_same_cycle();
      $display("test: forwarder's drop and its forward-done in the same cycle");
      clear_seen();
      allocate(3, HOP_FETCH_SHARED, 6, make_line(127), 1'b1);
      lookup(3, 1'b1, make_dir(1'b1, 5, '0));
      wait_for(SEEN_SNOOPS, 1, "forward snoop");
      evict_with_forward_done(3, 5, 1'b0, ST_S);
      done_ack(6);
      expect_finish(3, make_dir(1'b0, 0, agent_vec_t'(1) << 6));
      $display("test: dirty forwarder's flush and its forward-done O in the same cycle");
      clear_seen();
      allocate(4, HOP_FETCH_SHARED, 1, make_line(128), 1'b1);
      lookup(4, 1'b1, make_dir(1'b1, 2, agent_vec_t'(1) << 7));
      wait_for(SEEN_SNOOPS, 1, "forward snoop");
      evict_with_forward_done(4, 2, 1'b1, ST_O);
      done_ack(1);
      expect_finish(4, make_dir(1'b0, 0, (agent_vec_t'(1) << 7) | (agent_vec_t'(1) << 1)));
    endtask

    static task test_read_port_stall();
      $display("test: stalled read port keeps its grant when a newer decision wants it");
      clear_seen();
      rd_ready = 1'b0;
      allocate(4, HOP_FETCH_SHARED, 1, make_line(120), 1'b0);
      lookup(4, 1'b0, '0);
      allocate(5, HOP_FETCH_SHARED, 2, make_line(121), 1'b0);
      lookup(5, 1'b0, '0);
      step(3);
      rd_ready = 1'b1;
      wait_for(SEEN_READS, 2, "both reads");
      check(reads.size() == 2 && reads[0].read.tracker == tracker_t'(4),
            "stalled read overtaken by a newer one");
      wait_for(SEEN_COMPS, 2, "both fills");
      done_ack(1);
      done_ack(2);
      wait_for(SEEN_RELEASES, 2, "both releases");
      step(MEMORY_LATENCY + 4);
      check(trk_free[4] && trk_free[5], "trackers busy after the stalled reads");
    endtask

    static task test_read_port_order();
      int unsigned decided;
      bit read_seen[NUM_TRACKERS];
      $display("test: a fresh decision's read passes trackers waiting on the read port");
      clear_seen();
      rd_ready = 1'b0;
      for (int t = 1; t <= 4; t++) begin
        allocate(t, HOP_FETCH_SHARED, t, make_line(130 + t), 1'b0);
        lookup(t, 1'b0, '0);
      end
      allocate(5, HOP_FETCH_SHARED, 5, make_line(135), 1'b0);
      step(2);
      rd_ready = 1'b1;
      step();
      decided = cycle;
      lookup(5, 1'b0, '0);
      wait_for(SEEN_READS, 5, "five reads");
      foreach (reads[i]) begin
        check(!read_seen[reads[i].read.tracker], "second read for one tracker");
        read_seen[reads[i].read.tracker] = 1'b1;
        if (reads[i].read.tracker == tracker_t'(5)) begin
          check(reads[i].cycle == decided + 1, "fresh read waited behind older trackers");
        end
      end
      wait_for(SEEN_COMPS, 5, "five fills");
      for (int agent = 1; agent <= 5; agent++) begin
        done_ack(agent);
      end
      wait_for(SEEN_RELEASES, 5, "five releases");
      step(MEMORY_LATENCY + 4);
      check(trk_free[1] && trk_free[5], "trackers busy after the reads");
    endtask

    static task test_job_port_order();
      int unsigned trackers[3] = '{3, 6, 9};
      int unsigned requesters[3] = '{0, 2, 4};
      int unsigned sharers[3] = '{1, 3, 5};
      int unsigned owners[3] = '{6, 7, 6};
      $display("test: fresh decisions' kills pass recalls waiting on the job port");
      clear_seen();
      for (int i = 0; i < 3; i++) begin
        allocate(trackers[i], HOP_FETCH_OWNED, requesters[i], make_line(150 + i), 1'b1);
      end
      // Back to back, so each direct kill is granted while earlier recalls wait
      for (int i = 0; i < 3; i++) begin
        lookup(trackers[i], 1'b1, make_dir(1'b1, owners[i], agent_vec_t'(1) << sharers[i]));
      end
      wait_for(SEEN_SNOOPS, 6, "kills and recalls");
      for (int i = 0; i < 3; i++) begin
        answer(trackers[i], RIN_SNOOP_ACK, sharers[i], ST_S);
        send_snoop_data(trackers[i], owners[i], ST_M);
        expect_comp(trackers[i], COMP_FILL, requesters[i], ST_M);
        done_ack(requesters[i]);
        expect_finish(trackers[i], make_dir(1'b1, requesters[i], '0));
        clear_seen();
      end
    endtask

    static task test_wake_before_park();
      $display("test: wake between the lookup read and its result sends the lookup again at once");
      clear_seen();
      allocate(6, HOP_FETCH_SHARED, 0, make_line(122), 1'b1);
      lk_rsp_valid = 1'b1;
      lk_rsp = '0;
      lk_rsp.hid = hid_t'(6);
      lk_rsp.park = 1'b1;
      lk_rsp.wake_seen = 1'b1;
      step();
      lk_rsp_valid = 1'b0;
      wait_for(SEEN_RELOOKS, 1, "relook without a wake pulse", 10);
      lookup(6, 1'b0, '0);
      expect_comp(6, COMP_FILL, 0, ST_E);
      done_ack(0);
      expect_finish(6, make_dir(1'b1, 0, '0));
    endtask

    // Done-ack table and hand-off
    static function int writes_of(hid_t hid, bit write_flag);
      int n;
      n = 0;
      foreach (writes[i]) begin
        if (writes[i].write.hid == hid && writes[i].write.write == write_flag) n++;
      end
      return n;
    endfunction

    static task test_ack_after_handoff();
      hid_t name;
      $display("test: line handed to a done-ack entry, done-ack after the hand-off");
      clear_seen();
      allocate(2, HOP_FETCH_SHARED, 3, make_line(130), 1'b1);
      lookup(2, 1'b0, '0);
      expect_comp(2, COMP_FILL, 3, ST_E);
      sent_ack_name(2, name);
      check(hid_is_done_ack(name), "completion with a free table did not name a done-ack entry");
      wait_for(SEEN_HANDOFFS, 1, "hand-off");
      check(fill_done_cycles.size() != 0 && handoffs.size() != 0 &&
                handoffs[0].cycle > fill_done_cycles[0],
            "hand-off before the fill left its slot");
      check(writes_of(hid_t'(2), 1'b1) == 1, "no single completion write before the hand-off");
      step(MEMORY_LATENCY + 4);
      check(trk_free[2], "tracker still busy after its hand-off");
      check(releases.size() == 0, "line released before its done-ack");
      done_ack(3);
      expect_finish(2, make_dir(1'b1, 3, '0));
    endtask

    static task test_early_ack_forward();
      $display("test: done-ack of a forward overtakes the owner's forward-done");
      clear_seen();
      allocate(4, HOP_FETCH_OWNED, 1, make_line(131), 1'b1);
      lookup(4, 1'b1, make_dir(1'b1, 6, '0));
      wait_for(SEEN_SNOOPS, 1, "forward-owned snoop");
      expect_snoop(0, SNP_FWD_OWNED, 6, 4);
      check(snoops.size() != 0 && hid_is_done_ack(snoops[0].flit.ack_hid),
            "forward did not name a done-ack entry");
      done_ack(1);
      step(8);
      check(writes.size() == 0 && handoffs.size() == 0 && releases.size() == 0,
            "line moved on before the forward-done");
      answer(4, RIN_FWD_DONE, 6, ST_I);
      expect_finish(4, make_dir(1'b1, 1, '0));
    endtask

    static task test_early_ack_slow_write();
      $display("test: done-ack before the recovered data's memory write has its response");
      clear_seen();
      write_latency = 60;
      allocate(3, HOP_FETCH_SHARED, 2, make_line(132), 1'b1);
      lk_rsp_valid = 1'b1;
      lk_rsp = '0;
      lk_rsp.hid = hid_t'(3);
      lk_rsp.hit = 1'b1;
      lk_rsp.dir.kind = DIR_SHARED_ALL;
      lk_rsp.recover = 1'b1;
      step();
      lk_rsp_valid = 1'b0;
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a == 1) send_snoop_data(3, a, ST_O);
        else answer(3, RIN_SNOOP_ACK, a, ST_I);
      end
      expect_comp(3, COMP_FILL, 2, ST_E);
      wait_for(SEEN_MEM_WRITES, 1, "memory write of the recovered data");
      done_ack(2);
      step(20);
      check(writes.size() == 0 && handoffs.size() == 0 && releases.size() == 0,
            "line moved on before the memory write response");
      write_latency = 4;
      expect_finish(3, make_dir(1'b1, 2, '0));
    endtask

    // Completions and forwards while every entry is bound
    static task test_table_full();
      hid_t names[$];
      hid_t forward_name;
      int unsigned fills;
      int unsigned forward_a;
      int unsigned forward_b;
      int unsigned plain;
      $display("test: done-ack table full, messages name their tracker");
      clear_seen();
      fills = NUM_DONE_ACKS - 1;
      forward_a = fills;
      plain = fills + 1;
      forward_b = fills + 2;
      allocate(forward_a, HOP_FETCH_SHARED, 5, make_line(151), 1'b0);
      lookup(forward_a, 1'b1, make_dir(1'b1, 6, '0));
      wait_for(SEEN_SNOOPS, 1, "forward that takes a free entry");
      forward_name = snoops.size() != 0 ? snoops[0].flit.ack_hid : '0;
      check(hid_is_done_ack(forward_name), "forward named its tracker with entries free");
      for (int t = 0; t < fills; t++) begin
        allocate(t, HOP_FETCH_SHARED, t, make_line(140 + t), 1'b0);
        lookup(t, 1'b0, '0);
      end
      wait_for(SEEN_COMPS, fills, "completions that take the other entries");
      wait_sends();
      foreach (comps[i]) begin
        check(hid_is_done_ack(comps[i].comp.ack_hid) && comps[i].comp.ack_hid != forward_name &&
                  !(comps[i].comp.ack_hid inside {names}),
              "completion did not name a free entry of its own");
        names.push_back(comps[i].comp.ack_hid);
      end
      allocate(plain, HOP_FETCH_SHARED, plain % NUM_AGENTS, make_line(150), 1'b0);
      lookup(plain, 1'b0, '0);
      wait_for(SEEN_COMPS, fills + 1, "completion with the table full");
      wait_sends();
      check(comps.size() > fills && comps[fills].comp.ack_hid == hid_t'(plain),
            "completion with the table full did not name its tracker");
      allocate(forward_b, HOP_FETCH_SHARED, 6, make_line(152), 1'b0);
      lookup(forward_b, 1'b1, make_dir(1'b1, 7, '0));
      wait_for(SEEN_SNOOPS, 2, "forward with the table full");
      check(snoops.size() == 2 && snoops[1].flit.ack_hid == hid_t'(forward_b),
            "forward with the table full did not name its tracker");

      // The trackers that named themselves keep their lines until their done-acks
      answer(forward_b, RIN_FWD_DONE, 7, ST_O);
      step(10);
      check(writes_of(hid_t'(forward_b), 1'b1) == 0, "self-named tracker wrote before its done-ack");
      answer(forward_b, RIN_DONE_ACK, 6, ST_I);
      answer(forward_a, RIN_FWD_DONE, 6, ST_O);
      answer(forward_name, RIN_DONE_ACK, 5, ST_I);
      answer(plain, RIN_DONE_ACK, plain % NUM_AGENTS, ST_I);
      foreach (names[i]) answer(names[i], RIN_DONE_ACK, i, ST_I);
      wait_for(SEEN_RELEASES, fills + 3, "every release", 600);
      check(releases.size() == fills + 3, "release count");
      foreach (writes[i]) begin
        if (writes[i].write.hid == hid_t'(forward_b) || writes[i].write.hid == hid_t'(plain)) begin
          check(!writes[i].write.handoff, "self-named tracker wrote with the hand-off flag");
        end
      end
      check(hid_t'(plain) inside {releases} && hid_t'(forward_b) inside {releases},
            "self-named trackers did not release their own lines");
      step(MEMORY_LATENCY + 4);
      check(trk_free == '1, "trackers busy after the table drained");
      check(errors.size() == 0, "unexpected error event");
    endtask

    static task test_fill_done_wait();
      $display("test: hand-off waits until the router has read the fill out of the slot");
      clear_seen();
      fill_hold = 1'b1;
      allocate(6, HOP_FETCH_OWNED, 4, make_line(133), 1'b1);
      lookup(6, 1'b0, '0);
      expect_comp(6, COMP_FILL, 4, ST_M);
      wait_for(SEEN_WRITES, 1, "early completion write");
      step(MEMORY_LATENCY + 10);
      check(handoffs.size() == 0 && !trk_free[6], "hand-off or free while the fill is in the slot");
      fill_hold = 1'b0;
      wait_for(SEEN_HANDOFFS, 1, "hand-off after the fill left");
      done_ack(4);
      expect_finish(6, make_dir(1'b1, 4, '0));
    endtask

    static task test_evict_in_handoff_cycle();
      int unsigned waited;
      $display("test: sharer drop absorbed in the cycle the hand-off is granted");
      clear_seen();
      allocate(7, HOP_FETCH_SHARED, 1, make_line(134), 1'b0);
      lookup(7, 1'b1, make_dir(1'b0, 0, (agent_vec_t'(1) << 5) | (agent_vec_t'(1) << 6)));
      expect_comp(7, COMP_FILL, 1, ST_S);
      waited = 0;
      while (!(dut.u_ports.handoff_grant_valid && dut.u_ports.handoff_index == tracker_t'(7)) && waited < 200) begin
        step();
        waited++;
      end
      check(writes_of(hid_t'(7), 1'b1) == 1, "hand-off granted before the completion write");
      evict(7, 5, 1'b0, ST_S);
      step();
      check(handoffs.size() == 0, "hand-off went out with an eviction left to write");
      wait_for(SEEN_HANDOFFS, 1, "hand-off after the rewrite");
      check(writes_of(hid_t'(7), 1'b1) == 2, "eviction in the hand-off cycle was not written again");
      done_ack(1);
      expect_finish(7, make_dir(1'b0, 0, (agent_vec_t'(1) << 6) | (agent_vec_t'(1) << 1)));
    endtask

    static task test_evict_waiting_handoff();
      $display("test: requester drop absorbed while the hand-off waits for the fill");
      clear_seen();
      fill_hold = 1'b1;
      allocate(8, HOP_FETCH_SHARED, 2, make_line(135), 1'b0);
      lookup(8, 1'b1, make_dir(1'b0, 0, agent_vec_t'(1) << 4));
      expect_comp(8, COMP_FILL, 2, ST_S);
      wait_for(SEEN_WRITES, 1, "early completion write");
      step(MEMORY_LATENCY + 4);
      evict(8, 4, 1'b0, ST_S);
      step(6);
      check(writes_of(hid_t'(8), 1'b1) == 2, "drop while waiting for the fill was not written");
      fill_hold = 1'b0;
      done_ack(2);
      expect_finish(8, make_dir(1'b0, 0, agent_vec_t'(1) << 2));
    endtask

    // A done-ack entry's release takes the port in the cycle in which a
    // tracker first asks for it, so the round robin holds the tracker's grant.
    // The tracker absorbs a drop in that cycle and goes back to write its
    // entry, and its line must stay held until the rewrite is in.
    static task test_evict_in_held_release();
      hid_t entry_name;
      dir_live_t expected_live;
      int unsigned waited;
      int unsigned rewrites;
      int unsigned rewrite_cycle;
      int unsigned tracker_releases;
      int unsigned release_cycle;
      $display("test: sharer drop absorbed while the release port holds the tracker's grant");

      // A tracker's release goes last, so the table wins the next tie
      clear_seen();
      allocate(10, HOP_IO_READ, 0, make_line(190), 1'b0);
      lookup(10, 1'b1, make_dir(1'b0, 0, agents('{2})));
      expect_comp(10, COMP_IO_READ, 0, ST_I);
      expect_finish(10, make_dir(1'b0, 0, agents('{2})), END_GIVE_BACK);

      // An atomic hands its line to a done-ack entry that holds no way
      clear_seen();
      allocate(8, HOP_ATOMIC, 5, make_line(191), 1'b0);
      lookup(8, 1'b0, '0);
      expect_comp(8, COMP_ATOMIC_OLD, 5, ST_I);
      wait_for(SEEN_HANDOFFS, 1, "hand-off of the atomic");
      sent_ack_name(8, entry_name);
      check(hid_is_done_ack(entry_name), "atomic-old did not name a done-ack entry");

      // An I/O read's give-back waits at the snoop filter port
      clear_seen();
      wr_ready = 1'b0;
      allocate(12, HOP_IO_READ, 0, make_line(192), 1'b0);
      lookup(12, 1'b1, make_dir(1'b0, 0, agents('{2, 3})));
      expect_comp(12, COMP_IO_READ, 0, ST_I);
      waited = 0;
      while (!wr_valid && waited < 200) begin
        step();
        waited++;
      end
      check(wr_valid && wr.hid == hid_t'(12) && !wr.write, "give-back of the I/O read not at the port");

      // The done-ack puts the entry's release on the port two cycles later,
      // together with the tracker's first request after its give-back
      answer(entry_name, RIN_DONE_ACK, 5, ST_I);
      wr_ready = 1'b1;
      step();
      check(dut.u_release.release_req_i[12] && dut.u_release.pick_table_release,
            "done-ack entry's release did not take the port from the tracker's first request");
      evict(12, 3, 1'b0, ST_S);

      waited = 0;
      while (!(hid_t'(12) inside {releases}) && waited < 200) begin
        step();
        waited++;
      end
      step(MEMORY_LATENCY + 4);
      rewrites = 0;
      rewrite_cycle = 0;
      foreach (writes[i]) begin
        if (writes[i].write.hid == hid_t'(12) && writes[i].write.write) begin
          rewrites++;
          rewrite_cycle = writes[i].cycle;
          expected_live = dir_decode(make_dir(1'b0, 0, agents('{2})));
          check(dir_decode(writes[i].write.dir) == expected_live, "rewritten entry still lists agent 3");
        end
      end
      tracker_releases = 0;
      release_cycle = 0;
      foreach (releases[i]) begin
        if (releases[i] == hid_t'(12)) begin
          if (tracker_releases == 0) release_cycle = release_cycles[i];
          tracker_releases++;
        end
      end
      check(rewrites == 1, $sformatf("%0d rewrites of the entry after the drop", rewrites));
      check(tracker_releases == 1, $sformatf("%0d releases of the tracker's line", tracker_releases));
      check(release_cycle > rewrite_cycle, "line released before the rewritten entry was written");
      check(entry_name inside {releases}, "done-ack entry did not release its line");
      check(trk_free[12], "tracker not free at the end");
      check(errors.size() == 0, "unexpected error event");
    endtask

    // Back-invalidation hooks
    static task victim_outcome(int unsigned tracker, bit refused);
      bi_go_valid = 1'b1;
      bi_go_tracker = tracker_t'(tracker);
      bi_go_refused = refused;
      step();
      bi_go_valid = 1'b0;
      bi_go_refused = 1'b0;
    endtask

    static task victim_done(int unsigned tracker);
      bi_done_valid = 1'b1;
      bi_done_tracker = tracker_t'(tracker);
      step();
      bi_done_valid = 1'b0;
    endtask

    static task test_victim_go();
      $display("test: miss that takes a victim slot waits for go, then its write for the victim read");
      clear_seen();
      bi_slot_free = 1'b1;
      allocate(9, HOP_FETCH_OWNED, 3, make_line(136), 1'b1);
      lookup(9, 1'b0, '0, 1'b0, 1'b1);
      bi_slot_free = 1'b0;
      step(MEMORY_LATENCY + 4);
      check(comps.size() == 0 && reads.size() == 0 && snoops.size() == 0 && writes.size() == 0,
            "held miss acted before go");
      victim_outcome(9, 1'b0);
      expect_comp(9, COMP_FILL, 3, ST_M);
      step(10);
      check(writes.size() == 0, "completion write before the victim read");
      victim_done(9);
      done_ack(3);
      expect_finish(9, make_dir(1'b1, 3, '0));
    endtask

    static task test_victim_refused();
      $display("test: refused victim claim gives the way back and parks");
      clear_seen();
      bi_slot_free = 1'b1;
      allocate(10, HOP_FETCH_SHARED, 4, make_line(137), 1'b0);
      lookup(10, 1'b0, '0, 1'b0, 1'b1);
      bi_slot_free = 1'b0;
      step(3);
      evict(10, 2, 1'b0, ST_S);
      victim_outcome(10, 1'b1);
      wait_for(SEEN_WRITES, 1, "way give-back");
      check(writes.size() != 0 && !writes[0].write.write && writes[0].write.hid == hid_t'(10),
            "refusal did not give the way back");
      check(comps.size() == 0 && reads.size() == 0, "refused miss acted");
      step(4);
      check(relooks.size() == 0, "looked up again before a wake");
      wake[line_bank(make_line(137))] = 1'b1;
      step();
      wake = '0;
      wait_for(SEEN_RELOOKS, 1, "relook");
      writes.delete();
      lookup(10, 1'b1, make_dir(1'b0, 0, agent_vec_t'(1) << 2));
      expect_comp(10, COMP_FILL, 4, ST_E);
      done_ack(4);
      expect_finish(10, make_dir(1'b1, 4, '0));
    endtask

    static task test_victim_recover();
      $display("test: held miss in a set with a retired way recovers only after go");
      clear_seen();
      bi_slot_free = 1'b1;
      allocate(11, HOP_FETCH_SHARED, 0, make_line(138), 1'b1);
      lk_rsp_valid = 1'b1;
      lk_rsp = '0;
      lk_rsp.hid = hid_t'(11);
      lk_rsp.need_victim = 1'b1;
      lk_rsp.recover = 1'b1;
      lk_rsp.way = way_t'(1);
      step();
      lk_rsp_valid = 1'b0;
      bi_slot_free = 1'b0;
      step(6);
      check(snoops.size() == 0, "recover broadcast before go");
      victim_outcome(11, 1'b0);
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "recover broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) answer(11, RIN_SNOOP_ACK, a, ST_I);
      expect_comp(11, COMP_FILL, 0, ST_E);
      victim_done(11);
      done_ack(0);
      expect_finish(11, make_dir(1'b1, 0, '0));
    endtask

    static task test_slot_ids_ignored();
      $display("test: answers naming slots pass by, a done-ack to an idle entry is an error");
      clear_seen();
      bi_job_valid = 1'b1;
      bi_job = '0;
      bi_job.hid = hid_t'(SLOT_HID_BASE + 2);
      bi_job.op = SNP_KILL;
      bi_job.targets = (agent_vec_t'(1) << 1) | (agent_vec_t'(1) << 3);
      bi_job.line = make_line(139);
      while (!bi_job_ready) step();
      step();
      bi_job_valid = 1'b0;
      wait_for(SEEN_SNOOPS, 2, "slot snoops");
      check(snoops.size() == 2 && snoops[0].flit.hid == hid_t'(SLOT_HID_BASE + 2) &&
                snoops[0].flit.dst == agent_t'(1) && snoops[1].flit.dst == agent_t'(3),
            "slot job did not reach the snoop link");
      answer(SLOT_HID_BASE + 2, RIN_SNOOP_ACK, 1, ST_S);
      send_snoop_data(SLOT_HID_BASE + 2, 3, ST_M);
      evict(SLOT_HID_BASE + 2, 5, 1'b1, ST_M);
      step(4);
      check(errors.size() == 0, "error for an answer to a slot");
      answer(DONE_ACK_HID_BASE + NUM_DONE_ACKS - 1, RIN_DONE_ACK, 2, ST_I);
      step(3);
      check(errors.size() == 1 && errors[0].class_ == ERR_PROTOCOL && errors[0].agent == agent_t'(2),
            "no protocol error for a done-ack to an idle entry");
      errors.delete();
      check(trk_free == '1 && releases.size() == 0, "slot answers touched a tracker");
    endtask

    // Answers of every kind naming home ids past the done-ack table, back to
    // back behind an answer to a free tracker. Each is logged once with its
    // agent and line zero.
    static task test_unused_hid_answers();
      rin_op_e ops[4] = '{RIN_SNOOP_ACK, RIN_FWD_DONE, RIN_DONE_ACK, RIN_STASH_ACCEPT};
      int unsigned hids[2] = '{NUM_HOME_IDS, (1 << HID_W) - 1};
      int unsigned per_agent[NUM_AGENTS];
      $display("test: answers naming unused home ids");
      clear_seen();
      errors.delete();
      answer(10, RIN_SNOOP_ACK, 3, ST_I);
      foreach (hids[h]) begin
        foreach (ops[o]) begin
          answer(hids[h], ops[o], 4 + o, ST_I);
        end
      end
      step(6);
      check(errors.size() == 9, $sformatf("%0d protocol errors for 8 answers to unused home ids and one to a free tracker",
                                          errors.size()));
      per_agent = '{default: 0};
      foreach (errors[i]) begin
        check(errors[i].class_ == ERR_PROTOCOL && errors[i].line == '0 && errors[i].set == '0,
              $sformatf("record %0d: class %0d agent %0d line %h", i, errors[i].class_,
                        errors[i].agent, errors[i].line));
        per_agent[errors[i].agent]++;
      end
      check(per_agent[3] == 1 && per_agent[4] == 2 && per_agent[5] == 2 && per_agent[6] == 2 &&
                per_agent[7] == 2, "records by agent differ from the answers sent");
      errors.delete();
      check(trk_free == '1 && releases.size() == 0, "answers to unused home ids touched a tracker");
    endtask

    // Answers of the other kinds naming a done-ack entry that holds a line,
    // then a done-ack to it once it is free. Each is logged once, with the
    // entry's line while the entry holds it and line zero once it is free,
    // and the entry shows its line to the ingress only while it holds it.
    static task test_done_ack_entry_answers();
      rin_op_e ops[3] = '{RIN_SNOOP_ACK, RIN_FWD_DONE, RIN_STASH_ACCEPT};
      line_addr_t line = make_line(260);
      hid_t name;
      int unsigned entry;
      $display("test: stray answers naming a done-ack entry");
      clear_seen();
      errors.delete();
      allocate(6, HOP_FETCH_SHARED, 3, line, 1'b1);
      lookup(6, 1'b0, '0);
      expect_comp(6, COMP_FILL, 3, ST_E);
      sent_ack_name(6, name);
      check(hid_is_done_ack(name), "the fill named no done-ack entry");
      entry = int'(name) - DONE_ACK_HID_BASE;
      check(done_ack_line[entry] == line, $sformatf("entry %0d shows line %h, expected %h", entry,
                                                    done_ack_line[entry], line));
      foreach (ops[o]) answer(name, ops[o], 4 + o, ST_I);
      step(4);
      check(errors.size() == 3, $sformatf("%0d protocol errors for 3 stray answers", errors.size()));
      foreach (errors[i]) begin
        check(errors[i].class_ == ERR_PROTOCOL && errors[i].agent == agent_t'(4 + i) &&
                  errors[i].line == line && errors[i].set == line_index(line),
              $sformatf("record %0d: class %0d agent %0d line %h set %h", i, errors[i].class_,
                        errors[i].agent, errors[i].line, errors[i].set));
      end
      errors.delete();
      done_ack(3);
      expect_finish(6, make_dir(1'b1, 3, '0));
      check(done_ack_line[entry] == '0, "the entry shows its line once it is free");
      answer(name, RIN_DONE_ACK, 3, ST_I);
      step(3);
      check(errors.size() == 1 && errors[0].agent == agent_t'(3) && errors[0].line == '0 &&
                errors[0].set == '0, "done-ack to a free entry not logged once with line zero");
      errors.delete();
    endtask

    // Done-acks from agents that owe none, to a done-ack entry before and
    // after its hand-off and to a tracker that named itself. Each is logged
    // once with the home id's line, and the line is held until the owing
    // agent's own done-ack.
    static task expect_stray_records(int unsigned agents[$], line_addr_t line, string what);
      step(4);
      check(errors.size() == agents.size(), $sformatf("%s: %0d protocol errors, expected %0d",
                                                      what, errors.size(), agents.size()));
      foreach (errors[i]) begin
        check(i < agents.size() && errors[i].class_ == ERR_PROTOCOL &&
                  errors[i].agent == agent_t'(agents[i]) &&
                  errors[i].line == line && errors[i].set == line_index(line),
              $sformatf("%s: record %0d class %0d agent %0d line %h", what, i, errors[i].class_,
                        errors[i].agent, errors[i].line));
      end
      errors.delete();
    endtask

    static task test_stray_done_acks();
      line_addr_t line = make_line(300);
      hid_t name;
      int unsigned fills;
      int unsigned plain;
      int unsigned stray;
      $display("test: done-acks from agents that owe none");
      clear_seen();
      errors.delete();
      allocate(6, HOP_FETCH_SHARED, 3, line, 1'b1);
      lookup(6, 1'b0, '0);
      expect_comp(6, COMP_FILL, 3, ST_E);
      sent_ack_name(6, name);
      check(hid_is_done_ack(name), "the fill named no done-ack entry");
      answer(name, RIN_DONE_ACK, 5, ST_I);
      wait_for(SEEN_HANDOFFS, 1, "hand-off");
      answer(name, RIN_DONE_ACK, 4, ST_I);
      step(20);
      check(writes_of(name, 1'b0) == 0 && releases.size() == 0,
            "done-ack entry let its line go on another agent's done-ack");
      expect_stray_records('{5, 4}, line, "done-ack entry");
      done_ack(3);
      expect_finish(6, make_dir(1'b1, 3, '0));

      // A full table, so the last fill names its tracker
      clear_seen();
      fills = NUM_DONE_ACKS;
      plain = fills;
      for (int t = 0; t < fills; t++) begin
        allocate(t, HOP_FETCH_SHARED, t % NUM_AGENTS, make_line(301 + t), 1'b0);
        lookup(t, 1'b0, '0);
      end
      wait_for(SEEN_COMPS, fills, "completions that take every entry");
      wait_sends();
      line = make_line(301 + fills);
      allocate(plain, HOP_FETCH_SHARED, 2, line, 1'b0);
      lookup(plain, 1'b0, '0);
      wait_for(SEEN_COMPS, fills + 1, "completion with the table full");
      wait_sends();
      check(comps.size() > fills && comps[fills].comp.ack_hid == hid_t'(plain),
            "completion with the table full did not name its tracker");
      stray = 6;
      answer(plain, RIN_DONE_ACK, stray, ST_I);
      step(20);
      check(writes_of(hid_t'(plain), 1'b1) == 0 && !(hid_t'(plain) inside {releases}),
            "self-named tracker let its line go on another agent's done-ack");
      expect_stray_records('{stray}, line, "self-named tracker");
      answer(plain, RIN_DONE_ACK, 2, ST_I);
      for (int t = 0; t < fills; t++) answer(comps[t].comp.ack_hid, RIN_DONE_ACK, comps[t].comp.dst, ST_I);
      wait_for(SEEN_RELEASES, fills + 1, "every release", 600);
      check(hid_t'(plain) inside {releases}, "self-named tracker did not release its line");
      step(MEMORY_LATENCY + 4);
      check(trk_free == '1, "trackers busy after the table drained");
      check(errors.size() == 0, "unexpected error event");
    endtask

    // Every tracker busy at once, with the outbound ports stalling at random
    static task test_all_trackers();
      int unsigned forwards;
      int unsigned fills;
      int unsigned owner;
      int unsigned requester;
      bit seen[NUM_TRACKERS];
      $display("test: every tracker at once under port backpressure");
      clear_seen();
      stall_ports = 1'b1;
      forwards = 0;
      fills = 0;
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        allocate(t, HOP_FETCH_SHARED, t % NUM_AGENTS, make_line(200 + t), t % 3 != 0);
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        requester = t % NUM_AGENTS;
        owner = (requester + 1) % NUM_AGENTS;
        if (t % 2 == 1) begin
          lookup(t, 1'b1, make_dir(1'b1, owner, '0));
          forwards++;
        end else begin
          lookup(t, 1'b0, '0);
          fills++;
        end
      end
      wait_for(SEEN_SNOOPS, forwards, "forward snoops", 2000);
      foreach (snoops[i]) begin
        owner = snoops[i].flit.dst;
        answer(snoops[i].flit.hid, RIN_FWD_DONE, owner, ST_S);
        answer(snoops[i].flit.ack_hid, RIN_DONE_ACK, snoops[i].flit.requester, ST_I);
      end
      wait_for(SEEN_COMPS, fills, "fills", 2000);
      wait_sends();
      foreach (comps[i]) begin
        check(comps[i].comp.state == ST_E && comps[i].comp.tracker % 2 == 0,
              "fill to the wrong tracker or in the wrong state");
        answer(comps[i].comp.ack_hid, RIN_DONE_ACK, comps[i].comp.dst, ST_I);
      end
      wait_for(SEEN_RELEASES, NUM_TRACKERS, "releases", 4000);
      foreach (releases[i]) begin
        if (hid_is_tracker(releases[i])) begin
          check(!seen[releases[i]], "line released twice");
          seen[releases[i]] = 1'b1;
        end
      end
      check(releases.size() == NUM_TRACKERS, "one release per transaction");
      stall_ports = 1'b0;
      step();
      relk_ready = 1'b1;
      rd_ready   = 1'b1;
      comp_ready = 1'b1;
      wr_ready   = 1'b1;
      mw_ready   = 1'b1;
      step(MEMORY_LATENCY + 10);
      check(trk_free == '1, "trackers still busy");
      check(errors.size() == 0, "unexpected error event");
    endtask

    // Count mode exists only in the large build
    static task test_count_upgrade();
      int unsigned holders[$];
      $display("test: upgrade in count mode from a counted sharer");
      clear_seen();
      holders = '{9, 11, 12, 20, 21, 30};
      allocate(11, HOP_UPGRADE, 9, make_line(109), 1'b1);
      lookup(11, 1'b1, make_count_dir(1'b0, 0, holders.size()));
      wait_for(SEEN_SNOOPS, NUM_AGENTS, "kill-all broadcast", 600);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        expect_snoop(a, SNP_KILL_ALL, a, 11);
      end
      step(MEMORY_LATENCY);
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (!(a inside {holders}) && a < 16) answer(11, RIN_SNOOP_ACK, a, ST_I);
      end
      for (int h = 1; h < holders.size(); h++) begin
        answer(11, RIN_SNOOP_ACK, holders[h], ST_S);
      end
      step(3);
      check(comps.size() == 0, "completion before the upgrader answered");
      answer(11, RIN_SNOOP_ACK, 9, ST_S);
      expect_comp(11, COMP_FILL, 9, ST_M);
      done_ack(9);
      step(3);
      check(writes.size() == 0, "entry written before every broadcast answer");
      for (int a = 16; a < NUM_AGENTS; a++) begin
        if (!(a inside {holders})) answer(11, RIN_SNOOP_ACK, a, ST_I);
      end
      expect_finish(11, make_dir(1'b1, 9, '0));
    endtask

    static task test_count_stale();
      $display("test: count larger than the real holders, completion after every answer");
      clear_seen();
      allocate(17, HOP_FETCH_OWNED, 0, make_line(123), 1'b1);
      lookup(17, 1'b1, make_count_dir(1'b0, 0, 3));
      wait_for(SEEN_SNOOPS, NUM_AGENTS - 1, "kill-all broadcast", 600);
      step(MEMORY_LATENCY);
      for (int a = 1; a < NUM_AGENTS; a++) begin
        answer(17, RIN_SNOOP_ACK, a, (a == 3 || a == 4) ? ST_S : ST_I);
      end
      expect_comp(17, COMP_FILL, 0, ST_M);
      done_ack(0);
      expect_finish(17, make_dir(1'b1, 0, '0));
    endtask

    static task test_count_drop_before_decision();
      $display("test: counted sharer drop absorbed before the lookup result");
      clear_seen();
      allocate(18, HOP_FETCH_SHARED, 9, make_line(124), 1'b1);
      evict(18, 2, 1'b0, ST_S);
      lookup(18, 1'b1, make_count_dir(1'b0, 0, 5));
      expect_comp(18, COMP_FILL, 9, ST_S);
      done_ack(9);
      expect_finish(18, make_count_dir(1'b0, 0, 5));
    endtask

    static task test_pointer_overflow();
      agent_vec_t sharers;
      sf_dir_t expected;
      $display("test: fifth sharer moves the entry to count mode");
      clear_seen();
      sharers = (agent_vec_t'(1) << 1) | (agent_vec_t'(1) << 2) | (agent_vec_t'(1) << 3) |
          (agent_vec_t'(1) << 4);
      allocate(12, HOP_FETCH_SHARED, 8, make_line(110), 1'b1);
      lookup(12, 1'b1, make_dir(1'b0, 0, sharers));
      expect_comp(12, COMP_FILL, 8, ST_S);
      done_ack(8);
      expected = make_count_dir(1'b0, 0, 5);
      expect_finish(12, expected);
    endtask

    // Partners may hold back a ready, a packet or a credit for as long as they
    // like, and such cycles do not count toward a tracker's bound. Each hold
    // here is longer than the bound, and the transaction then ends as usual.
    static task test_partner_holds();
      $display("test: partners hold ports, data, answers, credits and done-acks past the bound");

      // Read port, as with ARREADY low
      clear_seen();
      rd_ready = 1'b0;
      allocate(6, HOP_FETCH_SHARED, 1, make_line(140), 1'b0);
      lookup(6, 1'b0, '0);
      step(PARTNER_HOLD_CYCLES);
      check(reads.size() == 0, "read taken while the read port was held");
      rd_ready = 1'b1;
      expect_comp(6, COMP_FILL, 1, ST_E);
      done_ack(1);
      expect_finish(6, make_dir(1'b1, 1, '0));

      // Read data
      clear_seen();
      read_latency = PARTNER_HOLD_CYCLES;
      allocate(7, HOP_FETCH_SHARED, 2, make_line(141), 1'b1);
      lookup(7, 1'b0, '0);
      step(PARTNER_HOLD_CYCLES - 8);
      read_latency = MEMORY_LATENCY;
      check(rd_done_cycles.size() == 0, "read data before its latency");
      step(8);
      expect_comp(7, COMP_FILL, 2, ST_E);
      done_ack(2);
      expect_finish(7, make_dir(1'b1, 2, '0));

      // Snoop answer
      clear_seen();
      allocate(8, HOP_FETCH_OWNED, 0, make_line(142), 1'b1);
      lookup(8, 1'b1, make_dir(1'b0, 0, agent_vec_t'(1) << 2));
      wait_for(SEEN_SNOOPS, 1, "kill");
      expect_snoop(0, SNP_KILL, 2, 8);
      step(PARTNER_HOLD_CYCLES);
      check(comps.size() == 0, "fill before the kill was answered");
      answer(8, RIN_SNOOP_ACK, 2, ST_S);
      expect_comp(8, COMP_FILL, 0, ST_M);
      done_ack(0);
      expect_finish(8, make_dir(1'b1, 0, '0));

      // Snoop credits: the kills go on the credits in hand and are answered,
      // and the recall waits for a credit
      clear_seen();
      credit_hold = 1'b1;
      step(PARTNER_CREDITS + 2);
      allocate(9, HOP_FETCH_OWNED, 0, make_line(143), 1'b1);
      lookup(9, 1'b1, make_dir(
             1'b1,
             6,
             (agent_vec_t'(1) << 1) | (agent_vec_t'(1) << 2) |
                                         (agent_vec_t'(1) << 3) | (agent_vec_t'(1) << 4)
             ));
      wait_for(SEEN_SNOOPS, PARTNER_CREDITS, "kills");
      for (int a = 1; a <= 4; a++) begin
        expect_snoop(a - 1, SNP_KILL, a, 9);
        answer(9, RIN_SNOOP_ACK, a, ST_S);
      end
      step(PARTNER_HOLD_CYCLES);
      check(snoops.size() == PARTNER_CREDITS, "recall sent without a credit");
      credit_hold = 1'b0;
      wait_for(SEEN_SNOOPS, PARTNER_CREDITS + 1, "recall after credits returned");
      expect_snoop(PARTNER_CREDITS, SNP_RECALL, 6, 9);
      send_snoop_data(9, 6, ST_M);
      expect_comp(9, COMP_FILL, 0, ST_M);
      done_ack(0);
      expect_finish(9, make_dir(1'b1, 0, '0));

      // Completion port, as with no credits on the data link
      clear_seen();
      comp_ready = 1'b0;
      allocate(10, HOP_FETCH_SHARED, 4, make_line(144), 1'b1);
      lookup(10, 1'b0, '0);
      step(PARTNER_HOLD_CYCLES);
      comp_ready = 1'b1;
      expect_comp(10, COMP_FILL, 4, ST_E);
      done_ack(4);
      expect_finish(10, make_dir(1'b1, 4, '0));

      // Done-ack
      clear_seen();
      allocate(11, HOP_FETCH_SHARED, 5, make_line(145), 1'b1);
      lookup(11, 1'b0, '0);
      expect_comp(11, COMP_FILL, 5, ST_E);
      wait_sends();
      step(PARTNER_HOLD_CYCLES);
      check(releases.size() == 0, "line released before the done-ack");
      done_ack(5);
      expect_finish(11, make_dir(1'b1, 5, '0));

      // Memory write port, as with AWREADY low, then a late write response
      clear_seen();
      mw_ready = 1'b0;
      allocate(12, HOP_ATOMIC, 3, make_line(146), 1'b0);
      lookup(12, 1'b0, '0);
      expect_comp(12, COMP_ATOMIC_OLD, 3, ST_I);
      step(PARTNER_HOLD_CYCLES);
      check(mem_writes.size() == 0, "memory write taken while the port was held");
      write_latency = PARTNER_HOLD_CYCLES;
      mw_ready = 1'b1;
      expect_mem_write(12, make_line(146), MODIFY_ATOMIC, 1'b1);
      write_latency = 4;
      step(PARTNER_HOLD_CYCLES);
      wait_for(SEEN_HANDOFFS, 1, "hand-off");
      done_ack(3);
      expect_finish(12, '0, END_NO_WAY);
      expect_line_moves_after_write();
    endtask

    static task run_all();
      test_shared_alone();
      test_shared_forward();
      test_shared_forward_clean();
      test_read_latency();
      test_owned_recall();
      test_upgrade_in_place();
      test_upgrade_from_owner();
      test_forward_flush_race();
      test_absorb_before_decision();
      test_requester_drop_before_write();
      test_drop_at_release();
      test_park_and_relook();
      test_unowed_answer();
      test_error_causes_meet();
      test_error_tracker_taken_again();
      test_owned_forward();
      test_recall_clean_owner();
      test_upgrade_not_listed();
      test_credit_stall();
      test_recover();
      test_forwarder_drops();
      test_forwarder_drops_same_cycle();
      test_read_port_stall();
      test_read_port_order();
      test_job_port_order();
      test_wake_before_park();
      test_ack_after_handoff();
      test_early_ack_forward();
      test_early_ack_slow_write();
      test_table_full();
      test_fill_done_wait();
      test_evict_in_handoff_cycle();
      test_evict_waiting_handoff();
      test_evict_in_held_release();
      test_victim_go();
      test_victim_refused();
      test_victim_recover();
      test_slot_ids_ignored();
      test_unused_hid_answers();
      test_done_ack_entry_answers();
      test_stray_done_acks();
      test_all_trackers();
      test_atomic_other_owner();
      test_atomic_owner_requester();
      test_atomic_sharers();
      test_atomic_uncached();
      test_io_read_owner();
      test_io_read_memory();
      test_io_read_owner_dropped();
      test_io_read_holds_line();
      test_io_write_partial_owner();
      test_io_write_full_owner();
      test_io_write_no_owner();
      test_recover_atomic();
      test_recover_io_read();
      test_recover_io_write();
      test_io_errors();
      test_stash_accept_uncached();
      test_stash_decline_with_kill();
      test_stash_dropped();
      test_stash_after_target_answer();
      test_stash_partial_memory();
      test_stash_partial_owner();
      test_stash_early_answer();
      test_stash_recover();
      test_stash_errors();
      test_stash_self_named();
      test_stash_target_evicts();
      test_stash_end_order();
      test_partner_holds();
      if (SF_POINTER_MODE) begin
        test_stash_count();
        test_atomic_count();
        test_io_write_count();
        test_count_upgrade();
        test_pointer_overflow();
        test_count_owned_evict();
        test_count_stale();
        test_count_drop_before_decision();
      end
    endtask

  endclass

  initial begin
    cycle = 0;
    failures = 0;
    rst_n = 1'b0;
    link_up = 1'b0;
    relk_ready = 1'b1;
    wr_ready = 1'b1;
    rd_ready = 1'b1;
    mw_ready = 1'b1;
    comp_ready = 1'b1;
    credit_hold = 1'b0;
    stall_ports = 1'b0;
    fill_hold = 1'b0;
    bi_slot_free = 1'b0;
    EngineTests::idle_inputs();
    EngineTests::step(4);
    rst_n = 1'b1;
    EngineTests::step(3);
    link_up = 1'b1;
    EngineTests::step(PARTNER_CREDITS + 2);

    EngineTests::run_all();

    EngineTests::step(10);
    EngineTests::check(trk_free == '1, "trackers busy at the end");
    if (failures != 0) begin
      $fatal(1, "%0d checks failed", failures);
    end
    $display("%0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
