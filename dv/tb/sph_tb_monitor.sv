// Transaction checks at the home's ports
module sph_tb_monitor
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_tb_pkg::*;
  import sph_tb_agent_pkg::sph_home_config;
  import sph_tb_agent_pkg::sph_home_tick;
  import sph_tb_agent_pkg::sph_home_request;
  import sph_tb_agent_pkg::sph_home_evict;
  import sph_tb_agent_pkg::sph_home_drop_ack;
  import sph_tb_agent_pkg::sph_home_snoop;
  import sph_tb_agent_pkg::sph_home_answer;
  import sph_tb_agent_pkg::sph_home_completion;
  import sph_tb_agent_pkg::sph_home_done_ack;
  import sph_tb_agent_pkg::sph_home_stash_snoop;
  import sph_tb_agent_pkg::sph_home_stash_answer;
  import sph_tb_agent_pkg::sph_home_stash_fill;
  import sph_tb_agent_pkg::sph_home_stash_done;
#(
    parameter int unsigned NUM_PORTS = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic junk_i,

    input logic          req_valid_i,
    input req_flit_t     req_flit_i,
    input logic          snp_valid_i,
    input snp_flit_t     snp_flit_i,
    input logic          rsp_in_valid_i,
    input rsp_in_flit_t  rsp_in_flit_i,
    input logic          rsp_out_valid_i,
    input rsp_out_flit_t rsp_out_flit_i,
    input logic          dat_in_valid_i,
    input dat_in_flit_t  dat_in_flit_i,
    input logic          dat_out_valid_i,
    input dat_out_flit_t dat_out_flit_i,

    input logic                  arvalid_i,
    input logic [AXI_ADDR_W-1:0] araddr_i,

    input logic          [NUM_PORTS-1:0] agent_fwd_valid_i,
    input logic          [NUM_PORTS-1:0] agent_fwd_ready_i,
    input dat_out_flit_t [NUM_PORTS-1:0] agent_fwd_flit_i,
    input logic          [NUM_PORTS-1:0] agent_rsp_valid_i,
    input rsp_out_flit_t [NUM_PORTS-1:0] agent_rsp_flit_i
);

  localparam longint JUNK_LINE = 64'h3ff_ffff_0000;

  typedef struct {
    int     agent;
    int     op;
    longint line;
    longint first_arrival;
    longint last_arrival;
    int     retries;
    bit     completed;
    longint completion;
    int     hid;
    longint served_before;
  } request_t;

  typedef struct {
    int     dst;
    int     hid;
    int     op;
    int     holder_answers;
    int     answers;
    int     snoops;
    longint cycle;
  } completion_t;

  longint cycle;
  bit     trace = 1'b0;
  bit     grant_check = 1'b1;

  request_t requests[int];
  int       request_of_hid[int];
  longint   evictions[longint];
  int       snoops_open[int];
  longint   served[longint];

  // Cycles in which a partner withheld packets or credits, taken at each
  // arrival, because they do not count toward the completion bound
  longint   withheld_cycles;
  longint   withheld_at_arrival[int];
  longint   withheld_at_eviction[longint];

  // Answers sent unasked on purpose by a test, by agent and home id, which
  // the books of snoops and completions leave out
  int       strays_expected[int];

  // Knobs
  longint completion_bound = 10000;
  bit     hammer_check = 1'b0;
  // Requests that may be served ahead of one; the I/O port counts as one more requester
  longint hammer_limit = NUM_PORTS - 1;
  longint watch_line = -1;

  // Counters
  int unsigned requests_seen;
  int unsigned retries_seen;
  int unsigned grants_seen;
  int unsigned done_acks;
  int unsigned snoops_seen;
  int unsigned grants_before_retry;
  int unsigned max_served_ahead;
  int unsigned max_retries;
  int unsigned in_home;
  longint      occupancy_sum;
  longint      occupancy_samples;
  longint      service_sum;
  longint      service_count;
  int unsigned window_retries;
  int unsigned snoop_op_count[8];
  int unsigned grants_delivered[NUM_PORTS];
  int unsigned retries_to[NUM_PORTS];
  int unsigned grants_to[NUM_PORTS];
  int unsigned retries_delivered[NUM_PORTS];

  // Latency of the first request of each line after clear_latency
  longint latency_request[longint];
  longint latency_first[longint];
  longint latency_ar[longint];
  longint latency_snoop[longint];
  bit     latency_on = 1'b0;

  // Snoops and answers of the watched line
  int unsigned watch_snoops[8];
  int          watch_targets[int][$];
  int          watch_holder_answers[int];
  int          watch_answers[int];
  completion_t watch_completions[$];

  // Version carried by the latest flush of each line
  longint      flush_version[longint];

  // Stashes: snoops waiting for their answer by agent and home id, accepted
  // stashes waiting for their fill by agent and line, and fills waiting for
  // their done-ack by agent and the fill's home id
  longint      stash_open[int];
  int          stash_accepted[longint];
  longint      stash_filled[int];
  int unsigned stash_snoops;
  int unsigned stash_accepts;
  int unsigned stash_declines;
  int unsigned stash_fills;
  int unsigned stash_done_acks;
  // Cycle of the latest stash snoop, answer and fill (beat 0) of each line
  longint      stash_snoop_cycle[longint];
  longint      stash_answer_cycle[longint];
  longint      stash_fill_cycle[longint];

  function automatic int request_key(int agent, int txn);
    return agent * 256 + txn;
  endfunction

  function automatic int hid_key(int agent, int hid);
    return agent * 1024 + hid;
  endfunction

  function automatic longint eviction_key(int agent, longint line);
    return line * 64 + longint'(agent);
  endfunction

  function automatic longint withheld_since_arrival(int key);
    return withheld_at_arrival.exists(key) ? withheld_cycles - withheld_at_arrival[key] : 0;
  endfunction

  function automatic longint withheld_since_eviction(longint key);
    return withheld_at_eviction.exists(key) ? withheld_cycles - withheld_at_eviction[key] : 0;
  endfunction

  function automatic void expect_stray(int agent, int hid);
    int key = hid_key(agent, hid);
    if (!strays_expected.exists(key)) strays_expected[key] = 0;
    strays_expected[key]++;
  endfunction

  function automatic void take_stray(int key);
    strays_expected[key]--;
    if (strays_expected[key] == 0) strays_expected.delete(key);
  endfunction

  function automatic void clear_latency();
    latency_request.delete();
    latency_first.delete();
    latency_ar.delete();
    latency_snoop.delete();
  endfunction

  function automatic void clear_watch(longint line);
    watch_line = line;
    for (int o = 0; o < 8; o++) watch_snoops[o] = 0;
    watch_targets.delete();
    watch_holder_answers.delete();
    watch_answers.delete();
    watch_completions.delete();
  endfunction

  function automatic void start_occupancy();
    occupancy_sum = 0;
    occupancy_samples = 0;
    done_acks = 0;
    service_sum = 0;
    service_count = 0;
    window_retries = 0;
  endfunction

  function automatic void reset_state();
    requests.delete();
    request_of_hid.delete();
    evictions.delete();
    snoops_open.delete();
    served.delete();
    withheld_at_arrival.delete();
    withheld_at_eviction.delete();
    strays_expected.delete();
    stash_open.delete();
    stash_accepted.delete();
    stash_filled.delete();
    clear_latency();
    in_home = 0;
    for (int a = 0; a < NUM_PORTS; a++) begin
      grants_delivered[a] = 0;
      retries_delivered[a] = 0;
      retries_to[a] = 0;
      grants_to[a] = 0;
    end
  endfunction

  function automatic int open_snoops(int agent);
    int count = 0;
    foreach (snoops_open[key]) begin
      if (agent < 0 || key / 1024 == agent) count += snoops_open[key];
    end
    return count;
  endfunction

  // Requests on a line that hold a tracker or wait for one in the slice
  function automatic int open_on_line(longint line);
    int count = 0;
    foreach (requests[key]) begin
      if (requests[key].line == line &&
          !(requests[key].retries > 0 && requests[key].last_arrival == requests[key].first_arrival)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Requests on a line that have not had their completion yet
  function automatic int uncompleted_on_line(longint line);
    int count = 0;
    foreach (requests[key]) begin
      if (requests[key].line == line && !requests[key].completed) count++;
    end
    return count;
  endfunction

  // Open transactions, printed and counted
  function automatic int report_open();
    int count = 0;
    foreach (requests[key]) begin
      $display("monitor: open request agent %0d txn %0d op %0d line 0x%0h, arrived %0d, completed %0d",
               requests[key].agent, key % 256, requests[key].op, requests[key].line,
               requests[key].first_arrival, requests[key].completed);
      count++;
    end
    foreach (evictions[key]) begin
      $display("monitor: open eviction agent %0d line 0x%0h since %0d", key % 64, key / 64,
               evictions[key]);
      count++;
    end
    for (int a = 0; a < NUM_PORTS; a++) begin
      if (grant_check && grants_to[a] != retries_to[a]) begin
        $display("monitor: agent %0d got %0d retries and %0d resend grants", a, retries_to[a], grants_to[a]);
        count++;
      end
    end
    foreach (snoops_open[key]) begin
      if (snoops_open[key] != 0) begin
        $display("monitor: %0d snoop(s) unanswered by agent %0d for hid %0d", snoops_open[key],
                 key / 1024, key % 1024);
        count++;
      end
    end
    foreach (stash_accepted[key]) begin
      $display("monitor: stash of line 0x%0h accepted by agent %0d, no fill yet", key / 64, key % 64);
      count++;
    end
    foreach (stash_filled[key]) begin
      $display("monitor: stash fill of line 0x%0h to agent %0d (hid %0d) without its done-ack", stash_filled[key],
               key / 1024, key % 1024);
      count++;
    end
    return count;
  endfunction

  function automatic bit stash_snoop_open(int agent, longint line);
    foreach (stash_open[key]) begin
      if (key / 1024 == agent && stash_open[key] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A stash snoop goes to an agent that owes its home id no other answer
  function automatic void stash_snoop(int agent, int hid, longint line);
    int key = hid_key(agent, hid);
    int access;
    if (snoops_open.exists(key) && snoops_open[key] != 0) begin
      $error("monitor: stash snoop to agent %0d line 0x%0h from hid %0d before the agent's answer to that hid",
             agent, line, hid);
    end
    if (stash_open.exists(key) || stash_accepted.exists(eviction_key(agent, line))) begin
      $error("monitor: second stash snoop to agent %0d line 0x%0h before the first one ended", agent, line);
    end
    stash_open[key] = line;
    stash_snoops++;
    stash_snoop_cycle[line] = cycle;
    access = sph_home_stash_snoop(agent, hid, line);
  endfunction

  // Stash-accept or decline (snoop-ack I), one per stash snoop
  function automatic void stash_answer(int agent, int hid, bit accepted, state_e state);
    int key = hid_key(agent, hid);
    longint line;
    if (!stash_open.exists(key)) begin
      $error("monitor: stash-accept from agent %0d hid %0d without a stash snoop", agent, hid);
      return;
    end
    line = stash_open[key];
    stash_open.delete(key);
    if (snoops_open.exists(key) && snoops_open[key] > 0) snoops_open[key]--;
    if (snoops_open.exists(key) && snoops_open[key] == 0) snoops_open.delete(key);
    if (state != ST_I) begin
      $error("monitor: agent %0d answered the stash snoop of line 0x%0h with state %s", agent, line, state.name());
    end
    if (accepted) begin
      stash_accepts++;
      stash_accepted[eviction_key(agent, line)] = hid;
    end else begin
      stash_declines++;
    end
    stash_answer_cycle[line] = cycle;
    if (watch_targets.exists(hid)) begin
      if (!watch_answers.exists(hid)) begin
        watch_answers[hid] = 0;
        watch_holder_answers[hid] = 0;
      end
      watch_answers[hid]++;
    end
    sph_home_stash_answer(agent, hid, int'(accepted), int'(state));
  endfunction

  // A fill to an agent that has accepted a stash of its line is the stash fill
  function automatic bit stash_fill(dat_out_flit_t flit);
    longint line = longint'(flit.line);
    longint key = eviction_key(int'(flit.dst), line);
    if (flit.op != DOUT_FILL) return 1'b0;
    if (!stash_accepted.exists(key)) begin
      if (stash_snoop_open(int'(flit.dst), line)) begin
        $error("monitor: fill of line 0x%0h to agent %0d before its answer to the stash snoop", line, flit.dst);
      end
      return 1'b0;
    end
    stash_accepted.delete(key);
    if (flit.txn != '0 || flit.state != ST_E) begin
      $error("monitor: stash fill of line 0x%0h to agent %0d with txn %0d in %s, expected txn 0 in E", line,
             flit.dst, flit.txn, flit.state.name());
    end
    stash_filled[hid_key(int'(flit.dst), int'(flit.hid))] = line;
    stash_fills++;
    stash_fill_cycle[line] = cycle;
    sph_home_stash_fill(int'(flit.dst), int'(flit.hid), line);
    return 1'b1;
  endfunction

  function automatic void completion(int agent, int txn, int hid, longint line, int op, state_e state);
    int key;
    completion_t record;
    key = request_key(agent, txn);
    if (!requests.exists(key)) begin
      $error("monitor: completion to agent %0d txn %0d line 0x%0h without a request", agent, txn, line);
      return;
    end
    if (requests[key].completed) begin
      $error("monitor: second completion to agent %0d txn %0d line 0x%0h", agent, txn, line);
    end
    if (requests[key].line != line) begin
      $error("monitor: completion to agent %0d txn %0d for line 0x%0h, request was for 0x%0h",
             agent, txn, line, requests[key].line);
    end
    requests[key].completed = 1'b1;
    requests[key].completion = cycle;
    case (op)
      int'(DOUT_FILL): sph_home_completion(agent, txn, 0, int'(state), line);
      int'(DOUT_ATOMIC_OLD): sph_home_completion(agent, txn, 3, int'(state), line);
      int'(DOUT_FORWARD): sph_home_completion(agent, txn, 2, int'(state), line);
      default: sph_home_completion(agent, txn, 1, int'(ST_M), line);
    endcase
    if (requests[key].retries == 0) begin
      service_sum += cycle - requests[key].first_arrival;
      service_count++;
    end
    requests[key].hid = hid;
    request_of_hid[hid_key(agent, hid)] = key;

    // Arrival order on the line
    if (!served.exists(line)) served[line] = 0;
    if (served[line] - requests[key].served_before > longint'(max_served_ahead)) begin
      max_served_ahead = int'(served[line] - requests[key].served_before);
    end
    if (hammer_check && served[line] - requests[key].served_before > hammer_limit) begin
      $error("monitor: agent %0d line 0x%0h served after %0d later completions, limit %0d", agent,
             line, served[line] - requests[key].served_before, hammer_limit);
    end
    served[line]++;

    if (line == watch_line) begin
      record.dst = agent;
      record.hid = hid;
      record.op = op;
      record.holder_answers = watch_holder_answers.exists(hid) ? watch_holder_answers[hid] : 0;
      record.answers = watch_answers.exists(hid) ? watch_answers[hid] : 0;
      record.snoops = watch_targets.exists(hid) ? watch_targets[hid].size() : 0;
      record.cycle = cycle;
      watch_completions.push_back(record);
    end
  endfunction

  function automatic void print_events();
    if (req_valid_i) begin
      $display("%0d req  %s src %0d txn %0d resend %0d line 0x%0h%s", cycle, req_flit_i.op.name(),
               req_flit_i.src, req_flit_i.txn, req_flit_i.resend, req_flit_i.line, junk_i ? " (junk)" : "");
    end
    if (snp_valid_i) begin
      $display("%0d snp  %s dst %0d hid %0d line 0x%0h requester %0d", cycle, snp_flit_i.op.name(),
               snp_flit_i.dst, snp_flit_i.hid, snp_flit_i.line, snp_flit_i.requester);
    end
    if (rsp_in_valid_i) begin
      $display("%0d rin  %s src %0d hid %0d state %s", cycle, rsp_in_flit_i.op.name(), rsp_in_flit_i.src,
               rsp_in_flit_i.hid, rsp_in_flit_i.state.name());
    end
    if (rsp_out_valid_i) begin
      $display("%0d rout %s dst %0d txn %0d hid %0d line 0x%0h", cycle, rsp_out_flit_i.op.name(),
               rsp_out_flit_i.dst, rsp_out_flit_i.txn, rsp_out_flit_i.hid, rsp_out_flit_i.line);
    end
    if (dat_in_valid_i && dat_in_flit_i.beat == 1'b0) begin
      $display("%0d din  %s src %0d hid %0d state %s line 0x%0h version %0d", cycle,
               dat_in_flit_i.op.name(), dat_in_flit_i.src, dat_in_flit_i.hid, dat_in_flit_i.state.name(),
               dat_in_flit_i.line, dat_in_flit_i.data[63:0]);
    end
    if (dat_out_valid_i && dat_out_flit_i.beat == 1'b0) begin
      $display("%0d dout %s dst %0d txn %0d hid %0d state %s line 0x%0h version %0d", cycle,
               dat_out_flit_i.op.name(), dat_out_flit_i.dst, dat_out_flit_i.txn, dat_out_flit_i.hid,
               dat_out_flit_i.state.name(), dat_out_flit_i.line, dat_out_flit_i.data[63:0]);
    end
    if (arvalid_i) $display("%0d ar   line 0x%0h", cycle, araddr_i >> LINE_OFFSET_W);
    for (int a = 0; a < NUM_PORTS; a++) begin
      if (agent_fwd_valid_i[a] && agent_fwd_ready_i[a] && agent_fwd_flit_i[a].beat == 1'b0) begin
        $display("%0d fwd  src %0d dst %0d txn %0d hid %0d state %s line 0x%0h version %0d", cycle, a,
                 agent_fwd_flit_i[a].dst, agent_fwd_flit_i[a].txn, agent_fwd_flit_i[a].hid,
                 agent_fwd_flit_i[a].state.name(), agent_fwd_flit_i[a].line, agent_fwd_flit_i[a].data[63:0]);
      end
    end
  endfunction

  // An I/O access served on a line counts toward the arrival order like an agent's request
  function automatic void io_served(longint line);
    if (!served.exists(line)) served[line] = 0;
    served[line]++;
  endfunction

  function automatic longint served_on(longint line);
    return served.exists(line) ? served[line] : 0;
  endfunction

  // Snoop-ack, forward-done or snoop-data: exactly one per snoop
  function automatic void answer(int agent, int hid, int kind, state_e state);
    int key;
    key = hid_key(agent, hid);
    sph_home_answer(agent, hid, kind, int'(state));
    if (!snoops_open.exists(key) || snoops_open[key] == 0) begin
      $error("monitor: snoop answer from agent %0d hid %0d without a snoop", agent, hid);
    end else begin
      snoops_open[key]--;
      if (snoops_open[key] == 0) snoops_open.delete(key);
    end
    if (watch_targets.exists(hid)) begin
      if (!watch_answers.exists(hid)) begin
        watch_answers[hid] = 0;
        watch_holder_answers[hid] = 0;
      end
      watch_answers[hid]++;
      if (state != ST_I) watch_holder_answers[hid]++;
    end
  endfunction

  initial begin
    trace = $test$plusargs("TRACE");
    grant_check = !$test$plusargs("NO_GRANT_CHECK");
    cycle = 0;
    withheld_cycles = 0;
    requests_seen = 0;
    retries_seen = 0;
    grants_seen = 0;
    snoops_seen = 0;
    stash_snoops = 0;
    stash_accepts = 0;
    stash_declines = 0;
    stash_fills = 0;
    stash_done_acks = 0;
    grants_before_retry = 0;
    max_served_ahead = 0;
    max_retries = 0;
    for (int o = 0; o < 8; o++) snoop_op_count[o] = 0;
    sph_home_config(NUM_TRACKERS, SLOT_HID_BASE, DONE_ACK_HID_BASE, NUM_HOME_IDS, int'(SF_POINTER_MODE),
                    MAX_POINTERS);
    start_occupancy();
    reset_state();
    clear_watch(-1);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
    end else begin
      int key;
      longint line;

      cycle++;
      sph_home_tick(cycle);
      if (trace) print_events();

      // Requests and drops on the request link
      if (req_valid_i && !junk_i) begin
        line = longint'(req_flit_i.line);
        if (req_flit_i.op == REQ_DROP) begin
          if (evictions.exists(eviction_key(int'(req_flit_i.src), line))) begin
            $error("monitor: agent %0d drop of line 0x%0h while its eviction is open", req_flit_i.src, line);
          end
          evictions[eviction_key(int'(req_flit_i.src), line)] = cycle;
          withheld_at_eviction[eviction_key(int'(req_flit_i.src), line)] = withheld_cycles;
          sph_home_evict(int'(req_flit_i.src), line);
        end else begin
          key = request_key(int'(req_flit_i.src), int'(req_flit_i.txn));
          sph_home_request(int'(req_flit_i.src), int'(req_flit_i.txn), int'(req_flit_i.op), line);
          if (req_flit_i.resend) begin
            if (!requests.exists(key) || requests[key].retries == 0) begin
              $error("monitor: agent %0d txn %0d resent without a retry", req_flit_i.src, req_flit_i.txn);
            end else begin
              // The resend is the arrival that the slice orders, so the
              // requests served ahead of it are counted from here
              requests[key].last_arrival = cycle;
              withheld_at_arrival[key] = withheld_cycles;
              requests[key].served_before = served.exists(line) ? served[line] : 0;
              in_home++;
            end
          end else begin
            if (requests.exists(key)) begin
              $error("monitor: agent %0d reuses txn %0d while it is open", req_flit_i.src, req_flit_i.txn);
            end
            requests[key] = '{agent: int'(req_flit_i.src), op: int'(req_flit_i.op), line: line,
                              first_arrival: cycle, last_arrival: cycle, retries: 0, completed: 1'b0,
                              completion: 0, hid: -1,
                              served_before: served.exists(line) ? served[line] : 0};
            withheld_at_arrival[key] = withheld_cycles;
            requests_seen++;
            in_home++;
            if (latency_on && !latency_request.exists(line)) latency_request[line] = cycle;
          end
        end
      end

      // Snoop-data answers, counted at beat 0
      if (dat_in_valid_i && !junk_i && dat_in_flit_i.beat == 1'b0 && dat_in_flit_i.op == DIN_SNOOP_DATA) begin
        key = hid_key(int'(dat_in_flit_i.src), int'(dat_in_flit_i.hid));
        if (strays_expected.exists(key)) take_stray(key);
        else answer(int'(dat_in_flit_i.src), int'(dat_in_flit_i.hid), 3, dat_in_flit_i.state);
      end

      // Flushes on the data link, counted at beat 0
      if (dat_in_valid_i && !junk_i && dat_in_flit_i.beat == 1'b0 && dat_in_flit_i.op == DIN_FLUSH) begin
        line = longint'(dat_in_flit_i.line);
        if (evictions.exists(eviction_key(int'(dat_in_flit_i.src), line))) begin
          $error("monitor: agent %0d flush of line 0x%0h while its eviction is open", dat_in_flit_i.src, line);
        end
        evictions[eviction_key(int'(dat_in_flit_i.src), line)] = cycle;
        withheld_at_eviction[eviction_key(int'(dat_in_flit_i.src), line)] = withheld_cycles;
        flush_version[line] = longint'(dat_in_flit_i.data[63:0]);
        sph_home_evict(int'(dat_in_flit_i.src), line);
      end

      // Snoops
      if (snp_valid_i) begin
        line = longint'(snp_flit_i.line);
        if (line == JUNK_LINE) $error("monitor: snoop for the line offered during reset");
        key = hid_key(int'(snp_flit_i.dst), int'(snp_flit_i.hid));
        if (snp_flit_i.op == SNP_STASH) stash_snoop(int'(snp_flit_i.dst), int'(snp_flit_i.hid), line);
        if (!snoops_open.exists(key)) snoops_open[key] = 0;
        snoops_open[key]++;
        snoops_seen++;
        snoop_op_count[snp_flit_i.op]++;
        if (snp_flit_i.op != SNP_STASH) begin
          sph_home_snoop(int'(snp_flit_i.dst), int'(snp_flit_i.hid), int'(snp_flit_i.op), line);
        end
        if (latency_on && latency_request.exists(line)) begin
          if (!latency_first.exists(line)) latency_first[line] = cycle - latency_request[line];
          if (!latency_snoop.exists(line)) latency_snoop[line] = cycle - latency_request[line];
        end
        if (line == watch_line) begin
          watch_snoops[snp_flit_i.op]++;
          watch_targets[int'(snp_flit_i.hid)].push_back(int'(snp_flit_i.dst));
        end
      end

      // Memory reads
      if (arvalid_i) begin
        line = longint'(araddr_i >> LINE_OFFSET_W);
        if (line == JUNK_LINE) $error("monitor: memory read for the line offered during reset");
        if (latency_on && latency_request.exists(line)) begin
          if (!latency_first.exists(line)) latency_first[line] = cycle - latency_request[line];
          if (!latency_ar.exists(line)) latency_ar[line] = cycle - latency_request[line];
        end
      end

      // Answers and completion acknowledgments
      if (rsp_in_valid_i && !junk_i) begin
        key = hid_key(int'(rsp_in_flit_i.src), int'(rsp_in_flit_i.hid));
        if (strays_expected.exists(key)) begin
          take_stray(key);
        end else if (rsp_in_flit_i.op == RIN_DONE_ACK && stash_filled.exists(key)) begin
          sph_home_stash_done(int'(rsp_in_flit_i.src), stash_filled[key]);
          stash_filled.delete(key);
          stash_done_acks++;
        end else if (rsp_in_flit_i.op == RIN_STASH_ACCEPT ||
                     (rsp_in_flit_i.op == RIN_SNOOP_ACK && stash_open.exists(key) &&
                      (!snoops_open.exists(key) || snoops_open[key] <= 1))) begin
          stash_answer(int'(rsp_in_flit_i.src), int'(rsp_in_flit_i.hid), rsp_in_flit_i.op == RIN_STASH_ACCEPT,
                       rsp_in_flit_i.state);
        end else if (rsp_in_flit_i.op == RIN_DONE_ACK) begin
          if (!request_of_hid.exists(key)) begin
            $error("monitor: done-ack from agent %0d hid %0d without a completion", rsp_in_flit_i.src,
                   rsp_in_flit_i.hid);
          end else begin
            sph_home_done_ack(int'(rsp_in_flit_i.src), request_of_hid[key] % 256);
            requests.delete(request_of_hid[key]);
            request_of_hid.delete(key);
            done_acks++;
            if (in_home > 0) in_home--;
          end
        end else begin
          answer(int'(rsp_in_flit_i.src), int'(rsp_in_flit_i.hid), int'(rsp_in_flit_i.op), rsp_in_flit_i.state);
        end
      end

      // Responses from the home
      if (rsp_out_valid_i) begin
        line = longint'(rsp_out_flit_i.line);
        if (line == JUNK_LINE && rsp_out_flit_i.op != ROUT_RESEND) begin
          $error("monitor: response for the line offered during reset");
        end
        case (rsp_out_flit_i.op)
          ROUT_DROP_ACK: begin
            if (!evictions.exists(eviction_key(int'(rsp_out_flit_i.dst), line))) begin
              $error("monitor: drop-ack to agent %0d line 0x%0h without an eviction", rsp_out_flit_i.dst, line);
            end else begin
              evictions.delete(eviction_key(int'(rsp_out_flit_i.dst), line));
              sph_home_drop_ack(int'(rsp_out_flit_i.dst), line);
            end
          end
          ROUT_RETRY: begin
            key = request_key(int'(rsp_out_flit_i.dst), int'(rsp_out_flit_i.txn));
            retries_seen++;
            retries_to[rsp_out_flit_i.dst]++;
            window_retries++;
            if (!requests.exists(key) || requests[key].completed) begin
              $error("monitor: retry to agent %0d txn %0d without an open request", rsp_out_flit_i.dst,
                     rsp_out_flit_i.txn);
            end else begin
              requests[key].retries++;
              if (in_home > 0) in_home--;
              if (requests[key].retries > int'(max_retries)) max_retries = requests[key].retries;
              if (requests[key].retries > 1) begin
                $error("monitor: agent %0d txn %0d line 0x%0h retried %0d times", rsp_out_flit_i.dst,
                       rsp_out_flit_i.txn, requests[key].line, requests[key].retries);
              end
            end
          end
          ROUT_RESEND: begin
            grants_seen++;
            grants_to[rsp_out_flit_i.dst]++;
            if (grant_check && grants_to[rsp_out_flit_i.dst] > retries_to[rsp_out_flit_i.dst]) begin
              $error("monitor: agent %0d got more resend grants than retries", rsp_out_flit_i.dst);
            end
          end
          ROUT_UPGRADED: begin
            completion(int'(rsp_out_flit_i.dst), int'(rsp_out_flit_i.txn), int'(rsp_out_flit_i.hid), line,
                       int'(rsp_out_flit_i.op) + 16, ST_M);
          end
          default: ;
        endcase
      end

      // Fills and atomic results, counted at beat 0
      if (dat_out_valid_i && dat_out_flit_i.beat == 1'b0) begin
        if (longint'(dat_out_flit_i.line) == JUNK_LINE) $error("monitor: data for the line offered during reset");
        if (!stash_fill(dat_out_flit_i)) begin
          completion(int'(dat_out_flit_i.dst), int'(dat_out_flit_i.txn), int'(dat_out_flit_i.hid),
                     longint'(dat_out_flit_i.line), int'(dat_out_flit_i.op), dat_out_flit_i.state);
        end
      end

      // Forwards from owners
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (agent_fwd_valid_i[a] && agent_fwd_ready_i[a] && agent_fwd_flit_i[a].beat == 1'b0) begin
          completion(int'(agent_fwd_flit_i[a].dst), int'(agent_fwd_flit_i[a].txn),
                     int'(agent_fwd_flit_i[a].hid), longint'(agent_fwd_flit_i[a].line),
                     int'(agent_fwd_flit_i[a].op), agent_fwd_flit_i[a].state);
        end
      end

      // Grants and retries as the agents receive them
      for (int a = 0; a < NUM_PORTS; a++) begin
        if (agent_rsp_valid_i[a]) begin
          if (agent_rsp_flit_i[a].op == ROUT_RESEND) grants_delivered[a]++;
          if (agent_rsp_flit_i[a].op == ROUT_RETRY) begin
            if (grants_delivered[a] > retries_delivered[a]) grants_before_retry++;
            retries_delivered[a]++;
          end
        end
      end

      // Completion bound
      if (sph_tb_top.u_home_check.held_now) withheld_cycles++;
      if (cycle % 256 == 0) begin
        foreach (requests[k]) begin
          if (!requests[k].completed && cycle - requests[k].last_arrival - withheld_since_arrival(k) >
              completion_bound && requests[k].retries == 0) begin
            $error("monitor: agent %0d txn %0d line 0x%0h not completed %0d cycles after it arrived",
                   requests[k].agent, k % 256, requests[k].line, cycle - requests[k].last_arrival);
          end
        end
        foreach (evictions[k]) begin
          if (cycle - evictions[k] - withheld_since_eviction(k) > completion_bound) begin
            $error("monitor: eviction of agent %0d line 0x%0h not acknowledged after %0d cycles",
                   k % 64, k / 64, cycle - evictions[k]);
          end
        end
      end

      occupancy_sum += longint'(in_home);
      occupancy_samples++;
    end
  end

endmodule
