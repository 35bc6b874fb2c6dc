// Test plan cover points and request covergroup, seen at the slice's ports and from the reference model
module sph_tb_cover
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_tb_agent_pkg::sph_home_cover_config;
  import sph_tb_agent_pkg::sph_home_cover_sample;
  import sph_tb_agent_pkg::sph_home_cover_events;
  import sph_tb_agent_pkg::sph_home_stash_sample;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          req_valid_i,
    input req_flit_t     req_flit_i,
    input logic          snp_valid_o,
    input snp_flit_t     snp_flit_o,
    input logic          snp_credit_i,
    input logic          rsp_in_valid_i,
    input rsp_in_flit_t  rsp_in_flit_i,
    input logic          rsp_out_valid_o,
    input rsp_out_flit_t rsp_out_flit_o,
    input logic          dat_in_valid_i,
    input dat_in_flit_t  dat_in_flit_i,
    input logic          dat_out_valid_o,
    input dat_out_flit_t dat_out_flit_o,
    input logic          dat_out_credit_i,

    input logic [AXI_ID_W-1:0]   m_axi_awid_o,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic                  m_axi_awvalid_o,
    input logic                  m_axi_awready_i,
    input logic [AXI_ID_W-1:0]   m_axi_bid_i,
    input logic                  m_axi_bvalid_i,
    input logic                  m_axi_bready_o,
    input logic [AXI_ID_W-1:0]   m_axi_arid_o,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic                  m_axi_arvalid_o,
    input logic                  m_axi_arready_i,
    input logic [AXI_ID_W-1:0]   m_axi_rid_i,
    input logic                  m_axi_rlast_i,
    input logic                  m_axi_rvalid_i,
    input logic                  m_axi_rready_o,

    input logic [IO_ID_W-1:0]    s_axi_awid_i,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input logic                  s_axi_awvalid_i,
    input logic                  s_axi_awready_o,
    input logic [IO_ID_W-1:0]    s_axi_bid_o,
    input logic                  s_axi_bvalid_o,
    input logic                  s_axi_bready_i,
    input logic [IO_ID_W-1:0]    s_axi_arid_i,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input logic                  s_axi_arvalid_i,
    input logic                  s_axi_arready_o,
    input logic [IO_ID_W-1:0]    s_axi_rid_o,
    input logic                  s_axi_rlast_o,
    input logic                  s_axi_rvalid_o,
    input logic                  s_axi_rready_i,

    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic                  apb_psel_i,
    input logic                  apb_penable_i,
    input logic                  apb_pwrite_i,
    input logic                  apb_pready_o,
    input logic [APB_DATA_W-1:0] apb_prdata_o
);

  localparam int unsigned STARVED_CYCLES = 4;
  localparam int unsigned RESUME_CYCLES = 4;
  localparam int unsigned LOADED_WRITES = 8;
  localparam int unsigned RETRY_GRANT_WINDOW = 16;
  localparam int unsigned LOOKUP_WINDOW = 3;
  localparam int unsigned BROADCAST_GAP = 64;
  localparam int unsigned MAX_IDS = 2 ** AXI_ID_W;
  localparam logic [APB_ADDR_W-1:0] ERR_LOG_STATUS_ADDR = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ERR_REC0_ADDR = 12'h028;

  // Request kinds, directory classes and outcomes as the reference model codes them
  localparam int KIND_FETCH_SHARED = 0;
  localparam int KIND_FETCH_OWNED = 1;
  localparam int KIND_UPGRADE = 2;
  localparam int KIND_ATOMIC = 4;
  localparam int KIND_IO_READ = 5;
  localparam int KIND_IO_WRITE = 6;
  localparam int FOUND_INVALID = 0;
  localparam int FOUND_OWNER_M = 1;
  localparam int FOUND_OWNER_O = 2;
  localparam int FOUND_OWNER_E = 3;
  localparam int FOUND_POINTERS = 4;
  localparam int FOUND_COUNT = 5;
  localparam int FOUND_PRESENCE = 6;
  localparam int FOUND_SHARED_ALL = 7;
  localparam int OUT_MEMORY = 0;
  localparam int OUT_RECALLED = 1;
  localparam int OUT_FORWARD = 2;
  localparam int OUT_UPGRADE = 3;
  localparam int OUT_VICTIM = 4;
  localparam int OUT_PARKED = 5;
  localparam int STASH_ACCEPT = 0;
  localparam int STASH_DECLINE = 1;
  localparam int STASH_DROP = 2;
  localparam int PHASE_NONE = 0;
  localparam int PHASE_POINTER = 1;
  localparam int PHASE_COUNT = 2;
  localparam int PHASE_RECOVER = 3;

  typedef enum int {
    EV_UPGRADE_LOST              = 0,
    EV_UPGRADE_FROM_OWNER        = 1,
    EV_ATOMIC_MODIFIED_ELSEWHERE = 2,
    EV_ATOMIC_MODIFIED_HOLDER    = 3,
    EV_RECOVER_UPGRADER          = 4,
    EV_RECOVER_DIRTY_FILL        = 5,
    EV_RECOVER_RETIRED_SET       = 6,
    EV_MISS_IN_BUSY_SET          = 7,
    EV_PARKED_FOR_SLOT           = 8
  } model_event_e;

  typedef struct {
    req_op_e    op;
    line_addr_t line;
    longint     arrival;
    bit         waited;
  } open_request_t;

  typedef struct {
    bit     flush;
    longint arrival;
  } open_eviction_t;

  typedef struct {
    snp_op_e    op;
    line_addr_t line;
    int         requester;
    int         requester_txn;
    bit         evict_crossed;
  } open_snoop_t;

  longint         cycle;

  // Open requests by agent and txn (arrival to completion or retry), open
  // evictions by line and agent (arrival to drop-ack), open snoops by target
  // and home id (sent to answered)
  open_request_t  requests[int];
  open_eviction_t evictions[longint];
  open_snoop_t    snoops[int];

  // Lines of done-ack names, recover broadcasts, fresh requests and broadcasts
  line_addr_t     done_ack_line[int];
  bit             recover_pending[line_addr_t];
  longint         fresh_request[line_addr_t];
  int unsigned    kill_all_count[int];
  line_addr_t     kill_all_line[int];
  longint         kill_all_last[int];

  // Memory and I/O AXI transactions
  bit             read_open[MAX_IDS];
  bit             read_forwarded[MAX_IDS];
  bit             read_started[MAX_IDS];
  line_addr_t     read_line[MAX_IDS];
  bit             write_open[MAX_IDS];
  line_addr_t     write_line[MAX_IDS];
  int unsigned    writes_open;
  line_addr_t     io_writes[MAX_IDS][$];
  line_addr_t     io_reads[MAX_IDS][$];
  int unsigned    io_open[line_addr_t];

  // Retries and grants
  int unsigned    retries_sent;
  int unsigned    grants_sent;
  longint         last_retry[int];

  // Link credits
  int unsigned    snoop_credits;
  int unsigned    zero_credit_cycles;
  int unsigned    since_starved_credit;
  int unsigned    data_credits;
  int unsigned    short_data_cycles;
  int unsigned    since_data_credit;
  bit             data_last_beat;

  // Idle-slice latency
  line_addr_t     latency_line;
  longint         latency_start;
  bit             latency_armed;
  bit             reset_with_traffic;

  // Covergroup sample
  int             cover_kind;
  int             cover_found;
  int             cover_outcome;
  int unsigned    model_events;
  int             cover_stash_outcome;
  int             cover_stash_phase;

  // Targets snooped by a tracker, by target and home id, for the stash snoop that follows
  line_addr_t     target_snooped[int];

  // Requirement races and corner cases
  logic evict_crosses_forward;
  logic upgrade_lost_becomes_miss;
  logic flush_crosses_snoop;
  logic snoop_meets_pending_request;
  logic spec_read_after_dirty_forward;
  logic atomic_line_modified_elsewhere;
  logic back_invalidation_races_upgrade;
  logic recover_with_pending_writer;
  logic snoop_credits_exhausted;

  // Design review rows
  logic request_meets_victim;
  logic flush_after_spec_read;
  logic answer_held_until_drop_ack;
  logic broadcast_outlives_completion;
  logic unsnooped_evict_during_forward;
  logic atomic_by_modified_holder;
  logic lookup_parked_for_slot;
  logic miss_in_busy_set;
  logic single_error_logged;
  logic reset_under_traffic;
  logic request_refused;
  logic spec_read_within_3;
  logic first_snoop_within_6;
  logic memory_writes_loaded;
  logic read_data_interleaved;
  logic data_link_back_to_back;
  logic forward_done_after_exclusive;
  logic request_waited_on_busy_line;
  logic recover_in_retired_set;
  logic eviction_during_recover;
  logic recover_upgrader_filled;
  logic io_served_while_grants_owed;
  logic error_log_overflow;
  logic kill_all_to_every_agent;
  logic io_accesses_share_line;
  logic evict_before_forward_done;
  logic evict_before_lookup;
  logic upgrade_from_owner;
  logic recover_dirty_written;
  logic grant_soon_after_retry;
  logic forward_names_tracker;
  logic forward_names_done_ack;
  logic done_ack_while_write_open;
  logic fill_after_data_credit_stall;
  logic stash_after_target_answer;
  logic stash_bresp_before_answer;

  // Park, from the ingress occupancy probe and lane R. These are the only
  // points that look inside the design, because a parked request is not
  // visible at the ports.
  logic park_full;
  logic park_entry_kept;
  logic park_write_into_head;
  logic bridge_turn_against_park;

  always_comb begin
    park_full = int'(sph_tb_top.u_dut.u_ingress.park_used_o) +
        int'(sph_tb_top.u_dut.u_ingress.park_kept_o) == PARK_ENTRIES;
    park_entry_kept = sph_tb_top.u_dut.u_ingress.park_kept_o != '0;
    park_write_into_head = sph_tb_top.u_dut.u_ingress.u_park.push_i &&
        sph_tb_top.u_dut.u_ingress.u_park.tail_q == sph_tb_top.u_dut.u_ingress.u_park.head_d;
    bridge_turn_against_park = sph_tb_top.u_dut.u_ingress.u_lane_r.take_io &&
        sph_tb_top.u_dut.u_ingress.park_valid;
  end

  covergroup request_outcomes_cg;
    kind: coverpoint cover_kind {
      bins fetch_shared = {KIND_FETCH_SHARED};
      bins fetch_owned = {KIND_FETCH_OWNED};
      bins upgrade = {KIND_UPGRADE};
      bins atomic = {KIND_ATOMIC};
      bins io_read = {KIND_IO_READ};
      bins io_write = {KIND_IO_WRITE};
    }
    found: coverpoint cover_found {
      bins invalid = {FOUND_INVALID};
      bins owner_m = {FOUND_OWNER_M};
      bins owner_o = {FOUND_OWNER_O};
      bins owner_e = {FOUND_OWNER_E};
      bins pointers = {FOUND_POINTERS};
      bins count = {FOUND_COUNT};
      bins presence = {FOUND_PRESENCE};
      bins shared_all = {FOUND_SHARED_ALL};
    }
    outcome: coverpoint cover_outcome {
      bins memory = {OUT_MEMORY};
      bins recalled = {OUT_RECALLED};
      bins forward = {OUT_FORWARD};
      bins upgrade = {OUT_UPGRADE};
      bins victim = {OUT_VICTIM};
      bins parked = {OUT_PARKED};
    }
    kind_x_found: cross kind, found;
    kind_x_outcome: cross kind, outcome;
  endgroup

  request_outcomes_cg request_outcomes = new;

  covergroup stash_outcomes_cg;
    outcome: coverpoint cover_stash_outcome {
      bins accept = {STASH_ACCEPT};
      bins decline = {STASH_DECLINE};
      bins drop = {STASH_DROP};
    }
    first_phase: coverpoint cover_stash_phase {
      bins none = {PHASE_NONE};
      bins pointer = {PHASE_POINTER};
      bins count = {PHASE_COUNT};
      bins recover = {PHASE_RECOVER};
    }
    outcome_x_first_phase: cross outcome, first_phase;
  endgroup

  stash_outcomes_cg stash_outcomes = new;

  initial sph_home_cover_config(int'(SF_WAYS), int'(NUM_BI_SLOTS));

  function automatic int agent_key(int agent, int id);
    return agent * 1024 + id;
  endfunction

  function automatic longint eviction_key(int agent, line_addr_t line);
    return longint'(line) * 64 + longint'(agent);
  endfunction

  function automatic bit is_writer(req_op_e op);
    return op inside {REQ_FETCH_OWNED, REQ_UPGRADE, REQ_ATOMIC};
  endfunction

  function automatic bit is_forward(snp_op_e op);
    return op inside {SNP_FWD_SHARED, SNP_FWD_OWNED};
  endfunction

  function automatic line_addr_t axi_line(logic [AXI_ADDR_W-1:0] address);
    return line_addr_t'(address >> LINE_OFFSET_W);
  endfunction

  function automatic bit request_open(int agent, line_addr_t line, req_op_e op, bit any_op);
    foreach (requests[key]) begin
      if ((agent < 0 || key / 1024 == agent) && requests[key].line == line && (any_op || requests[key].op == op)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit other_request_open(int agent, line_addr_t line);
    foreach (requests[key]) begin
      if (key / 1024 != agent && requests[key].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit writer_open_besides(int agent, line_addr_t line);
    foreach (requests[key]) begin
      if (key / 1024 != agent && is_writer(requests[key].op) && requests[key].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Open snoops of a line: to one agent (or any with -1), of one op group
  function automatic bit snoop_open(int agent, line_addr_t line, bit forwards_only);
    foreach (snoops[key]) begin
      if ((agent < 0 || key / 1024 == agent) && snoops[key].line == line &&
          (!forwards_only || is_forward(snoops[key].op))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit forward_open_besides(int agent, line_addr_t line);
    foreach (snoops[key]) begin
      if (key / 1024 != agent && snoops[key].line == line && is_forward(snoops[key].op)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit snoop_of_kind_open(line_addr_t line, snp_op_e op);
    foreach (snoops[key]) begin
      if (snoops[key].line == line && snoops[key].op == op) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit slot_snoop_open(int agent, line_addr_t line);
    foreach (snoops[key]) begin
      if ((agent < 0 || key / 1024 == agent) && hid_is_slot(hid_t'(key % 1024)) && snoops[key].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned busy_slots();
    bit busy[NUM_BI_SLOTS];
    int unsigned count = 0;
    foreach (busy[s]) busy[s] = 1'b0;
    foreach (snoops[key]) begin
      if (hid_is_slot(hid_t'(key % 1024))) busy[key % 1024 - SLOT_HID_BASE] = 1'b1;
    end
    foreach (busy[s]) count += busy[s];
    return count;
  endfunction

  function automatic bit slice_idle();
    return requests.num() == 0 && evictions.num() == 0 && snoops.num() == 0 && writes_open == 0;
  endfunction

  function automatic void close_eviction(int agent, line_addr_t line);
    evictions.delete(eviction_key(agent, line));
  endfunction

  function automatic void clear_all();
    requests.delete();
    evictions.delete();
    snoops.delete();
    done_ack_line.delete();
    recover_pending.delete();
    fresh_request.delete();
    kill_all_count.delete();
    kill_all_line.delete();
    kill_all_last.delete();
    io_open.delete();
    last_retry.delete();
    target_snooped.delete();
    foreach (io_writes[id]) io_writes[id].delete();
    foreach (io_reads[id]) io_reads[id].delete();
    foreach (read_open[id]) begin
      read_open[id] = 1'b0;
      read_forwarded[id] = 1'b0;
      read_started[id] = 1'b0;
      write_open[id] = 1'b0;
    end
    writes_open = 0;
    retries_sent = 0;
    grants_sent = 0;
    latency_armed = 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // A reset that cuts off open transactions shows in the first cycle after it
      if (requests.num() != 0 || snoops.num() != 0 || evictions.num() != 0) reset_with_traffic = 1'b1;
      clear_all();
      cycle = 0;
      snoop_credits <= 0;
      zero_credit_cycles <= 0;
      since_starved_credit <= 2;
      data_credits = 0;
      short_data_cycles = 0;
      since_data_credit = RESUME_CYCLES;
      data_last_beat = 1'b0;
      model_events = 0;
      {evict_crosses_forward, upgrade_lost_becomes_miss, flush_crosses_snoop, snoop_meets_pending_request,
       spec_read_after_dirty_forward, atomic_line_modified_elsewhere, back_invalidation_races_upgrade,
       recover_with_pending_writer, snoop_credits_exhausted} <= '0;
      {request_meets_victim, flush_after_spec_read, answer_held_until_drop_ack, broadcast_outlives_completion,
       unsnooped_evict_during_forward, atomic_by_modified_holder, lookup_parked_for_slot, miss_in_busy_set,
       single_error_logged, reset_under_traffic, request_refused, spec_read_within_3, first_snoop_within_6,
       memory_writes_loaded, read_data_interleaved, data_link_back_to_back, forward_done_after_exclusive,
       request_waited_on_busy_line, recover_in_retired_set, eviction_during_recover, recover_upgrader_filled,
       io_served_while_grants_owed, error_log_overflow, kill_all_to_every_agent, io_accesses_share_line,
       evict_before_forward_done, evict_before_lookup, upgrade_from_owner, recover_dirty_written,
       grant_soon_after_retry, forward_names_tracker, forward_names_done_ack, done_ack_while_write_open,
       fill_after_data_credit_stall, stash_after_target_answer, stash_bresp_before_answer} <= '0;
    end else begin
      line_addr_t line;
      int key;
      int op;
      int found;
      int outcome;

      cycle++;
      {evict_crosses_forward, flush_crosses_snoop, snoop_meets_pending_request, spec_read_after_dirty_forward,
       back_invalidation_races_upgrade, recover_with_pending_writer, snoop_credits_exhausted} <= '0;
      {request_meets_victim, flush_after_spec_read, answer_held_until_drop_ack, broadcast_outlives_completion,
       unsnooped_evict_during_forward, single_error_logged, request_refused, spec_read_within_3,
       first_snoop_within_6, memory_writes_loaded, read_data_interleaved, data_link_back_to_back,
       forward_done_after_exclusive, request_waited_on_busy_line, eviction_during_recover,
       io_served_while_grants_owed, error_log_overflow, kill_all_to_every_agent, io_accesses_share_line,
       evict_before_forward_done, evict_before_lookup, grant_soon_after_retry, forward_names_tracker,
       forward_names_done_ack, done_ack_while_write_open, fill_after_data_credit_stall, stash_after_target_answer,
       stash_bresp_before_answer} <= '0;
      reset_under_traffic <= reset_with_traffic;
      reset_with_traffic = 1'b0;

      // Reference model classifications and events
      while (sph_home_cover_sample(op, found, outcome) != 0) begin
        cover_kind = op;
        cover_found = found;
        cover_outcome = outcome;
        request_outcomes.sample();
      end
      while (sph_home_stash_sample(cover_stash_outcome, cover_stash_phase) != 0) stash_outcomes.sample();
      model_events = int'(sph_home_cover_events());
      upgrade_lost_becomes_miss <= model_events[EV_UPGRADE_LOST];
      upgrade_from_owner <= model_events[EV_UPGRADE_FROM_OWNER];
      atomic_line_modified_elsewhere <= model_events[EV_ATOMIC_MODIFIED_ELSEWHERE];
      atomic_by_modified_holder <= model_events[EV_ATOMIC_MODIFIED_HOLDER];
      recover_upgrader_filled <= model_events[EV_RECOVER_UPGRADER];
      recover_dirty_written <= model_events[EV_RECOVER_DIRTY_FILL];
      recover_in_retired_set <= model_events[EV_RECOVER_RETIRED_SET];
      miss_in_busy_set <= model_events[EV_MISS_IN_BUSY_SET];
      lookup_parked_for_slot <= model_events[EV_PARKED_FOR_SLOT];

      // Requests and drops
      if (req_valid_i) begin
        line = req_flit_i.line;
        if (req_flit_i.op == REQ_DROP) begin
          if (snoop_open(int'(req_flit_i.src), line, 1'b1)) evict_crosses_forward <= 1'b1;
          if (forward_open_besides(int'(req_flit_i.src), line) && !snoop_open(int'(req_flit_i.src), line, 1'b0)) begin
            unsnooped_evict_during_forward <= 1'b1;
          end
          if (slot_snoop_open(-1, line)) request_meets_victim <= 1'b1;
          if (fresh_request.exists(line) && cycle - fresh_request[line] inside {[1 : LOOKUP_WINDOW]}) begin
            evict_before_lookup <= 1'b1;
          end
          foreach (snoops[k]) begin
            if (k / 1024 == int'(req_flit_i.src) && snoops[k].line == line && is_forward(snoops[k].op)) begin
              snoops[k].evict_crossed = 1'b1;
            end
          end
          evictions[eviction_key(int'(req_flit_i.src), line)] = '{flush: 1'b0, arrival: cycle};
        end else if (req_flit_i.op inside {REQ_FETCH_SHARED, REQ_FETCH_OWNED, REQ_UPGRADE, REQ_ATOMIC}) begin
          if (req_flit_i.op == REQ_UPGRADE && slot_snoop_open(int'(req_flit_i.src), line)) begin
            back_invalidation_races_upgrade <= 1'b1;
          end
          if (is_writer(req_flit_i.op) && recover_pending.exists(line) &&
              snoop_of_kind_open(line, SNP_RECOVER)) begin
            recover_with_pending_writer <= 1'b1;
          end
          if (slot_snoop_open(-1, line)) request_meets_victim <= 1'b1;
          if (slice_idle()) begin
            latency_line = line;
            latency_start = cycle;
            latency_armed = 1'b1;
          end
          if (!request_open(-1, line, req_flit_i.op, 1'b1) && !snoop_open(-1, line, 1'b0)) begin
            fresh_request[line] = cycle;
          end
          requests[agent_key(int'(req_flit_i.src), int'(req_flit_i.txn))] =
              '{op: req_flit_i.op, line: line, arrival: cycle,
                waited: other_request_open(int'(req_flit_i.src), line)};
        end
      end

      // Snoops
      if (snp_valid_o) begin
        line = snp_flit_o.line;
        key = agent_key(int'(snp_flit_o.dst), int'(snp_flit_o.hid));
        if (is_forward(snp_flit_o.op) && evictions.exists(eviction_key(int'(snp_flit_o.dst), line))) begin
          evict_crosses_forward <= 1'b1;
        end
        if (evictions.exists(eviction_key(int'(snp_flit_o.dst), line)) &&
            evictions[eviction_key(int'(snp_flit_o.dst), line)].flush) begin
          flush_crosses_snoop <= 1'b1;
        end
        if (request_open(int'(snp_flit_o.dst), line, REQ_FETCH_SHARED, 1'b1)) snoop_meets_pending_request <= 1'b1;
        if (hid_is_slot(snp_flit_o.hid) && request_open(int'(snp_flit_o.dst), line, REQ_UPGRADE, 1'b0)) begin
          back_invalidation_races_upgrade <= 1'b1;
        end
        if (snp_flit_o.op == SNP_RECOVER) recover_pending[line] = 1'b1;
        if (is_forward(snp_flit_o.op)) begin
          done_ack_line[agent_key(int'(snp_flit_o.requester), int'(snp_flit_o.ack_hid))] = line;
          if (snp_flit_o.ack_hid == snp_flit_o.hid) forward_names_tracker <= 1'b1;
          if (hid_is_done_ack(snp_flit_o.ack_hid)) forward_names_done_ack <= 1'b1;
        end
        if (snp_flit_o.op == SNP_KILL_ALL) begin
          if (!kill_all_count.exists(int'(snp_flit_o.hid)) || kill_all_line[int'(snp_flit_o.hid)] != line ||
              cycle - kill_all_last[int'(snp_flit_o.hid)] > BROADCAST_GAP) begin
            kill_all_count[int'(snp_flit_o.hid)] = 0;
          end
          kill_all_count[int'(snp_flit_o.hid)]++;
          kill_all_line[int'(snp_flit_o.hid)] = line;
          kill_all_last[int'(snp_flit_o.hid)] = cycle;
          if (kill_all_count[int'(snp_flit_o.hid)] == NUM_AGENTS - 1) kill_all_to_every_agent <= 1'b1;
        end
        if (latency_armed && line == latency_line && cycle - latency_start <= 6) first_snoop_within_6 <= 1'b1;
        if (snp_flit_o.op == SNP_STASH) begin
          if (target_snooped.exists(key) && target_snooped[key] == line) stash_after_target_answer <= 1'b1;
          target_snooped.delete(key);
        end else if (hid_is_tracker(snp_flit_o.hid)) begin
          target_snooped[key] = line;
        end
        snoops[key] = '{op: snp_flit_o.op, line: line, requester: int'(snp_flit_o.requester),
                        requester_txn: int'(snp_flit_o.requester_txn), evict_crossed: 1'b0};
      end

      // Answers and done-acks
      if (rsp_in_valid_i) begin
        key = agent_key(int'(rsp_in_flit_i.src), int'(rsp_in_flit_i.hid));
        if (rsp_in_flit_i.op == RIN_DONE_ACK) begin
          if (done_ack_line.exists(key)) begin
            foreach (write_open[id]) begin
              if (write_open[id] && write_line[id] == done_ack_line[key]) done_ack_while_write_open <= 1'b1;
            end
            done_ack_line.delete(key);
          end
        end else begin
          if (rsp_in_flit_i.op == RIN_FWD_DONE) begin
            if (rsp_in_flit_i.state == ST_S) forward_done_after_exclusive <= 1'b1;
            if (snoops.exists(key)) begin
              int request_key = agent_key(snoops[key].requester, snoops[key].requester_txn);
              // Forwarded data never passes the slice, so the forward-done closes the request
              if (requests.exists(request_key)) begin
                if (requests[request_key].waited) request_waited_on_busy_line <= 1'b1;
                requests.delete(request_key);
              end
              if (snoops[key].evict_crossed) evict_before_forward_done <= 1'b1;
            end
            if (hid_is_tracker(rsp_in_flit_i.hid) && rsp_in_flit_i.state == ST_O &&
                read_open[AXI_ID_W'(rsp_in_flit_i.hid)]) begin
              read_forwarded[AXI_ID_W'(rsp_in_flit_i.hid)] = 1'b1;
            end
          end
          snoops.delete(key);
        end
      end

      // Snoop-data and flushes, at beat 0
      if (dat_in_valid_i && !dat_in_flit_i.beat) begin
        line = dat_in_flit_i.line;
        if (dat_in_flit_i.op == DIN_SNOOP_DATA) begin
          snoops.delete(agent_key(int'(dat_in_flit_i.src), int'(dat_in_flit_i.hid)));
        end else begin
          if (snoop_open(int'(dat_in_flit_i.src), line, 1'b0)) flush_crosses_snoop <= 1'b1;
          if (snoop_open(int'(dat_in_flit_i.src), line, 1'b1)) evict_crosses_forward <= 1'b1;
          if (forward_open_besides(int'(dat_in_flit_i.src), line) &&
              !snoop_open(int'(dat_in_flit_i.src), line, 1'b0)) begin
            unsnooped_evict_during_forward <= 1'b1;
          end
          if (slot_snoop_open(-1, line)) request_meets_victim <= 1'b1;
          if (fresh_request.exists(line) && cycle - fresh_request[line] inside {[1 : LOOKUP_WINDOW]}) begin
            evict_before_lookup <= 1'b1;
          end
          foreach (read_open[id]) begin
            if (read_open[id] && read_line[id] == line && request_open(-1, line, REQ_FETCH_SHARED, 1'b1)) begin
              flush_after_spec_read <= 1'b1;
            end
          end
          foreach (snoops[k]) begin
            if (k / 1024 == int'(dat_in_flit_i.src) && snoops[k].line == line && is_forward(snoops[k].op)) begin
              snoops[k].evict_crossed = 1'b1;
            end
          end
          evictions[eviction_key(int'(dat_in_flit_i.src), line)] = '{flush: 1'b1, arrival: cycle};
        end
      end

      // Responses from the slice
      if (rsp_out_valid_o) begin
        line = rsp_out_flit_o.line;
        case (rsp_out_flit_o.op)
          ROUT_DROP_ACK: begin
            if (snoop_open(int'(rsp_out_flit_o.dst), line, 1'b0)) answer_held_until_drop_ack <= 1'b1;
            if (snoop_of_kind_open(line, SNP_RECOVER)) eviction_during_recover <= 1'b1;
            close_eviction(int'(rsp_out_flit_o.dst), line);
          end
          ROUT_RETRY: begin
            retries_sent++;
            last_retry[int'(rsp_out_flit_o.dst)] = cycle;
            request_refused <= 1'b1;
            requests.delete(agent_key(int'(rsp_out_flit_o.dst), int'(rsp_out_flit_o.txn)));
          end
          ROUT_RESEND: begin
            grants_sent++;
            if (last_retry.exists(int'(rsp_out_flit_o.dst)) &&
                cycle - last_retry[int'(rsp_out_flit_o.dst)] <= RETRY_GRANT_WINDOW) begin
              grant_soon_after_retry <= 1'b1;
            end
          end
          ROUT_UPGRADED: ;
          default: ;
        endcase
      end

      // Completions from the slice: upgraded, fill and atomic-old
      if ((rsp_out_valid_o && rsp_out_flit_o.op == ROUT_UPGRADED) || (dat_out_valid_o && !dat_out_flit_o.beat)) begin
        int dst;
        int txn;
        int hid;
        if (rsp_out_valid_o && rsp_out_flit_o.op == ROUT_UPGRADED) begin
          dst = int'(rsp_out_flit_o.dst);
          txn = int'(rsp_out_flit_o.txn);
          hid = int'(rsp_out_flit_o.hid);
          line = rsp_out_flit_o.line;
        end else begin
          dst = int'(dat_out_flit_o.dst);
          txn = int'(dat_out_flit_o.txn);
          hid = int'(dat_out_flit_o.hid);
          line = dat_out_flit_o.line;
        end
        done_ack_line[agent_key(dst, hid)] = line;
        if (snoop_of_kind_open(line, SNP_KILL_ALL)) broadcast_outlives_completion <= 1'b1;
        if (recover_pending.exists(line)) begin
          if (writer_open_besides(dst, line)) recover_with_pending_writer <= 1'b1;
          recover_pending.delete(line);
        end
        key = agent_key(dst, txn);
        if (requests.exists(key)) begin
          if (requests[key].waited) request_waited_on_busy_line <= 1'b1;
          requests.delete(key);
        end
        fresh_request.delete(line);
      end

      // Outbound data link: back to back packets and fills after a credit stall
      if (dat_out_valid_o && !dat_out_flit_o.beat && data_last_beat) data_link_back_to_back <= 1'b1;
      data_last_beat = dat_out_valid_o && dat_out_flit_o.beat;
      if (dat_out_valid_o && !dat_out_flit_o.beat && since_data_credit < RESUME_CYCLES) begin
        fill_after_data_credit_stall <= 1'b1;
      end
      if (dat_out_credit_i && data_credits == 1 && short_data_cycles >= STARVED_CYCLES) begin
        since_data_credit = 0;
      end else if (since_data_credit < RESUME_CYCLES) begin
        since_data_credit++;
      end
      short_data_cycles = (data_credits < 2) ? short_data_cycles + 1 : 0;
      data_credits = data_credits + int'(dat_out_credit_i) - int'(dat_out_valid_o);

      // Memory reads
      if (m_axi_arvalid_o) begin
        if (latency_armed && axi_line(m_axi_araddr_o) == latency_line && cycle - latency_start <= 3) begin
          spec_read_within_3 <= 1'b1;
        end
      end
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        read_open[m_axi_arid_o] = 1'b1;
        read_forwarded[m_axi_arid_o] = 1'b0;
        read_started[m_axi_arid_o] = 1'b0;
        read_line[m_axi_arid_o] = axi_line(m_axi_araddr_o);
      end
      if (m_axi_rvalid_i && m_axi_rready_o) begin
        foreach (read_started[id]) begin
          if (read_started[id] && id != int'(m_axi_rid_i)) read_data_interleaved <= 1'b1;
        end
        read_started[m_axi_rid_i] = !m_axi_rlast_i;
        if (m_axi_rlast_i) begin
          if (read_forwarded[m_axi_rid_i]) spec_read_after_dirty_forward <= 1'b1;
          read_open[m_axi_rid_i] = 1'b0;
          read_forwarded[m_axi_rid_i] = 1'b0;
        end
      end

      // Memory writes
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        write_open[m_axi_awid_o] = 1'b1;
        write_line[m_axi_awid_o] = axi_line(m_axi_awaddr_o);
        writes_open++;
      end
      if (m_axi_bvalid_i && m_axi_bready_o && write_open[m_axi_bid_i]) begin
        write_open[m_axi_bid_i] = 1'b0;
        writes_open--;
      end
      if (writes_open >= LOADED_WRITES) memory_writes_loaded <= 1'b1;

      // I/O accesses
      if (s_axi_awvalid_i && s_axi_awready_o) begin
        line = axi_line(s_axi_awaddr_i);
        io_writes[s_axi_awid_i].push_back(line);
        io_open[line] = io_open.exists(line) ? io_open[line] + 1 : 1;
        if (io_open[line] >= 2) io_accesses_share_line <= 1'b1;
      end
      if (s_axi_arvalid_i && s_axi_arready_o) begin
        line = axi_line(s_axi_araddr_i);
        io_reads[s_axi_arid_i].push_back(line);
        io_open[line] = io_open.exists(line) ? io_open[line] + 1 : 1;
        if (io_open[line] >= 2) io_accesses_share_line <= 1'b1;
      end
      if (s_axi_bvalid_o && s_axi_bready_i && io_writes[s_axi_bid_o].size() != 0) begin
        line = io_writes[s_axi_bid_o].pop_front();
        if (snoop_of_kind_open(line, SNP_STASH)) stash_bresp_before_answer <= 1'b1;
        if (io_open.exists(line) && io_open[line] > 0) io_open[line]--;
        if (retries_sent > grants_sent) io_served_while_grants_owed <= 1'b1;
      end
      if (s_axi_rvalid_o && s_axi_rready_i && s_axi_rlast_o && io_reads[s_axi_rid_o].size() != 0) begin
        line = io_reads[s_axi_rid_o].pop_front();
        if (io_open.exists(line) && io_open[line] > 0) io_open[line]--;
        if (retries_sent > grants_sent) io_served_while_grants_owed <= 1'b1;
      end

      // Error log reads
      if (apb_psel_i && apb_penable_i && apb_pready_o && !apb_pwrite_i) begin
        if (apb_paddr_i == ERR_REC0_ADDR && apb_prdata_o[31] && apb_prdata_o[3:0] == 4'(ERR_SF_SINGLE)) begin
          single_error_logged <= 1'b1;
        end
        if (apb_paddr_i == ERR_LOG_STATUS_ADDR && apb_prdata_o[31:16] != 0) error_log_overflow <= 1'b1;
      end

      // A snoop that leaves in the first cycle after a credit returns to a link
      // that sat at zero credits was waiting for that credit
      snoop_credits <= snoop_credits + int'(snp_credit_i) - int'(snp_valid_o);
      zero_credit_cycles <= (snoop_credits == 0) ? zero_credit_cycles + 1 : 0;
      if (snp_credit_i && snoop_credits == 0 && zero_credit_cycles >= STARVED_CYCLES) begin
        since_starved_credit <= 0;
      end else if (since_starved_credit < 2) begin
        since_starved_credit <= since_starved_credit + 1;
      end
      if (snp_valid_o && since_starved_credit == 0) snoop_credits_exhausted <= 1'b1;

      if (cycle - latency_start > 6) latency_armed = 1'b0;
    end
  end

  evict_crosses_forward_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evict_crosses_forward);
  upgrade_lost_becomes_miss_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) upgrade_lost_becomes_miss);
  flush_crosses_snoop_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) flush_crosses_snoop);
  snoop_meets_pending_request_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) snoop_meets_pending_request);
  spec_read_after_dirty_forward_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) spec_read_after_dirty_forward);
  atomic_line_modified_elsewhere_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) atomic_line_modified_elsewhere);
  back_invalidation_races_upgrade_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) back_invalidation_races_upgrade);
  recover_with_pending_writer_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) recover_with_pending_writer);
  snoop_credits_exhausted_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) snoop_credits_exhausted);
  request_meets_victim_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) request_meets_victim);
  flush_after_spec_read_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) flush_after_spec_read);
  answer_held_until_drop_ack_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) answer_held_until_drop_ack);
  broadcast_outlives_completion_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) broadcast_outlives_completion);
  unsnooped_evict_during_forward_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) unsnooped_evict_during_forward);
  atomic_by_modified_holder_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) atomic_by_modified_holder);
  lookup_parked_for_slot_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) lookup_parked_for_slot);
  miss_in_busy_set_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) miss_in_busy_set);
  single_error_logged_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) single_error_logged);
  reset_under_traffic_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) reset_under_traffic);
  request_refused_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) request_refused);
  spec_read_within_3_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) spec_read_within_3);
  first_snoop_within_6_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) first_snoop_within_6);
  memory_writes_loaded_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) memory_writes_loaded);
  read_data_interleaved_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) read_data_interleaved);
  data_link_back_to_back_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) data_link_back_to_back);
  forward_done_after_exclusive_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) forward_done_after_exclusive);
  request_waited_on_busy_line_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) request_waited_on_busy_line);
  recover_in_retired_set_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) recover_in_retired_set);
  eviction_during_recover_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) eviction_during_recover);
  recover_upgrader_filled_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) recover_upgrader_filled);
  io_served_while_grants_owed_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) io_served_while_grants_owed);
  error_log_overflow_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) error_log_overflow);
  kill_all_to_every_agent_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) kill_all_to_every_agent);
  io_accesses_share_line_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) io_accesses_share_line);
  evict_before_forward_done_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evict_before_forward_done);
  evict_before_lookup_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) evict_before_lookup);
  upgrade_from_owner_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) upgrade_from_owner);
  recover_dirty_written_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) recover_dirty_written);
  grant_soon_after_retry_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) grant_soon_after_retry);
  forward_names_tracker_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) forward_names_tracker);
  forward_names_done_ack_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) forward_names_done_ack);
  done_ack_while_write_open_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) done_ack_while_write_open);
  fill_after_data_credit_stall_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) fill_after_data_credit_stall);
  park_full_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) park_full);
  park_entry_kept_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) park_entry_kept);
  park_write_into_head_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) park_write_into_head);
  stash_after_target_answer_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) stash_after_target_answer);
  stash_bresp_before_answer_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) stash_bresp_before_answer);
  bridge_turn_against_park_c : cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) bridge_turn_against_park);

endmodule

bind sph_top sph_tb_cover u_cover (.*);
