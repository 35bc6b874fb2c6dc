// Snoop filter against the caches, and hold times of the home's entries
module sph_tb_home_check
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_tb_pkg::*;
  import sph_tb_bound_pkg::*;
  import sph_tb_agent_pkg::sph_home_sf_begin;
  import sph_tb_agent_pkg::sph_home_sf_entry;
  import sph_tb_agent_pkg::sph_home_sf_end;
  import sph_tb_agent_pkg::sph_home_sf_retired;
  import sph_tb_agent_pkg::sph_home_geometry;
(
    input logic   clk_i,
    input logic   rst_ni,
    input slice_t slice_i
);

  // Stored entry: the tag code word in bits 38:0 and the directory code word
  // in bits 77:39, each with its data in the low bits and the check bits above
  localparam int unsigned CODE_W = 39;
  localparam int unsigned WORD_W = 2 * CODE_W;
  localparam int unsigned TAG_LO = 0;
  localparam int unsigned DIR_LO = CODE_W;

  localparam int unsigned NUM_SLOTS = NUM_BI_SLOTS;

  typedef logic [WORD_W-1:0] word_t;

  int unsigned snapshot_id = 0;
  int unsigned sweeps = 0;
  int unsigned decode_errors = 0;
  int unsigned error_entries = 0;
  longint      cycle = 0;

  // Decode of one way

  function automatic void bad_word(int bank, int way, int set_in_bank, word_t word, string why);
    decode_errors++;
    $error("home check: bank %0d way %0d set %0d holds %h: %s", bank, way, set_in_bank, word, why);
  endfunction

  function automatic void report_way(int bank, int way, int set_in_bank, word_t word);
    sf_dir_t dir;
    sf_tag_t tag;
    line_addr_t line;
    logic [63:0] sharers;
    logic [PTR_NUM_W-1:0] pointers;
    int count;
    agent_t pointer;

    if ($isunknown(word)) begin
      bad_word(bank, way, set_in_bank, word, "unknown bits");
      return;
    end
    dir = sf_dir_t'(word[DIR_LO+:SF_DIR_W]);
    tag = word[TAG_LO+:SF_TAG_W];
    if (dir.kind == DIR_INVALID) return;

    // A retired way names no line, and a shared-by-all entry lists nobody
    if (dir.kind == DIR_RETIRED) begin
      error_entries++;
      if (dir.owner_valid || dir.owner != '0 || dir.sharers != '0) begin
        bad_word(bank, way, set_in_bank, word, "retired way with directory fields set");
      end
      sph_home_sf_retired(int'({BANK_SET_W'(set_in_bank), BANK_W'(bank)}));
      return;
    end
    if (dir.kind == DIR_SHARED_ALL) begin
      error_entries++;
      if (dir.owner_valid || dir.owner != '0 || dir.sharers != '0) begin
        bad_word(bank, way, set_in_bank, word, "shared-by-all entry with directory fields set");
      end
      line = {tag, BANK_SET_W'(set_in_bank), BANK_W'(bank), slice_i};
      void'(sph_home_sf_entry(longint'(line), bank, way, int'(dir.kind), 0, 0, 0, 0));
      return;
    end
    if (dir.owner_valid && int'(dir.owner) >= NUM_AGENTS) begin
      bad_word(bank, way, set_in_bank, word, "owner out of range");
      return;
    end

    line = {tag, BANK_SET_W'(set_in_bank), BANK_W'(bank), slice_i};
    sharers = '0;
    count = 0;
    unique case (dir.kind)
      DIR_EXACT: begin
        if (SF_POINTER_MODE) begin
          pointers = dir.sharers[MAX_POINTERS*AGENT_W+:PTR_NUM_W];
          if (int'(pointers) > MAX_POINTERS) begin
            bad_word(bank, way, set_in_bank, word, "more pointers than the entry holds");
            return;
          end
          for (int p = 0; p < int'(pointers); p++) begin
            pointer = dir.sharers[p*AGENT_W+:AGENT_W];
            if (sharers[pointer]) begin
              bad_word(bank, way, set_in_bank, word, "one agent in two pointers");
              return;
            end
            sharers[pointer] = 1'b1;
          end
        end else begin
          if ((dir.sharers >> NUM_AGENTS) != '0) begin
            bad_word(bank, way, set_in_bank, word, "presence bits above the last agent");
            return;
          end
          sharers = 64'(dir.sharers[NUM_AGENTS-1:0]);
        end
        if (dir.owner_valid && sharers[dir.owner]) begin
          bad_word(bank, way, set_in_bank, word, "owner also listed as a sharer");
          return;
        end
        if (!dir.owner_valid && sharers == '0) begin
          bad_word(bank, way, set_in_bank, word, "valid entry that lists nobody");
          return;
        end
      end
      DIR_COUNT: begin
        count = int'(dir.sharers[AGENT_CNT_W-1:0]);
        if (!SF_POINTER_MODE || count == 0 || count > NUM_AGENTS) begin
          bad_word(bank, way, set_in_bank, word, "count out of range");
          return;
        end
      end
      default: begin
        bad_word(bank, way, set_in_bank, word, "unknown directory kind");
        return;
      end
    endcase
    void'(sph_home_sf_entry(longint'(line), bank, way, int'(dir.kind), int'(dir.owner_valid), int'(dir.owner),
                            longint'(sharers), count));
  endfunction

  // Every way reports its whole RAM once per snapshot request
`ifndef SPH_NETLIST
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_bank
    for (genvar w = 0; w < SF_WAYS; w++) begin : g_way
      int unsigned served = 0;

      always @(posedge clk_i) begin
        if (served != snapshot_id) begin
          served = snapshot_id;
          for (int s = 0; s < SF_BANK_SETS; s++) begin
            report_way(b, w, s, sph_tb_top.u_dut.u_sf_pipe.g_bank[b].u_bank.g_way[w].u_ram.g_model.mem_q[s]);
          end
        end
      end
    end
  end
`endif

  // Words of one set, copied out of the RAM models on request
  word_t set_words[SF_WAYS];
  int    set_request = 0;
  int    set_index = 0;

  function automatic void take_word(int way, word_t word);
    set_words[way] = word;
  endfunction

`ifndef SPH_NETLIST
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_set_bank
    for (genvar w = 0; w < SF_WAYS; w++) begin : g_set_way
      int served = 0;

      always @(posedge clk_i) begin
        if (served != set_request) begin
          served = set_request;
          if (set_index % SF_BANKS == b) begin
            take_word(w, sph_tb_top.u_dut.u_sf_pipe.g_bank[b].u_bank.g_way[w].u_ram.g_model.mem_q[set_index / SF_BANKS]);
          end
        end
      end
    end
  end
`endif

  task automatic read_set(input int set, output word_t words[SF_WAYS]);
    set_index = set;
    set_request++;
    repeat (2) @(posedge clk_i);
    words = set_words;
  endtask

  function automatic dir_kind_e word_kind(word_t word);
    sf_dir_t dir = sf_dir_t'(word[DIR_LO+:SF_DIR_W]);
    return dir.kind;
  endfunction

  function automatic sf_tag_t word_tag(word_t word);
    return word[TAG_LO+:SF_TAG_W];
  endfunction

  // Way that holds a line, or -1
  task automatic find_way(input longint line, output int way);
    word_t words[SF_WAYS];
    line_addr_t address = line_addr_t'(line);
    read_set(int'(line_index(address)), words);
    way = -1;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (word_kind(words[w]) inside {DIR_EXACT, DIR_COUNT, DIR_SHARED_ALL} &&
          word_tag(words[w]) == line_tag(address)) begin
        way = w;
      end
    end
  endtask

  task automatic kind_of(input int set, input int way, output dir_kind_e kind);
    word_t words[SF_WAYS];
    read_set(set, words);
    kind = word_kind(words[way]);
  endtask

  initial sph_home_geometry(int'(SLICE_BITS));

  // Called at quiet points: nothing in flight, so every entry must match the caches
  task automatic check_snoop_filter(string who);
    int errors;
    int unsigned decode_before = decode_errors;
`ifdef SPH_NETLIST
    // A netlist has no RAM model to read. Loads are still checked by the
    // reference model.
    $display("%s: snoop filter contents not compared on a netlist", who);
    return;
`endif
    sph_home_sf_begin();
    snapshot_id++;
    repeat (2) @(posedge clk_i);
    errors = sph_home_sf_end();
    sweeps++;
    if (errors != 0 || decode_errors != decode_before) begin
      $error("%s: snoop filter differs from the caches (%0d errors, %0d undecodable ways)", who, errors,
             decode_errors - decode_before);
    end
  endtask

  // Hold-time bounds

  // Terms, kept at their largest since the start because tests change the knobs
  longint fabric_delay = 1;
  longint memory_latency = 1;
  longint snoop_credits = 16;

  function automatic longint scale(longint cycles, int unsigned pct);
    if (pct == 0) pct = 1;
    return (cycles * 100 + longint'(pct) - 1) / longint'(pct);
  endfunction

  function automatic void update_terms();
    longint delay = 0;
    longint latency;
    fabric_knobs_t fabric = sph_tb_top.u_fabric.knobs;
    mem_knobs_t memory = sph_tb_top.u_mem.knobs;

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      longint extra = 0;
      for (int o = 0; o < 8; o++) begin
        if (longint'(sph_tb_top.u_fabric.extra_delay[c][o]) > extra) extra = sph_tb_top.u_fabric.extra_delay[c][o];
      end
      if (longint'(fabric.delay_max[c]) + extra > delay) delay = longint'(fabric.delay_max[c]) + extra;
    end
    delay = scale(delay + NUM_AGENTS + 4, fabric.ready_pct) + 16;
    if (delay > fabric_delay) fabric_delay = delay;

    latency = memory.fixed ? longint'(memory.fixed_latency) : longint'(memory.latency_max);
    latency += longint'(sph_tb_top.u_mem.write_extra);
    latency = scale(latency + 2 * NUM_TRACKERS, memory.valid_pct < memory.ready_pct ? memory.valid_pct :
                    memory.ready_pct) + 16;
    if (latency > memory_latency) memory_latency = latency;

    if (fabric.snp_credit_limit != 0 && longint'(fabric.snp_credit_limit) < snoop_credits) begin
      snoop_credits = fabric.snp_credit_limit;
    end
  endfunction

  // Snoop flits that can wait in the slice ahead of a transaction's own,
  // drained at the rate the snoop credits allow
  function automatic longint snoop_queue();
    longint flits = longint'(NUM_TRACKERS + NUM_SLOTS) * NUM_AGENTS;
    longint round_trip = fabric_delay + 2;
    return round_trip > snoop_credits ? (flits * round_trip + snoop_credits - 1) / snoop_credits : flits;
  endfunction

  // One transaction's hold on its line
  function automatic longint line_hold();
    return 16 + 2 * (NUM_TRACKERS + NUM_SLOTS) + snoop_queue() + 4 * fabric_delay + 3 * memory_latency;
  endfunction

  function automatic longint slot_bound();
    return line_hold() + memory_latency;
  endfunction

  // What a tracker's neighbours may take, as the tracker check and its proof
  // count them. Its lookup waits for every transaction ahead on the line and a
  // victim slot, a wake or a victim waits for one slot, a port may wait behind
  // every queued write, the snoop queue and a credit round trip. A read waits
  // for every write-back of its line that is pending when it is taken, and
  // each of those waits on AXI for the one before it.
  function automatic terms_t tracker_terms_for(int ahead);
    terms_t terms;
    terms.snoop = cycles_t'(snoop_queue() + 4 * fabric_delay + 16);
    terms.memory_read = cycles_t'((WB_ENTRIES + 1) * memory_latency);
    terms.memory_write = cycles_t'(memory_latency + 16);
    terms.accept = cycles_t'(16 + 2 * (NUM_TRACKERS + NUM_SLOTS) + snoop_queue() + 2 * fabric_delay);
    terms.done_ack = cycles_t'(done_ack_bound());
    terms.lookup = cycles_t'(longint'(ahead + 1) * line_hold() + memory_latency);
    terms.victim = cycles_t'(slot_bound());
    return terms;
  endfunction

  function automatic longint done_ack_bound();
    return 3 * fabric_delay + 16;
  endfunction

  // Cycles in which a test holds packets or credits in the fabric, or memory
  // holds off write or read addresses, do not count
  function automatic bit fabric_held();
    if (sph_tb_top.u_mem.aw_hold || sph_tb_top.u_mem.ar_hold) return 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (sph_tb_top.u_fabric.credit_withheld[c]) return 1'b1;
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (sph_tb_top.u_fabric.hold_agent[c][a]) return 1'b1;
      end
      for (int o = 0; o < 8; o++) begin
        if (sph_tb_top.u_fabric.hold_opcode[c][o]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Read by the tracker check bound into every tracker. A test that sends
  // unasked answers on purpose names their agent in stray_agent, or several
  // agents in stray_set, because the tracker drops them and logs an error
  // where the proof assumes none arrive.
  terms_t     tracker_terms[NUM_TRACKERS];
  logic       held_now;
  int         stray_agent = -1;
  agent_vec_t stray_set = '0;
  agent_vec_t stray_agents;
  longint     last_fabric_delay = 0;
  longint     last_memory_latency = 0;
  longint     last_snoop_credits = 0;
  bit         terms_valid = 1'b0;

  always_comb held_now = fabric_held();

  always_comb begin
    stray_agents = stray_set;
    if (stray_agent >= 0 && stray_agent < int'(NUM_AGENTS)) stray_agents[stray_agent] = 1'b1;
  end

  typedef struct {
    bit     busy;
    longint age;
    int     ahead;
    longint line;
    bit     reported;
  } hold_t;

  hold_t  trackers[NUM_TRACKERS];
  hold_t  slots[NUM_SLOTS];
  hold_t  done_acks[NUM_DONE_ACKS];
  longint max_tracker_age = 0;
  longint max_slot_age = 0;
  longint max_done_ack_age = 0;
  int     bound_errors = 0;

  // True once, when a busy entry first passes its bound
  function automatic bit over_bound(hold_t hold, longint bound, string kind, int index);
    if (!hold.busy || hold.reported || hold.age <= bound) return 1'b0;
    bound_errors++;
    $error("home check: %s %0d held %0d cycles (line 0x%0h, %0d ahead), bound %0d", kind, index, hold.age,
           hold.line, hold.ahead, bound);
    return 1'b1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (trackers[t]) trackers[t] = '{busy: 1'b0, age: 0, ahead: 0, line: -1, reported: 1'b0};
      foreach (slots[s]) slots[s] = '{busy: 1'b0, age: 0, ahead: 0, line: -1, reported: 1'b0};
      foreach (done_acks[d]) done_acks[d] = '{busy: 1'b0, age: 0, ahead: 0, line: -1, reported: 1'b0};
      terms_valid = 1'b0;
    end else begin
      bit held;
      int index;
      int tracker;
      longint line;
      bit terms_moved;
      cycle++;
      tracker = -1;
      update_terms();
      held = fabric_held();

      // The terms move only with the knobs and at an allocation, so they are
      // worked out again only then, as 64 trackers each cycle cost run time
      terms_moved = fabric_delay != last_fabric_delay || memory_latency != last_memory_latency ||
          snoop_credits != last_snoop_credits || !terms_valid;
      last_fabric_delay = fabric_delay;
      last_memory_latency = memory_latency;
      last_snoop_credits = snoop_credits;
      terms_valid = 1'b1;

`ifndef SPH_NETLIST
      // Trackers: busy while their free flag is low
      if (sph_tb_top.u_dut.u_ingress.alloc_valid_o) begin
        tracker = int'(sph_tb_top.u_dut.u_ingress.alloc_tracker_o);
        line = longint'(sph_tb_top.u_dut.u_ingress.alloc_req_o.line);
        trackers[tracker].line = line;
        trackers[tracker].ahead = sph_tb_top.u_monitor.open_on_line(line) - 1;
        if (trackers[tracker].ahead < 0) trackers[tracker].ahead = 0;
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (terms_moved || t == tracker) tracker_terms[t] = tracker_terms_for(trackers[t].ahead);
        if (sph_tb_top.u_dut.u_tracker_array.trk_free_o[t]) begin
          trackers[t].busy = 1'b0;
          trackers[t].age = 0;
          trackers[t].reported = 1'b0;
        end else begin
          trackers[t].busy = 1'b1;
          if (!held) trackers[t].age++;
          if (trackers[t].age > max_tracker_age) max_tracker_age = trackers[t].age;
        end
      end

      // Back-invalidation slots: from the accepted claim to the release
      if (sph_tb_top.u_dut.u_hazard.claim_valid_i && sph_tb_top.u_dut.u_hazard.claim_ready_o) begin
        index = int'(sph_tb_top.u_dut.u_hazard.claim_hid_i) - int'(SLOT_HID_BASE);
        if (index >= 0 && index < NUM_SLOTS && !slots[index].busy) begin
          slots[index] = '{busy: 1'b1, age: 0, ahead: 0,
                           line: longint'(sph_tb_top.u_dut.u_hazard.claim_line_i), reported: 1'b0};
        end
      end
      if (sph_tb_top.u_dut.u_hazard.slot_release_valid_i) begin
        index = int'(sph_tb_top.u_dut.u_hazard.slot_release_hid_i) - int'(SLOT_HID_BASE);
        if (index >= 0 && index < NUM_SLOTS) slots[index].busy = 1'b0;
      end
      if (sph_tb_top.u_dut.u_hazard.claim_done_valid_o && sph_tb_top.u_dut.u_hazard.claim_done_busy_o) begin
        index = int'(sph_tb_top.u_dut.u_hazard.claim_done_hid_o) - int'(SLOT_HID_BASE);
        if (index >= 0 && index < NUM_SLOTS) slots[index].busy = 1'b0;
      end
      foreach (slots[s]) begin
        if (slots[s].busy && !held) slots[s].age++;
        if (slots[s].busy && slots[s].age > max_slot_age) max_slot_age = slots[s].age;
        if (over_bound(slots[s], slot_bound(), "back-invalidation slot", s)) slots[s].reported = 1'b1;
      end

      // Done-ack entries: from the hand-off to the release
      if (sph_tb_top.u_dut.u_hazard.handoff_valid_i) begin
        index = int'(sph_tb_top.u_dut.u_hazard.handoff_to_i) - int'(DONE_ACK_HID_BASE);
        tracker = int'(sph_tb_top.u_dut.u_hazard.handoff_hid_i);
        if (index >= 0 && index < NUM_DONE_ACKS) begin
          done_acks[index] = '{busy: 1'b1, age: 0, ahead: 0,
                               line: (tracker < NUM_TRACKERS) ? trackers[tracker].line : -1, reported: 1'b0};
        end
      end
      if (sph_tb_top.u_dut.u_hazard.release_valid_i) begin
        index = int'(sph_tb_top.u_dut.u_hazard.release_hid_i) - int'(DONE_ACK_HID_BASE);
        if (index >= 0 && index < NUM_DONE_ACKS) done_acks[index].busy = 1'b0;
      end
      foreach (done_acks[d]) begin
        if (done_acks[d].busy && !held) done_acks[d].age++;
        if (done_acks[d].busy && done_acks[d].age > max_done_ack_age) max_done_ack_age = done_acks[d].age;
        if (over_bound(done_acks[d], done_ack_bound(), "done-ack entry", d)) done_acks[d].reported = 1'b1;
      end
`endif
    end
  end

  final begin
    $display("home check: %0d snoop filter sweeps, %0d error-state entries skipped; longest holds %0d (tracker), %0d (slot), %0d (done-ack entry); bounds at 0 ahead %0d, %0d, %0d (fabric %0d, memory %0d, snoop credits %0d)",
             sweeps, error_entries, max_tracker_age, max_slot_age, max_done_ack_age,
             tracker_bound(tracker_terms_for(0), NUM_AGENTS, 0),
             slot_bound(), done_ack_bound(), fabric_delay, memory_latency, snoop_credits);
  end

endmodule
