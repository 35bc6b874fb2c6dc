// Back-invalidation engine testbench with models of its neighbours and the agents
module tb_bi;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned IDLE_LIMIT = 4000;
  localparam int unsigned ERROR_DEADLINE = 4;
  localparam int unsigned ERROR_BURST_CYCLES = 24;
  localparam int unsigned MAX_SHARER_POINTERS = SF_POINTER_MODE ? MAX_POINTERS : NUM_AGENTS;

  // Error sources of the engine
  localparam int unsigned ERR_ANSWER = 0;
  localparam int unsigned ERR_DATA = 1;

  typedef enum int {
    FORM_EMPTIED       = 0,
    FORM_OWNER         = 1,
    FORM_SHARERS       = 2,
    FORM_OWNER_SHARERS = 3,
    FORM_COUNT         = 4,
    FORM_SHARED_ALL    = 5
  } form_e;

  localparam int unsigned NUM_FORMS = 6;

  typedef enum int {
    INJECT_ACK_FREE_SLOT = 0,
    INJECT_FORWARD_DONE  = 1,
    INJECT_DONE_ACK      = 2,
    INJECT_ACK_NOT_OWED  = 3
  } inject_e;

  // One victim from its lookup result to the end of its slot
  class victim_c;
    int id;
    int slot;
    tracker_t tracker;
    line_addr_t line;
    way_t way;
    form_e form;
    state_e st[NUM_AGENTS];
    dir_live_t live;

    bit refuse;
    int pre_absorbs;
    int post_absorbs;
    int vic_latency;
    int snoop_delay;
    int drop_agent;

    // Kill and kill-all targets that send snoop-data M before their snoop-ack
    agent_vec_t stray_data;

    // Snoops a directed case expects, written out by the case itself
    bit directed;
    agent_vec_t want_recall;
    snp_op_e want_op;
    agent_vec_t want_other;

    bit claimed;
    bit granted;
    int granted_cycle;
    bit vic_sent;
    int vic_due;
    bit vic_answered;
    int vic_answer_cycle;
    bit found;
    dir_kind_e read_kind;
    bit plan_ready;
    agent_vec_t gone;
    bit has_entry;
    wb_t entry;
    bit dirty;
    bit recall_expected;
    agent_vec_t recall_targets;
    bit recall_seen;
    bit other_expected;
    snp_op_e other_op;
    agent_vec_t other_targets;
    bit other_seen;
    agent_vec_t arrived;
    agent_vec_t answered;
    int events_pending;
    bit done_seen;

    function new();
      live = '0;
      gone = '0;
      entry = '0;
      recall_targets = '0;
      other_targets = '0;
      other_op = SNP_KILL;
      arrived = '0;
      answered = '0;
      read_kind = DIR_INVALID;
      drop_agent = -1;
      directed = 1'b0;
      want_recall = '0;
      want_op = SNP_KILL;
      want_other = '0;
      stray_data = '0;
    endfunction
  endclass

  typedef struct {
    int vid;
    agent_t agent;
    snp_op_e op;
    int due;
  } arrival_t;

  // A stray answer is snoop-data that the agent sends besides its snoop-ack
  typedef struct {
    int vid;
    agent_t agent;
    bit data;
    bit stray;
    state_e state;
    int due;
  } answer_t;

  // An answer to a free slot is logged with line zero
  typedef struct {
    int deadline;
    agent_t agent;
    line_addr_t line;
    way_t way;
    bit free_slot;
  } error_expect_t;

  // Knobs, in percent unless named otherwise
  typedef struct {
    int p_new;
    int p_claim_ready;
    int p_refuse;
    int p_vic_ready;
    int vic_latency_max;
    int p_wb_ready;
    int p_job_ready;
    int p_absorb;
    int p_pre_evict;
    int p_noise;
    int p_inject;
    int p_stray_data;
    int snoop_delay_max;
    int answer_delay_max;
    bit form_allowed[NUM_FORMS];
  } knobs_t;

  // Clock, reset, watchdog
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // DUT
  slice_t slice_id;
  logic lk_rsp_valid;
  sf_lookup_rsp_t lk_rsp;
  logic slot_free;
  logic go_valid;
  tracker_t go_tracker;
  logic go_refused;
  logic done_valid;
  tracker_t done_tracker;
  logic claim_valid;
  logic claim_ready;
  hid_t claim_hid;
  line_addr_t claim_line;
  logic claim_done_valid;
  logic claim_done_busy;
  hid_t claim_done_hid;
  logic slot_release_valid;
  hid_t slot_release_hid;
  logic vic_valid;
  logic vic_ready;
  sf_victim_t vic;
  logic vic_rsp_valid;
  sf_victim_rsp_t vic_rsp;
  logic slot_end;
  logic wb_rsv_valid;
  logic wb_rsv_ready;
  line_addr_t wb_rsv_line;
  wb_t wb_rsv_entry;
  logic wb_cancel_valid;
  wb_t wb_cancel_entry;
  wb_t [NUM_BI_SLOTS-1:0] slot_wb_entry;
  agent_vec_t [NUM_BI_SLOTS-1:0] slot_data_owed;
  line_addr_t [NUM_BI_SLOTS-1:0] slot_line;
  logic snp_job_valid;
  logic snp_job_ready;
  snp_job_t snp_job;
  logic rsp_in_valid;
  rsp_in_flit_t rsp_in;
  logic snoop_data_valid;
  snoop_data_t snoop_data;
  line_addr_t snoop_data_line;
  logic absorb_valid;
  absorb_t absorb;
  logic [BI_ERR_SOURCES-1:0] err_valid;
  err_event_t [BI_ERR_SOURCES-1:0] err;

  sph_bi_engine u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .slice_id_i          (slice_id),
      .lk_rsp_valid_i      (lk_rsp_valid),
      .lk_rsp_i            (lk_rsp),
      .slot_free_o         (slot_free),
      .go_valid_o          (go_valid),
      .go_tracker_o        (go_tracker),
      .go_refused_o        (go_refused),
      .done_valid_o        (done_valid),
      .done_tracker_o      (done_tracker),
      .claim_valid_o       (claim_valid),
      .claim_ready_i       (claim_ready),
      .claim_hid_o         (claim_hid),
      .claim_line_o        (claim_line),
      .claim_done_valid_i  (claim_done_valid),
      .claim_done_busy_i   (claim_done_busy),
      .claim_done_hid_i    (claim_done_hid),
      .slot_release_valid_o(slot_release_valid),
      .slot_release_hid_o  (slot_release_hid),
      .vic_valid_o         (vic_valid),
      .vic_ready_i         (vic_ready),
      .vic_o               (vic),
      .vic_rsp_valid_i     (vic_rsp_valid),
      .vic_rsp_i           (vic_rsp),
      .slot_end_o          (slot_end),
      .wb_rsv_valid_o      (wb_rsv_valid),
      .wb_rsv_ready_i      (wb_rsv_ready),
      .wb_rsv_line_o       (wb_rsv_line),
      .wb_rsv_entry_i      (wb_rsv_entry),
      .wb_cancel_valid_o   (wb_cancel_valid),
      .wb_cancel_entry_o   (wb_cancel_entry),
      .slot_wb_entry_o     (slot_wb_entry),
      .slot_data_owed_o    (slot_data_owed),
      .slot_line_o         (slot_line),
      .snp_job_valid_o     (snp_job_valid),
      .snp_job_ready_i     (snp_job_ready),
      .snp_job_o           (snp_job),
      .rsp_in_valid_i      (rsp_in_valid),
      .rsp_in_i            (rsp_in),
      .snoop_data_valid_i  (snoop_data_valid),
      .snoop_data_i        (snoop_data),
      .snoop_data_line_i   (snoop_data_line),
      .absorb_valid_i      (absorb_valid),
      .absorb_i            (absorb),
      .err_valid_o         (err_valid),
      .err_o               (err)
  );

  // Model state
  knobs_t knobs;
  victim_c victims[int];
  victim_c waiting[$];
  int slot_victim[NUM_BI_SLOTS];
  arrival_t arrivals[$];
  answer_t answers[$];
  error_expect_t errors_expected[BI_ERR_SOURCES][$];
  int error_burst_step;
  bit wb_busy[WB_ENTRIES];
  int wb_free_due[WB_ENTRIES];
  int next_id;
  int claim_done_vid;
  int claim_taken_vid;
  int go_vid;
  bit go_refused_expected;
  int done_vid;
  int claim_refused_run;
  int inject_quiet_until;
  bit held_claim;
  hid_t held_claim_hid;
  line_addr_t held_claim_line;
  bit held_vic;
  sf_victim_t held_vic_payload;
  bit held_wb;
  line_addr_t held_wb_line;
  bit held_job;
  snp_job_t held_job_payload;
  bit in_reset;
  bit running;
  int unsigned errors;
  int unsigned seed;

  // Cover counts
  int unsigned n_form_read[NUM_FORMS];
  int unsigned n_not_found;
  int unsigned n_refused;
  int unsigned n_ended;
  int unsigned n_pre_absorbs;
  int unsigned n_post_absorbs;
  int unsigned n_owing_absorbs;
  int unsigned n_dirty;
  int unsigned n_clean_owner_data;
  int unsigned n_cancels;
  int unsigned n_all_busy;
  int unsigned n_injected;
  int unsigned n_errors_seen;
  int unsigned n_kill_all;
  int unsigned n_recover;
  int unsigned n_four_active;
  int unsigned n_reset_first_cycle;
  int unsigned n_owed_wrong_op;
  int unsigned n_paired_errors;
  int unsigned n_free_slot_errors, n_data_owed_seen;
  int unsigned n_error_pairs_seen, n_burst_records;
  int unsigned n_directed;
  int unsigned n_stray_data, n_stray_kill_all, n_stray_directed;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic hid_t slot_hid(int slot);
    return hid_t'(NUM_TRACKERS + slot);
  endfunction

  function automatic int hid_slot(hid_t hid);
    if (int'(hid) < NUM_TRACKERS || int'(hid) >= NUM_TRACKERS + NUM_BI_SLOTS) return -1;
    return int'(hid) - NUM_TRACKERS;
  endfunction

  function automatic victim_c slot_owner(hid_t hid);
    int slot;
    slot = hid_slot(hid);
    if (slot < 0 || slot_victim[slot] < 0) return null;
    return victims[slot_victim[slot]];
  endfunction

  function automatic int lowest_free_slot();
    for (int s = 0; s < NUM_BI_SLOTS; s++) begin
      if (slot_victim[s] < 0) return s;
    end
    return -1;
  endfunction

  function automatic agent_vec_t one_agent(agent_t agent);
    agent_vec_t vec;
    vec = '0;
    vec[agent] = 1'b1;
    return vec;
  endfunction

  function automatic bit holds(state_e state);
    return state != ST_I;
  endfunction

  function automatic bit dirty_state(state_e state);
    return state == ST_M || state == ST_O;
  endfunction

  // Only recall and recover are answered with data
  function automatic agent_vec_t data_targets(victim_c v);
    return v.recall_targets | ((v.other_op == SNP_RECOVER) ? v.other_targets : '0);
  endfunction

  // Distinct random agents
  function automatic void pick_agents(int count, agent_vec_t exclude, ref agent_t picked[$]);
    agent_t candidates[$];
    picked.delete();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (!exclude[a]) candidates.push_back(agent_t'(a));
    end
    candidates.shuffle();
    for (int i = 0; i < count && i < candidates.size(); i++) picked.push_back(candidates[i]);
  endfunction

  // Agent states and the directory entry that lists them
  function automatic void build_form(victim_c v);
    agent_t owner;
    agent_t picked[$];
    int count;
    state_e owner_states[$];
    foreach (v.st[a]) v.st[a] = ST_I;
    v.live = '0;
    owner  = agent_t'($urandom_range(NUM_AGENTS - 1));
    unique case (v.form)
      FORM_EMPTIED, FORM_SHARERS: begin
        count = (v.form == FORM_EMPTIED) ? $urandom_range(1, 2) :
            $urandom_range(1, MAX_SHARER_POINTERS);
        pick_agents(count, '0, picked);
        v.live.kind = DIR_EXACT;
        foreach (picked[i]) begin
          v.st[picked[i]] = ST_S;
          v.live.sharers[picked[i]] = 1'b1;
        end
      end
      FORM_OWNER: begin
        owner_states = '{ST_M, ST_O, ST_E};
        v.st[owner] = owner_states[$urandom_range(2)];
        v.live.kind = DIR_EXACT;
        v.live.owner_valid = 1'b1;
        v.live.owner = owner;
      end
      FORM_OWNER_SHARERS: begin
        count = $urandom_range(1, SF_POINTER_MODE ? MAX_POINTERS : NUM_AGENTS - 1);
        pick_agents(count, one_agent(owner), picked);
        v.st[owner] = ST_O;
        v.live.kind = DIR_EXACT;
        v.live.owner_valid = 1'b1;
        v.live.owner = owner;
        foreach (picked[i]) begin
          v.st[picked[i]] = ST_S;
          v.live.sharers[picked[i]] = 1'b1;
        end
      end
      FORM_COUNT: begin
        count = $urandom_range(MAX_POINTERS + 1, NUM_AGENTS - 1);
        v.live.kind = DIR_COUNT;
        if (chance(50)) begin
          v.st[owner] = ST_O;
          v.live.owner_valid = 1'b1;
          v.live.owner = owner;
          pick_agents(count, one_agent(owner), picked);
        end else begin
          pick_agents(count, '0, picked);
        end
        foreach (picked[i]) v.st[picked[i]] = ST_S;
        v.live.count = agent_cnt_t'(picked.size());
      end
      FORM_SHARED_ALL: begin
        v.live.kind  = DIR_SHARED_ALL;
        owner_states = '{ST_M, ST_O, ST_E};
        if (chance(60)) begin
          v.st[owner] = owner_states[$urandom_range(2)];
          if (v.st[owner] == ST_O) begin
            pick_agents($urandom_range(0, 3), one_agent(owner), picked);
            foreach (picked[i]) v.st[picked[i]] = ST_S;
          end
        end else begin
          pick_agents($urandom_range(0, 4), '0, picked);
          foreach (picked[i]) v.st[picked[i]] = ST_S;
        end
      end
      default: ;
    endcase
  endfunction

  // A copy dropped before the claim reaches the entry as a read-modify-write
  function automatic void evict_from_entry(victim_c v, agent_t agent);
    v.st[agent] = ST_I;
    if (v.live.owner_valid && v.live.owner == agent) begin
      v.live.owner_valid = 1'b0;
    end else if (v.live.kind == DIR_EXACT) begin
      v.live.sharers[agent] = 1'b0;
    end else if (v.live.kind == DIR_COUNT && v.live.count != 0) begin
      v.live.count = v.live.count - 1'b1;
    end
  endfunction

  // Kind of the stored entry after the evictions so far
  function automatic dir_kind_e entry_kind(dir_live_t live);
    if (live.kind == DIR_EXACT && !live.owner_valid && live.sharers == '0) return DIR_INVALID;
    if (live.kind == DIR_COUNT && live.count == 0) begin
      return live.owner_valid ? DIR_EXACT : DIR_INVALID;
    end
    return live.kind;
  endfunction

  function automatic victim_c make_victim(form_e form);
    victim_c v;
    v = new();
    v.id = next_id++;
    v.form = form;
    v.slot = -1;
    v.refuse = chance(knobs.p_refuse);
    v.pre_absorbs = 0;
    v.post_absorbs = 0;
    v.vic_latency = $urandom_range(1, knobs.vic_latency_max);
    v.snoop_delay = knobs.snoop_delay_max;
    build_form(v);
    return v;
  endfunction

  function automatic bit tracker_owed_go(tracker_t tracker);
    foreach (victims[id]) begin
      if (victims[id].tracker == tracker && !victims[id].granted) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_in_use(line_addr_t line);
    foreach (victims[id]) begin
      if (victims[id].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_holder(victim_c v, bit targets_only);
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (holds(
              v.st[a]
          ) && !v.arrived[a] && (!targets_only || v.recall_targets[a] || v.other_targets[a])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic form_e random_form();
    form_e allowed[$];
    for (int f = 0; f < NUM_FORMS; f++) begin
      if (knobs.form_allowed[f]) allowed.push_back(form_e'(f));
    end
    return allowed[$urandom_range(allowed.size()-1)];
  endfunction

  task automatic quiet_inputs();
    lk_rsp_valid = 1'b0;
    lk_rsp = '0;
    claim_ready = 1'b0;
    claim_done_valid = 1'b0;
    claim_done_busy = 1'b0;
    claim_done_hid = '0;
    vic_ready = 1'b0;
    vic_rsp_valid = 1'b0;
    vic_rsp = '0;
    wb_rsv_ready = 1'b0;
    wb_rsv_entry = '0;
    snp_job_ready = 1'b0;
    rsp_in_valid = 1'b0;
    rsp_in = '0;
    snoop_data_valid = 1'b0;
    snoop_data = '0;
    snoop_data_line = '0;
    absorb_valid = 1'b0;
    absorb = '0;
  endtask

  function automatic void clear_model();
    victims.delete();
    waiting.delete();
    arrivals.delete();
    answers.delete();
    foreach (errors_expected[source]) errors_expected[source].delete();
    foreach (slot_victim[s]) slot_victim[s] = -1;
    foreach (wb_busy[e]) begin
      wb_busy[e] = 1'b0;
      wb_free_due[e] = 0;
    end
    claim_done_vid = -1;
    claim_taken_vid = -1;
    go_vid = -1;
    done_vid = -1;
    claim_refused_run = 0;
    inject_quiet_until = 0;
    held_claim = 1'b0;
    held_vic = 1'b0;
    held_wb = 1'b0;
    held_job = 1'b0;
    error_burst_step = -1;
  endfunction

  function automatic bit errors_outstanding();
    foreach (errors_expected[source]) begin
      if (errors_expected[source].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A response's record carries the line and way of the slot it names
  function automatic void expect_answer_error(agent_t agent, int slot);
    victim_c v;
    v = (slot_victim[slot] < 0) ? null : victims[slot_victim[slot]];
    errors_expected[ERR_ANSWER].push_back('{deadline: cycle + ERROR_DEADLINE, agent: agent,
                                            line: (v == null) ? '0 : v.line,
                                            way: (v == null) ? '0 : v.way, free_slot: v == null});
  endfunction

  // Snoop data's record carries the line that came with the packet
  function automatic void expect_data_error(agent_t agent, line_addr_t line, bit free_slot);
    errors_expected[ERR_DATA].push_back('{deadline: cycle + ERROR_DEADLINE, agent: agent,
                                          line: line, way: '0, free_slot: free_slot});
  endfunction

  // Each source's records in order, each one by its deadline
  function automatic void check_errors(int source);
    error_expect_t want;
    err_event_t got;
    got = err[source];
    if (err_valid[source] === 1'b1) begin
      n_errors_seen++;
      if (errors_expected[source].size() == 0) begin
        fail($sformatf("unexpected error on source %0d, class %0d agent %0d", source, got.class_,
                       got.agent));
      end else begin
        want = errors_expected[source].pop_front();
        if (got.class_ !== ERR_PROTOCOL || got.agent !== want.agent || got.line !== want.line ||
            got.set !== line_index(want.line) || got.way !== want.way) begin
          fail($sformatf(
               "source %0d error class %0d agent %0d line %h set %h way %0d, expected agent %0d line %h way %0d",
               source,
               got.class_,
               got.agent,
               got.line,
               got.set,
               got.way,
               want.agent,
               want.line,
               want.way
               ));
        end
        if (want.free_slot) n_free_slot_errors++;
      end
    end else if (err_valid[source] !== 1'b0) begin
      fail($sformatf("error flag of source %0d unknown", source));
    end
    if (errors_expected[source].size() != 0 && errors_expected[source][0].deadline < cycle) begin
      fail($sformatf("an unexpected answer from agent %0d was not reported on source %0d",
                     errors_expected[source][0].agent, source));
      void'(errors_expected[source].pop_front());
    end
  endfunction

  // Registered outputs of this cycle
  task automatic observe();
    victim_c v;
    int slot;
    bit end_expected;
    bit any_free;

    if (go_vid >= 0) begin
      v = victims[go_vid];
      if (go_valid !== 1'b1 || go_tracker !== v.tracker || go_refused !== go_refused_expected) begin
        fail($sformatf(
             "go %b tracker %0d refused %b, expected tracker %0d refused %b",
             go_valid,
             go_tracker,
             go_refused,
             v.tracker,
             go_refused_expected
             ));
      end
      if (go_refused_expected) begin
        slot_victim[v.slot] = -1;
        victims.delete(v.id);
        n_refused++;
      end
      go_vid = -1;
    end else if (go_valid !== 1'b0) begin
      fail("go without a claim outcome");
    end

    if (done_vid >= 0) begin
      v = victims[done_vid];
      if (done_valid !== 1'b1 || done_tracker !== v.tracker) begin
        fail($sformatf(
             "done %b tracker %0d, expected tracker %0d", done_valid, done_tracker, v.tracker));
      end
      v.done_seen = 1'b1;
      done_vid = -1;
    end else if (done_valid !== 1'b0) begin
      fail("done without a victim read answer");
    end

    if (slot_release_valid === 1'b1) begin
      v = slot_owner(slot_release_hid);
      if (v == null) begin
        fail($sformatf("release of home id %0d, which holds no slot", slot_release_hid));
      end else begin
        if (!v.granted || !v.done_seen || !v.plan_ready) begin
          fail($sformatf("slot %0d released before its victim read", v.slot));
        end
        if (v.recall_seen != v.recall_expected || v.other_seen != v.other_expected) begin
          fail($sformatf("slot %0d released with snoops missing", v.slot));
        end
        if (v.events_pending != 0 || v.answered != (v.recall_targets | v.other_targets)) begin
          fail($sformatf(
               "slot %0d released with %0d answers outstanding (answered %h of %h)",
               v.slot,
               v.events_pending,
               v.answered,
               v.recall_targets | v.other_targets
               ));
        end
        if (!v.has_entry) fail($sformatf("slot %0d released without an entry", v.slot));
        if (wb_cancel_valid !== !v.dirty ||
            (wb_cancel_valid === 1'b1 && wb_cancel_entry !== v.entry)) begin
          fail($sformatf(
               "slot %0d cancel %b entry %0d, dirty %b entry %0d",
               v.slot,
               wb_cancel_valid,
               wb_cancel_entry,
               v.dirty,
               v.entry
               ));
        end
        if (v.has_entry) begin
          if (v.dirty) begin
            wb_free_due[v.entry] = cycle + $urandom_range(2, 30);
          end else begin
            wb_busy[v.entry] = 1'b0;
            n_cancels++;
          end
        end
        slot_victim[v.slot] = -1;
        victims.delete(v.id);
        n_ended++;
      end
    end else if (wb_cancel_valid !== 1'b0) begin
      fail("cancel without a slot end");
    end

    end_expected = (slot_release_valid === 1'b1) || (go_valid === 1'b1 && go_refused === 1'b1);
    if (slot_end !== end_expected) begin
      fail($sformatf("slot end %b, expected %b", slot_end, end_expected));
    end

    foreach (errors_expected[source]) check_errors(source);
    if (err_valid == '1) n_error_pairs_seen++;

    // The ingress's view of each slot: no line and no data taken while free,
    // and data only from the slot's recall and recover targets once it holds
    // its entry
    for (int s = 0; s < NUM_BI_SLOTS; s++) begin
      if (slot_victim[s] < 0) begin
        if (slot_line[s] !== '0 || slot_data_owed[s] !== '0) begin
          fail($sformatf("free slot %0d shows line %h and data from %h", s, slot_line[s],
                         slot_data_owed[s]));
        end
      end else begin
        v = victims[slot_victim[s]];
        if (slot_line[s] !== v.line) begin
          fail($sformatf("slot %0d shows line %h, expected %h", s, slot_line[s], v.line));
        end
        if (v.plan_ready && (slot_data_owed[s] & ~data_targets(v)) != '0) begin
          fail($sformatf("slot %0d takes data from %h, recall and recover targets %h", s,
                         slot_data_owed[s], data_targets(v)));
        end
        if (slot_data_owed[s] != '0) n_data_owed_seen++;
      end
    end

    any_free = (lowest_free_slot() >= 0);
    if (slot_free !== any_free) fail($sformatf("slot free %b, expected %b", slot_free, any_free));
    if (lowest_free_slot() < 0) n_four_active++;

    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (wb_free_due[e] != 0 && wb_free_due[e] <= cycle) begin
        wb_busy[e] = 1'b0;
        wb_free_due[e] = 0;
      end
    end
  endtask

  // The hazard unit answers last cycle's claim
  task automatic drive_claim_done();
    victim_c v;
    claim_done_valid = 1'b0;
    if (claim_done_vid < 0) return;
    v = victims[claim_done_vid];
    claim_done_valid = 1'b1;
    claim_done_hid = slot_hid(v.slot);
    claim_done_busy = v.refuse;
    go_vid = v.id;
    go_refused_expected = v.refuse;
    if (!v.refuse) begin
      v.granted = 1'b1;
      v.granted_cycle = cycle;
    end
    claim_done_vid = -1;
  endtask

  task automatic handshakes();
    victim_c v;
    int free_entries[$];
    int slot;

    // A refused request must wait with the same payload
    if (held_claim && (claim_valid !== 1'b1 || claim_hid !== held_claim_hid ||
                       claim_line !== held_claim_line)) begin
      fail("claim changed while it waited");
    end
    if (held_vic && (vic_valid !== 1'b1 || vic !== held_vic_payload)) begin
      fail("victim read changed while it waited");
    end
    if (held_wb && (wb_rsv_valid !== 1'b1 || wb_rsv_line !== held_wb_line)) begin
      fail("entry reservation changed while it waited");
    end
    if (held_job && (snp_job_valid !== 1'b1 || snp_job !== held_job_payload)) begin
      fail("snoop job changed while it waited");
    end

    // Claims, refused at most CLAIM_PRIORITY_CYCLES times in a row
    claim_ready = chance(knobs.p_claim_ready) || claim_refused_run >= CLAIM_PRIORITY_CYCLES;
    if (claim_valid === 1'b1) begin
      v = slot_owner(claim_hid);
      if (v == null || v.claimed) begin
        fail($sformatf("claim from home id %0d, which owes no claim", claim_hid));
      end else if (claim_line !== v.line) begin
        fail($sformatf("claim line %h, expected %h", claim_line, v.line));
      end else if (claim_ready) begin
        v.claimed = 1'b1;
        claim_done_vid = v.id;
      end
      claim_refused_run = claim_ready ? 0 : claim_refused_run + 1;
    end else begin
      claim_refused_run = 0;
    end

    // Victim reads
    vic_ready = chance(knobs.p_vic_ready);
    if (vic_valid === 1'b1) begin
      v = slot_owner(vic.hid);
      if (v == null || !v.granted || v.vic_sent) begin
        fail($sformatf("victim read from home id %0d out of turn", vic.hid));
      end else if (vic.line !== v.line || vic.way !== v.way) begin
        fail($sformatf(
             "victim read line %h way %0d, expected %h way %0d", vic.line, vic.way, v.line, v.way));
      end else if (vic_ready) begin
        v.vic_sent = 1'b1;
        v.vic_due  = cycle + v.vic_latency;
      end
    end

    // Write-back entries
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (!wb_busy[e]) free_entries.push_back(e);
    end
    wb_rsv_ready = (free_entries.size() != 0) && chance(knobs.p_wb_ready);
    wb_rsv_entry = '0;
    if (free_entries.size() != 0) begin
      wb_rsv_entry = wb_t'(free_entries[$urandom_range(free_entries.size()-1)]);
    end
    if (wb_rsv_valid === 1'b1) begin
      v = null;
      foreach (slot_victim[s]) begin
        if (slot_victim[s] >= 0 && victims[slot_victim[s]].line == wb_rsv_line) begin
          v = victims[slot_victim[s]];
        end
      end
      if (v == null || !v.granted || v.has_entry) begin
        fail($sformatf("entry reservation for line %h out of turn", wb_rsv_line));
      end else if (wb_rsv_ready) begin
        v.has_entry = 1'b1;
        v.entry = wb_rsv_entry;
        wb_busy[wb_rsv_entry] = 1'b1;
      end
    end

    // Snoop jobs
    snp_job_ready = chance(knobs.p_job_ready);
    if (snp_job_valid === 1'b1) begin
      v = slot_owner(snp_job.hid);
      if (v == null || !v.plan_ready) begin
        fail($sformatf("snoop job from home id %0d before its victim read", snp_job.hid));
      end else begin
        if (!v.has_entry) fail($sformatf("slot %0d snoops before it holds an entry", v.slot));
        if (snp_job.line !== v.line) fail($sformatf("snoop job line %h", snp_job.line));
        if (snp_job.targets == '0) fail("snoop job without targets");
        if (snp_job.op == SNP_RECALL && v.recall_expected && !v.recall_seen &&
            snp_job.targets == v.recall_targets) begin
          if (snp_job_ready) v.recall_seen = 1'b1;
        end else if (snp_job.op == v.other_op && v.other_expected && !v.other_seen &&
                     snp_job.targets == v.other_targets) begin
          if (snp_job_ready) v.other_seen = 1'b1;
        end else begin
          fail($sformatf(
               "slot %0d snoop op %0d targets %h, expected recall %h and op %0d %h",
               v.slot,
               snp_job.op,
               snp_job.targets,
               v.recall_targets,
               v.other_op,
               v.other_targets
               ));
        end
        if (snp_job_ready) begin
          if (snp_job.op == SNP_KILL_ALL) n_kill_all++;
          if (snp_job.op == SNP_RECOVER) n_recover++;
          for (int a = 0; a < NUM_AGENTS; a++) begin
            if (snp_job.targets[a]) begin
              arrivals.push_back('{vid: v.id, agent: agent_t'(a), op: snp_job.op,
                                 due: cycle + $urandom_range(1, v.snoop_delay)});
              v.events_pending++;
            end
          end
        end
      end
    end

    held_claim = (claim_valid === 1'b1) && !claim_ready;
    held_claim_hid = claim_hid;
    held_claim_line = claim_line;
    held_vic = (vic_valid === 1'b1) && !vic_ready;
    held_vic_payload = vic;
    held_wb = (wb_rsv_valid === 1'b1) && !wb_rsv_ready;
    held_wb_line = wb_rsv_line;
    held_job = (snp_job_valid === 1'b1) && !snp_job_ready;
    held_job_payload = snp_job;
  endtask

  // Snoop filter answer to a victim read
  task automatic drive_victim_answer();
    victim_c due[$];
    victim_c v;
    vic_rsp_valid = 1'b0;
    foreach (victims[id]) begin
      v = victims[id];
      if (v.vic_sent && !v.vic_answered && v.vic_due <= cycle) begin
        if (v.pre_absorbs > 0 && any_holder(v, 1'b0)) continue;
        due.push_back(v);
      end
    end
    if (due.size() == 0) return;
    v = due[$urandom_range(due.size()-1)];
    v.vic_answered = 1'b1;
    v.vic_answer_cycle = cycle;
    v.read_kind = entry_kind(v.live);
    v.found = (v.read_kind != DIR_INVALID);
    vic_rsp_valid = 1'b1;
    vic_rsp.hid = slot_hid(v.slot);
    vic_rsp.valid = v.found;
    vic_rsp.dir = v.found ? dir_encode(v.live) : '0;
    if (v.found && vic_rsp.dir.kind != v.read_kind) begin
      fail($sformatf("testbench entry kind %0d against encoded %0d", v.read_kind, vic_rsp.dir.kind
           ));
    end
    done_vid = v.id;
  endtask

  // Expected snoops, once this cycle's absorbed evictions are known. An
  // absorbed eviction edits the entry read, as for a tracker before its
  // decision, but kill-all and recover still reach every agent they name.
  function automatic void plan(victim_c v);
    agent_vec_t owner_vec;
    owner_vec = '0;
    if (v.live.owner_valid && !v.gone[v.live.owner]) owner_vec[v.live.owner] = 1'b1;
    v.recall_targets = '0;
    v.other_targets = '0;
    v.other_op = SNP_KILL;
    if (v.found) begin
      unique case (v.read_kind)
        DIR_EXACT: begin
          v.recall_targets = owner_vec;
          v.other_targets  = v.live.sharers & ~owner_vec & ~v.gone;
        end
        DIR_COUNT: begin
          v.recall_targets = owner_vec;
          v.other_targets = ~owner_vec;
          v.other_op = SNP_KILL_ALL;
        end
        DIR_SHARED_ALL: begin
          v.other_targets = '1;
          v.other_op = SNP_RECOVER;
        end
        default: ;
      endcase
      n_form_read[v.form]++;
    end else begin
      n_not_found++;
    end

    if (v.directed) begin
      if (v.recall_targets != v.want_recall || v.other_targets != v.want_other ||
          (v.want_other != '0 && v.other_op != v.want_op)) begin
        fail($sformatf(
             "slot %0d directed plan recall %h op %0d %h, testbench plan %h op %0d %h",
             v.slot,
             v.want_recall,
             v.want_op,
             v.want_other,
             v.recall_targets,
             v.other_op,
             v.other_targets
             ));
      end
      v.recall_targets = v.want_recall;
      v.other_targets = v.want_other;
      v.other_op = v.want_op;
      n_directed++;
    end
    v.recall_expected = (v.recall_targets != '0);
    v.other_expected = (v.other_targets != '0);
    v.plan_ready = 1'b1;
  endfunction

  // Snoops reach agents, which answer from their state at that moment
  task automatic agents_answer();
    arrival_t keep[$];
    victim_c v;
    state_e state;
    bit data;
    foreach (arrivals[i]) begin
      if (arrivals[i].due > cycle) begin
        keep.push_back(arrivals[i]);
        continue;
      end
      if (!victims.exists(arrivals[i].vid)) continue;
      v = victims[arrivals[i].vid];
      state = v.st[arrivals[i].agent];
      data = (arrivals[i].op inside {SNP_RECALL, SNP_RECOVER}) && (state inside {ST_M, ST_O, ST_E});
      v.st[arrivals[i].agent] = ST_I;
      v.arrived[arrivals[i].agent] = 1'b1;
      if ((arrivals[i].op inside {SNP_KILL, SNP_KILL_ALL}) &&
          (v.stray_data[arrivals[i].agent] || chance(knobs.p_stray_data))) begin
        answers.push_back('{vid: v.id, agent: arrivals[i].agent, data: 1'b1, stray: 1'b1,
                          state: ST_M, due: cycle});
        answers.push_back('{vid: v.id, agent: arrivals[i].agent, data: 1'b0, stray: 1'b0,
                          state: state,
                          due: cycle + $urandom_range(4, 4 + knobs.answer_delay_max)});
        continue;
      end
      answers.push_back('{vid: v.id, agent: arrivals[i].agent, data: data, stray: 1'b0,
                        state: state, due: cycle + $urandom_range(0, knobs.answer_delay_max)});
    end
    arrivals = keep;
  endtask

  // An agent drops its copy, and the slot absorbs the eviction because it holds the line
  task automatic drive_absorb();
    victim_c candidates[$];
    victim_c v;
    agent_t agents[$];
    agent_t agent;
    bit pre;
    bit forced;
    absorb_valid = 1'b0;
    foreach (victims[id]) begin
      v = victims[id];
      if (!v.granted || v.granted_cycle >= cycle) continue;
      pre = !v.vic_answered || v.vic_answer_cycle == cycle;
      forced = (pre && v.pre_absorbs > 0) || (!pre && v.plan_ready && v.post_absorbs > 0);
      if (forced || chance(knobs.p_absorb)) candidates.push_back(v);
    end
    if (candidates.size() == 0) return;
    v   = candidates[$urandom_range(candidates.size()-1)];
    pre = !v.vic_answered || v.vic_answer_cycle == cycle;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (!holds(v.st[a]) || v.arrived[a]) continue;
      if (!pre && v.post_absorbs > 0 && !(v.recall_targets[a] || v.other_targets[a])) continue;
      agents.push_back(agent_t'(a));
    end
    if (agents.size() == 0) begin
      if (pre) v.pre_absorbs = 0;
      else v.post_absorbs = 0;
      return;
    end
    agent = agents[$urandom_range(agents.size()-1)];
    if (pre && v.drop_agent >= 0) begin
      if (!holds(v.st[v.drop_agent])) begin
        fail($sformatf("directed drop from agent %0d, which holds no copy", v.drop_agent));
      end
      agent = agent_t'(v.drop_agent);
      v.drop_agent = -1;
    end
    absorb_valid = 1'b1;
    absorb.hid = slot_hid(v.slot);
    absorb.agent = agent;
    absorb.flush = dirty_state(v.st[agent]);
    absorb.state = v.st[agent];
    absorb.wb_entry = wb_t'($urandom_range(WB_ENTRIES - 1));
    v.st[agent] = ST_I;
    if (pre) begin
      v.gone[agent] = 1'b1;
      if (v.pre_absorbs > 0) v.pre_absorbs--;
      n_pre_absorbs++;
    end else begin
      if (v.post_absorbs > 0) v.post_absorbs--;
      if (v.recall_targets[agent] || v.other_targets[agent]) n_owing_absorbs++;
      n_post_absorbs++;
    end
  endtask

  // At most one response and one snoop-data packet a cycle
  task automatic drive_answers();
    int pick_rsp;
    int pick_data;
    victim_c v;
    rsp_in_valid = 1'b0;
    snoop_data_valid = 1'b0;
    pick_rsp = -1;
    pick_data = -1;
    foreach (answers[i]) begin
      if (answers[i].due > cycle || !victims.exists(answers[i].vid)) continue;
      if (answers[i].data && (pick_data < 0 || answers[i].due < answers[pick_data].due)) begin
        pick_data = i;
      end
      if (!answers[i].data && (pick_rsp < 0 || answers[i].due < answers[pick_rsp].due)) begin
        pick_rsp = i;
      end
    end
    if (pick_rsp >= 0) begin
      v = victims[answers[pick_rsp].vid];
      rsp_in_valid = 1'b1;
      rsp_in.op = RIN_SNOOP_ACK;
      rsp_in.src = answers[pick_rsp].agent;
      rsp_in.hid = slot_hid(v.slot);
      rsp_in.state = answers[pick_rsp].state;
      v.answered[answers[pick_rsp].agent] = 1'b1;
      v.events_pending--;
    end
    if (pick_data >= 0 && answers[pick_data].stray) begin
      drive_stray_data(victims[answers[pick_data].vid], answers[pick_data].agent);
    end else if (pick_data >= 0) begin
      v = victims[answers[pick_data].vid];
      snoop_data_valid = 1'b1;
      snoop_data.hid = slot_hid(v.slot);
      snoop_data.agent = answers[pick_data].agent;
      snoop_data.state = answers[pick_data].state;
      snoop_data_line = v.line;
      if (slot_data_owed[v.slot][answers[pick_data].agent] !== 1'b1) begin
        fail($sformatf("slot %0d does not take the snoop data that agent %0d owes it", v.slot,
                       answers[pick_data].agent));
      end
      v.answered[answers[pick_data].agent] = 1'b1;
      v.events_pending--;
      if (dirty_state(answers[pick_data].state)) begin
        if (!v.has_entry || slot_wb_entry[v.slot] !== v.entry) begin
          fail($sformatf(
               "slot %0d dirty data would go to entry %0d, reserved %0d",
               v.slot,
               slot_wb_entry[v.slot],
               v.entry
               ));
        end
        v.dirty = 1'b1;
        n_dirty++;
      end else begin
        n_clean_owner_data++;
      end
    end
    if (pick_data > pick_rsp) begin
      if (pick_data >= 0) answers.delete(pick_data);
      if (pick_rsp >= 0) answers.delete(pick_rsp);
    end else begin
      if (pick_rsp >= 0) answers.delete(pick_rsp);
      if (pick_data >= 0) answers.delete(pick_data);
    end
  endtask

  // Snoop-data M from a kill or kill-all target ahead of its snoop-ack. The
  // ingress writes a slot's data only from an agent in the slot's vector, so
  // the agent's bit must be clear, and the packet is then dropped and logged
  // there. We still pass it to the engine, which must not count it as the
  // agent's answer and logs it once with the slot's line.
  task automatic drive_stray_data(victim_c v, agent_t agent);
    if (slot_data_owed[v.slot][agent] !== 1'b0) begin
      fail($sformatf("slot %0d takes snoop data from agent %0d, which it sent %s", v.slot, agent,
                     v.other_op == SNP_KILL_ALL ? "kill-all" : "kill"));
    end
    snoop_data_valid = 1'b1;
    snoop_data.hid = slot_hid(v.slot);
    snoop_data.agent = agent;
    snoop_data.state = ST_M;
    snoop_data_line = v.line;
    expect_data_error(agent, v.line, 1'b0);
    n_stray_data++;
    if (v.other_op == SNP_KILL_ALL) n_stray_kill_all++;
    if (v.stray_data[agent]) n_stray_directed++;
  endtask

  // A response that no snoop asked for
  task automatic inject_rsp(inject_e kind);
    victim_c v;
    victim_c active[$];
    agent_t agent;
    agent_t candidates[$];
    if (rsp_in_valid) return;
    agent = agent_t'($urandom_range(NUM_AGENTS - 1));
    foreach (victims[id]) begin
      if (victims[id].plan_ready && victims[id].vic_answer_cycle < cycle) begin
        active.push_back(victims[id]);
      end
    end
    rsp_in_valid = 1'b1;
    rsp_in.src   = agent;
    rsp_in.state = ST_I;
    unique case (kind)
      INJECT_ACK_FREE_SLOT: begin
        if (lowest_free_slot() < 0) begin
          rsp_in_valid = 1'b0;
          return;
        end
        rsp_in.op  = RIN_SNOOP_ACK;
        rsp_in.hid = slot_hid(lowest_free_slot());
      end
      INJECT_FORWARD_DONE, INJECT_DONE_ACK: begin
        rsp_in.op = (kind == INJECT_FORWARD_DONE) ? RIN_FWD_DONE : RIN_DONE_ACK;
        rsp_in.hid = slot_hid($urandom_range(NUM_BI_SLOTS - 1));
        rsp_in.state = ST_S;
        // Preferably from an agent that still owes the slot its answer
        if (active.size() != 0 && chance(70)) begin
          v = active[$urandom_range(active.size()-1)];
          for (int a = 0; a < NUM_AGENTS; a++) begin
            if ((v.recall_targets[a] || v.other_targets[a]) && !v.answered[a]) begin
              candidates.push_back(agent_t'(a));
            end
          end
          if (candidates.size() != 0) begin
            agent = candidates[$urandom_range(candidates.size()-1)];
            rsp_in.src = agent;
            rsp_in.hid = slot_hid(v.slot);
            n_owed_wrong_op++;
          end
        end
      end
      INJECT_ACK_NOT_OWED: begin
        if (active.size() != 0) begin
          v = active[$urandom_range(active.size()-1)];
          for (int a = 0; a < NUM_AGENTS; a++) begin
            if (!v.recall_targets[a] && !v.other_targets[a]) candidates.push_back(agent_t'(a));
          end
        end
        if (candidates.size() == 0) begin
          rsp_in_valid = 1'b0;
          return;
        end
        agent = candidates[$urandom_range(candidates.size()-1)];
        rsp_in.op = RIN_SNOOP_ACK;
        rsp_in.src = agent;
        rsp_in.hid = slot_hid(v.slot);
      end
      default: begin
        rsp_in_valid = 1'b0;
        return;
      end
    endcase
    expect_answer_error(agent, hid_slot(rsp_in.hid));
    n_injected++;
  endtask

  // Snoop data for a slot that expects none
  task automatic inject_data();
    agent_t agent;
    if (snoop_data_valid || lowest_free_slot() < 0) return;
    agent = agent_t'($urandom_range(NUM_AGENTS - 1));
    snoop_data_valid = 1'b1;
    snoop_data.hid = slot_hid(lowest_free_slot());
    snoop_data.agent = agent;
    snoop_data.state = ST_E;
    snoop_data_line = '0;
    if (rsp_in_valid && errors_expected[ERR_ANSWER].size() != 0 &&
        errors_expected[ERR_ANSWER][$].deadline == cycle + ERROR_DEADLINE) begin
      n_paired_errors++;
    end
    expect_data_error(agent, '0, 1'b1);
    n_injected++;
  endtask

  // Unexpected answers on both ports. For eight cycles a response error comes
  // every cycle and a data error every third, then both come every cycle for
  // eight, then they take turns. A response to a held slot is a forward-done
  // or done-ack, and snoop data for it comes from an agent that it takes no
  // data from, so neither counts as an answer.
  task automatic drive_error_burst();
    bit want_rsp;
    bit want_data;
    int slot;
    agent_t agent;
    agent_t candidates[$];
    victim_c v;
    if (error_burst_step < 0) return;
    want_rsp = error_burst_step < 16 || error_burst_step % 2 == 0;
    want_data = (error_burst_step < 8) ? (error_burst_step % 3 == 0) :
        (error_burst_step < 16 || error_burst_step % 2 == 1);
    if ((want_rsp && rsp_in_valid) || (want_data && snoop_data_valid)) begin
      fail("an answer took a port in the error burst");
    end

    if (want_rsp && !rsp_in_valid) begin
      slot = $urandom_range(NUM_BI_SLOTS - 1);
      agent = agent_t'($urandom_range(NUM_AGENTS - 1));
      rsp_in_valid = 1'b1;
      rsp_in.hid = slot_hid(slot);
      rsp_in.src = agent;
      rsp_in.state = ST_I;
      if (slot_victim[slot] < 0) rsp_in.op = rin_op_e'($urandom_range(2));
      else rsp_in.op = chance(50) ? RIN_FWD_DONE : RIN_DONE_ACK;
      expect_answer_error(agent, slot);
      n_injected++;
      n_burst_records++;
    end

    if (want_data && !snoop_data_valid) begin
      slot = $urandom_range(NUM_BI_SLOTS - 1);
      v = (slot_victim[slot] < 0) ? null : victims[slot_victim[slot]];
      candidates.delete();
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (v == null || !data_targets(v)[a]) candidates.push_back(agent_t'(a));
      end
      if (v != null && !v.plan_ready) fail("error burst before a slot's plan");
      agent = candidates[$urandom_range(candidates.size()-1)];
      snoop_data_valid = 1'b1;
      snoop_data.hid = slot_hid(slot);
      snoop_data.agent = agent;
      snoop_data.state = ST_M;
      snoop_data_line = (v == null) ? '0 : v.line;
      expect_data_error(agent, snoop_data_line, v == null);
      n_injected++;
      n_burst_records++;
    end

    error_burst_step++;
    if (error_burst_step == ERROR_BURST_CYCLES) error_burst_step = -1;
  endtask

  // Traffic for trackers that must be ignored, and answers that no snoop asked for
  task automatic drive_noise();
    if (!rsp_in_valid && chance(knobs.p_noise)) begin
      rsp_in_valid = 1'b1;
      rsp_in.op = rin_op_e'($urandom_range(2));
      rsp_in.src = agent_t'($urandom_range(NUM_AGENTS - 1));
      rsp_in.hid = hid_t'($urandom_range(NUM_TRACKERS - 1));
      rsp_in.state = ST_I;
    end
    if (!snoop_data_valid && chance(knobs.p_noise)) begin
      snoop_data_valid = 1'b1;
      snoop_data.hid   = hid_t'($urandom_range(NUM_TRACKERS - 1));
      snoop_data.agent = agent_t'($urandom_range(NUM_AGENTS - 1));
      snoop_data.state = ST_M;
    end
    if (!absorb_valid && chance(knobs.p_noise)) begin
      absorb_valid = 1'b1;
      absorb.hid   = hid_t'($urandom_range(NUM_TRACKERS - 1));
      absorb.agent = agent_t'($urandom_range(NUM_AGENTS - 1));
      absorb.flush = 1'b0;
      absorb.state = ST_S;
    end

    if (cycle < inject_quiet_until || !chance(knobs.p_inject)) return;
    inject_rsp(inject_e'($urandom_range(3)));
    if (chance(50)) inject_data();
    inject_quiet_until = cycle + 3;
  endtask

  // Lookup results: a victim for a tracker, or results the engine must ignore
  task automatic drive_lookup();
    victim_c v;
    tracker_t tracker;
    line_addr_t line;
    lk_rsp_valid = 1'b0;
    lk_rsp = '0;
    if (waiting.size() == 0 && chance(knobs.p_new)) waiting.push_back(make_victim(random_form()));

    if (waiting.size() != 0 && (slot_free === 1'b1 || chance(20))) begin
      v = waiting[0];
      do begin
        tracker = tracker_t'($urandom_range(NUM_TRACKERS - 1));
      end while (tracker_owed_go(
          tracker
      ));
      do begin
        line = {sf_tag_t'({$urandom, $urandom}), sf_index_t'($urandom_range(7) * 64), slice_id};
      end while (line_in_use(
          line
      ));
      lk_rsp_valid = 1'b1;
      lk_rsp.hid = hid_t'(tracker);
      lk_rsp.set = line_index(line);
      lk_rsp.need_victim = 1'b1;
      lk_rsp.way = way_t'($urandom_range(SF_WAYS - 1));
      lk_rsp.victim.tag = line_tag(line);
      lk_rsp.victim.dir = dir_encode(v.live);
      if (slot_free === 1'b1) begin
        void'(waiting.pop_front());
        v.tracker = tracker;
        v.line = line;
        v.way = lk_rsp.way;
        v.slot = lowest_free_slot();
        slot_victim[v.slot] = v.id;
        victims[v.id] = v;
        if (v.form == FORM_EMPTIED) begin
          for (int a = 0; a < NUM_AGENTS; a++) begin
            if (holds(v.st[a])) evict_from_entry(v, agent_t'(a));
          end
        end else begin
          for (int a = 0; a < NUM_AGENTS; a++) begin
            if (holds(v.st[a]) && chance(knobs.p_pre_evict)) evict_from_entry(v, agent_t'(a));
          end
        end
      end else begin
        n_all_busy++;
      end
    end else if (chance(knobs.p_noise)) begin
      lk_rsp_valid = 1'b1;
      lk_rsp.hid = hid_t'($urandom_range(NUM_HOME_IDS - 1));
      lk_rsp.need_victim = !hid_is_tracker(lk_rsp.hid);
      lk_rsp.hit = chance(50);
      lk_rsp.park = !lk_rsp.hit && chance(50);
    end
  endtask

  task automatic step();
    cycle++;
    if (in_reset) begin
      if (claim_valid !== 1'b0 || vic_valid !== 1'b0 || wb_rsv_valid !== 1'b0 ||
          snp_job_valid !== 1'b0 || go_valid !== 1'b0 || done_valid !== 1'b0 ||
          slot_release_valid !== 1'b0 || wb_cancel_valid !== 1'b0 || slot_end !== 1'b0 ||
          err_valid !== '0) begin
        fail("an output is active in reset");
      end
      quiet_inputs();
      return;
    end
    observe();
    drive_claim_done();
    handshakes();
    drive_victim_answer();
    agents_answer();
    drive_absorb();
    drive_answers();
    drive_error_burst();
    drive_noise();
    drive_lookup();
    foreach (victims[id]) begin
      if (victims[id].vic_answered && victims[id].vic_answer_cycle == cycle) plan(victims[id]);
    end
  endtask

  initial begin
    quiet_inputs();
    forever begin
      @(negedge clk);
      if (running) step();
    end
  end

  task automatic wait_idle(string phase);
    int start;
    start = cycle;
    while (victims.num() != 0 || waiting.size() != 0 || errors_outstanding()) begin
      @(posedge clk);
      if (cycle - start > IDLE_LIMIT) begin
        fail($sformatf("%s: %0d victims still open", phase, victims.num()));
        foreach (victims[id]) begin
          $display("  victim %0d slot %0d granted %b read %b plan %b entry %b pending %0d", id,
                   victims[id].slot, victims[id].granted, victims[id].vic_answered,
                   victims[id].plan_ready, victims[id].has_entry, victims[id].events_pending);
        end
        $fatal(1, "%s did not drain", phase);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic void default_knobs();
    knobs.p_new = 0;
    knobs.p_claim_ready = 70;
    knobs.p_refuse = 0;
    knobs.p_vic_ready = 70;
    knobs.vic_latency_max = 8;
    knobs.p_wb_ready = 70;
    knobs.p_job_ready = 70;
    knobs.p_absorb = 0;
    knobs.p_pre_evict = 0;
    knobs.p_noise = 0;
    knobs.p_inject = 0;
    knobs.p_stray_data = 0;
    knobs.snoop_delay_max = 6;
    knobs.answer_delay_max = 6;
    foreach (knobs.form_allowed[f]) knobs.form_allowed[f] = 1'b1;
    knobs.form_allowed[FORM_COUNT] = SF_POINTER_MODE;
  endfunction

  // One victim of a given form, alone
  task automatic run_one(form_e form, int pre_absorbs, int post_absorbs, bit refuse, string phase);
    victim_c v;
    v = make_victim(form);
    v.refuse = refuse;
    v.pre_absorbs = pre_absorbs;
    v.post_absorbs = post_absorbs;
    if (pre_absorbs > 0) v.vic_latency = 12;
    if (post_absorbs > 0) v.snoop_delay = 30;
    waiting.push_back(v);
    wait_idle(phase);
  endtask

  // An empty entry for a directed case to fill in
  function automatic victim_c directed_victim(form_e form, dir_kind_e kind);
    victim_c v;
    v = make_victim(form);
    foreach (v.st[a]) v.st[a] = ST_I;
    v.live = '0;
    v.live.kind = kind;
    v.refuse = 1'b0;
    v.directed = 1'b1;
    return v;
  endfunction

  // One agent drops its copy after the claim and before the victim read
  task automatic run_drop_before_snoops(victim_c v, agent_t agent, string phase);
    v.drop_agent  = agent;
    v.pre_absorbs = 1;
    v.vic_latency = 12;
    waiting.push_back(v);
    wait_idle(phase);
  endtask

  // Drops absorbed before the snoops. Kill-all goes to every agent but the
  // owner and recover to every agent, the dropped one included, while an exact
  // entry loses the dropped agent as a tracker's lookup result would.
  task automatic run_directed_drops(output int cases);
    victim_c v;
    cases = 0;

    if (SF_POINTER_MODE) begin
      // Count mode, a sharer drops
      v = directed_victim(FORM_COUNT, DIR_COUNT);
      v.st[1] = ST_O;
      for (int a = 2; a <= 7; a++) v.st[a] = ST_S;
      v.live.owner_valid = 1'b1;
      v.live.owner = agent_t'(1);
      v.live.count = agent_cnt_t'(6);
      v.want_recall = one_agent(agent_t'(1));
      v.want_op = SNP_KILL_ALL;
      v.want_other = ~one_agent(agent_t'(1));
      run_drop_before_snoops(v, agent_t'(4), "count mode, sharer dropped before the snoops");
      cases++;

      // Count mode, the owner flushes, so nobody is recalled
      v = directed_victim(FORM_COUNT, DIR_COUNT);
      v.st[1] = ST_O;
      for (int a = 2; a <= 7; a++) v.st[a] = ST_S;
      v.live.owner_valid = 1'b1;
      v.live.owner = agent_t'(1);
      v.live.count = agent_cnt_t'(6);
      v.want_recall = '0;
      v.want_op = SNP_KILL_ALL;
      v.want_other = '1;
      run_drop_before_snoops(v, agent_t'(1), "count mode, owner flushed before the snoops");
      cases++;
    end

    // Shared-by-all, a sharer drops
    v = directed_victim(FORM_SHARED_ALL, DIR_SHARED_ALL);
    v.st[2] = ST_S;
    v.st[5] = ST_S;
    v.want_op = SNP_RECOVER;
    v.want_other = '1;
    run_drop_before_snoops(v, agent_t'(2), "shared-by-all, sharer dropped before the snoops");
    cases++;

    // Exact entry, a sharer drops
    v = directed_victim(FORM_OWNER_SHARERS, DIR_EXACT);
    v.st[1] = ST_O;
    v.st[2] = ST_S;
    v.st[5] = ST_S;
    v.live.owner_valid = 1'b1;
    v.live.owner = agent_t'(1);
    v.live.sharers = one_agent(agent_t'(2)) | one_agent(agent_t'(5));
    v.want_recall = one_agent(agent_t'(1));
    v.want_op = SNP_KILL;
    v.want_other = one_agent(agent_t'(2));
    run_drop_before_snoops(v, agent_t'(5), "exact entry, sharer dropped before the snoops");
    cases++;

    // Exact entry, the owner flushes
    v = directed_victim(FORM_OWNER_SHARERS, DIR_EXACT);
    v.st[1] = ST_M;
    v.st[2] = ST_S;
    v.live.owner_valid = 1'b1;
    v.live.owner = agent_t'(1);
    v.live.sharers = one_agent(agent_t'(2));
    v.want_recall = '0;
    v.want_op = SNP_KILL;
    v.want_other = one_agent(agent_t'(2));
    run_drop_before_snoops(v, agent_t'(1), "exact entry, owner flushed before the snoops");
    cases++;
  endtask

  // Killed sharers that send snoop-data M and then their snoop-ack. The slot
  // must leave the data out, end on the snoop-ack and write back only the
  // owner's data. Returns the number of stray packets sent.
  task automatic run_directed_stray(output int packets);
    victim_c v;
    packets = 0;

    // Owner 1 in O is recalled, sharer 2 is killed
    v = directed_victim(FORM_OWNER_SHARERS, DIR_EXACT);
    v.st[1] = ST_O;
    v.st[2] = ST_S;
    v.live.owner_valid = 1'b1;
    v.live.owner = agent_t'(1);
    v.live.sharers = one_agent(agent_t'(2));
    v.want_recall = one_agent(agent_t'(1));
    v.want_op = SNP_KILL;
    v.want_other = one_agent(agent_t'(2));
    v.stray_data = one_agent(agent_t'(2));
    waiting.push_back(v);
    wait_idle("killed sharer sends snoop data beside the owner's");
    packets += 1;

    // Sharers only, so the entry must still be cancelled
    v = directed_victim(FORM_SHARERS, DIR_EXACT);
    v.st[3] = ST_S;
    v.st[5] = ST_S;
    v.live.sharers = one_agent(agent_t'(3)) | one_agent(agent_t'(5));
    v.want_op = SNP_KILL;
    v.want_other = v.live.sharers;
    v.stray_data = v.live.sharers;
    waiting.push_back(v);
    wait_idle("killed sharers send snoop data, no owner");
    packets += 2;

    if (SF_POINTER_MODE) begin
      // Count mode, two kill-all targets send data
      v = directed_victim(FORM_COUNT, DIR_COUNT);
      v.st[1] = ST_O;
      for (int a = 2; a <= 7; a++) v.st[a] = ST_S;
      v.live.owner_valid = 1'b1;
      v.live.owner = agent_t'(1);
      v.live.count = agent_cnt_t'(6);
      v.want_recall = one_agent(agent_t'(1));
      v.want_op = SNP_KILL_ALL;
      v.want_other = ~one_agent(agent_t'(1));
      v.stray_data = one_agent(agent_t'(2)) | one_agent(agent_t'(9));
      waiting.push_back(v);
      wait_idle("kill-all targets send snoop data");
      packets += 2;
    end
  endtask

  // The error burst with every slot but one holding a victim. The held slots
  // keep their snoop jobs waiting, so no real answer reaches the ports.
  task automatic run_error_burst(string phase);
    int start;
    bit planned;
    knobs.p_job_ready = 0;
    for (int i = 0; i < NUM_BI_SLOTS - 1; i++) waiting.push_back(make_victim(FORM_OWNER));
    start = cycle;
    do begin
      @(posedge clk);
      planned = (waiting.size() == 0) && (victims.num() == NUM_BI_SLOTS - 1);
      foreach (victims[id]) begin
        if (!victims[id].plan_ready || victims[id].vic_answer_cycle >= cycle) planned = 1'b0;
      end
      if (cycle - start > IDLE_LIMIT) $fatal(1, "%s: the victims never reached their plans", phase);
    end while (!planned);
    error_burst_step = 0;
    wait (error_burst_step < 0);
    knobs.p_job_ready = 70;
    wait_idle(phase);
  endtask

  // The main thread moves just after a rising edge, so it never races the model
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #1;
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    clear_model();
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  initial begin
    int directed_cases;
    knobs_t saved_knobs;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_bi: seed %0d, %0d agents, %0d slots, %s", seed, NUM_AGENTS, NUM_BI_SLOTS,
             SF_POINTER_MODE ? "pointer and count entries" : "presence vector entries");

    errors = 0;
    cycle = 0;
    next_id = 0;
    running = 1'b0;
    in_reset = 1'b1;
    slice_id = slice_t'($urandom);
    clear_model();
    default_knobs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    in_reset = 1'b0;
    running = 1'b1;

    // Every directory form alone
    for (int f = 0; f < NUM_FORMS; f++) begin
      if (!knobs.form_allowed[f]) continue;
      repeat (4) run_one(form_e'(f), 0, 0, 1'b0, "single form");
    end

    // Refused claims
    repeat (3) run_one(FORM_OWNER, 0, 0, 1'b1, "refused claim");

    // Evictions absorbed before and after the victim read
    for (int f = 0; f < NUM_FORMS; f++) begin
      if (!knobs.form_allowed[f] || f == FORM_EMPTIED) continue;
      repeat (2) run_one(form_e'(f), 1, 0, 1'b0, "absorbed before the read");
      repeat (2) run_one(form_e'(f), 0, 1, 1'b0, "absorbed after the read");
    end

    run_directed_drops(directed_cases);
    if (n_directed != directed_cases) begin
      fail($sformatf("%0d of %0d directed drop cases reached their plan", n_directed, directed_cases
           ));
    end

    // Every slot busy with its jobs held back, then a fifth victim
    knobs.p_job_ready = 0;
    for (int i = 0; i < NUM_BI_SLOTS + 1; i++) waiting.push_back(make_victim(FORM_OWNER));
    repeat (200) @(posedge clk);
    if (n_all_busy == 0) fail("a victim never met four busy slots");
    knobs.p_job_ready = 70;
    wait_idle("every slot busy");

    // Random mix with back-pressure everywhere
    knobs.p_new = 30;
    knobs.p_refuse = 15;
    knobs.p_claim_ready = 50;
    knobs.p_vic_ready = 60;
    knobs.p_wb_ready = 40;
    knobs.p_job_ready = 50;
    knobs.p_absorb = 8;
    knobs.p_pre_evict = 10;
    knobs.p_noise = 10;
    repeat (20_000) @(posedge clk);
    knobs.p_new = 0;
    wait_idle("random mix");

    // Answers that no snoop asked for
    knobs.p_new = 20;
    knobs.p_noise = 0;
    knobs.p_inject = 15;
    knobs.answer_delay_max = 20;
    repeat (4000) @(posedge clk);
    knobs.p_new = 0;
    knobs.p_inject = 0;
    knobs.answer_delay_max = 6;
    wait_idle("unexpected answers");
    if (n_injected == 0 || n_errors_seen != n_injected) begin
      fail($sformatf("%0d answers injected, %0d errors reported", n_injected, n_errors_seen));
    end

    // Response and data errors back to back and in the same cycles
    saved_knobs = knobs;
    default_knobs();
    run_error_burst("error burst");
    knobs = saved_knobs;
    if (n_errors_seen != n_injected) begin
      fail($sformatf("%0d answers injected with the burst, %0d errors reported", n_injected,
                     n_errors_seen));
    end

    // Snoop data from kill and kill-all targets, each followed by its snoop-ack
    saved_knobs = knobs;
    default_knobs();
    run_directed_stray(directed_cases);
    if (n_stray_directed != directed_cases) begin
      fail($sformatf("%0d of %0d directed stray packets sent", n_stray_directed, directed_cases));
    end
    knobs.p_new = 20;
    knobs.p_refuse = 15;
    knobs.p_wb_ready = 40;
    knobs.p_job_ready = 50;
    knobs.p_absorb = 4;
    knobs.p_pre_evict = 10;
    knobs.p_stray_data = 20;
    repeat (4000) @(posedge clk);
    knobs = saved_knobs;
    wait_idle("snoop data from kill targets");
    if (n_stray_data == 0 || n_errors_seen != n_injected + n_stray_data) begin
      fail($sformatf("%0d answers injected and %0d stray packets, %0d errors reported",
                     n_injected, n_stray_data, n_errors_seen));
    end

    // Reset in mid-traffic, then a victim in the first cycle after it
    knobs.p_new = 40;
    repeat (300) @(posedge clk);
    if (victims.num() == 0) fail("no victim open at the reset");
    knobs.p_new = 0;
    apply_reset(3);
    waiting.push_back(make_victim(FORM_OWNER));
    @(posedge clk);
    if (victims.num() == 1) n_reset_first_cycle++;
    wait_idle("after reset");

    running = 1'b0;
    $display(
        "forms read: emptied %0d owner %0d sharers %0d owner+sharers %0d count %0d shared-all %0d, not found %0d",
        n_form_read[FORM_EMPTIED], n_form_read[FORM_OWNER], n_form_read[FORM_SHARERS],
        n_form_read[FORM_OWNER_SHARERS], n_form_read[FORM_COUNT], n_form_read[FORM_SHARED_ALL],
        n_not_found);
    $display("ended %0d refused %0d, dirty %0d clean owner data %0d cancels %0d", n_ended,
             n_refused, n_dirty, n_clean_owner_data, n_cancels);
    $display("absorbed before read %0d after read %0d (owing %0d), kill-all %0d recover %0d",
             n_pre_absorbs, n_post_absorbs, n_owing_absorbs, n_kill_all, n_recover);
    $display("four slots busy %0d cycles, lookups refused a slot %0d, errors %0d of %0d",
             n_four_active, n_all_busy, n_errors_seen, n_injected);
    $display("wrong answers from owing agents %0d, response and data errors in one cycle %0d",
             n_owed_wrong_op, n_paired_errors);
    $display("directed drops before the snoops %0d", n_directed);
    $display("errors for free slots %0d, cycles with slot data owed %0d", n_free_slot_errors,
             n_data_owed_seen);
    $display("error burst records %0d, cycles with records on both sources %0d", n_burst_records,
             n_error_pairs_seen);
    $display("snoop data from kill targets %0d (kill-all %0d, directed %0d)", n_stray_data,
             n_stray_kill_all, n_stray_directed);

    if (n_form_read[FORM_OWNER] == 0 || n_form_read[FORM_SHARERS] == 0 ||
        n_form_read[FORM_OWNER_SHARERS] == 0 || n_form_read[FORM_SHARED_ALL] == 0 ||
        (SF_POINTER_MODE && (n_form_read[FORM_COUNT] == 0 || n_kill_all == 0)) ||
        n_not_found == 0 || n_refused == 0 || n_pre_absorbs == 0 || n_owing_absorbs == 0 ||
        n_dirty == 0 || n_clean_owner_data == 0 || n_cancels == 0 || n_recover == 0 ||
        n_four_active == 0 || n_reset_first_cycle == 0 || n_owed_wrong_op == 0 ||
        n_paired_errors == 0 || n_free_slot_errors == 0 || n_data_owed_seen == 0 ||
        n_burst_records == 0 || n_error_pairs_seen == 0 ||
        n_stray_data == 0 || (SF_POINTER_MODE && n_stray_kill_all == 0)) begin
      fail("a cover point was not reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
