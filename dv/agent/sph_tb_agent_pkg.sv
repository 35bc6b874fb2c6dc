// Knobs, line data pattern and behaviour of the testbench caching agents
package sph_tb_agent_pkg;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  `include "sph_model_dpi.svh"

  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned WORDS_PER_BEAT = WORDS_PER_LINE / BEATS_PER_LINE;

  typedef struct {
    bit              enable;
    longint unsigned line_base;
    int unsigned     line_stride;
    int unsigned     line_count;
    int unsigned     pool_sets;          // copies of the pool, pool_set_step lines apart
    longint unsigned pool_set_step;
    int unsigned     max_outstanding;
    int unsigned     pct_load;
    int unsigned     pct_store;
    int unsigned     pct_evict;
    int unsigned     think_max;
    int unsigned     capacity;
    int unsigned     pct_atomic;
    logic [15:0]     atomic_units;       // 4-byte operands may sit at these units
    logic [15:0]     atomic_wide_units;  // 8-byte operands start at these (even) units
    logic [2:0]      atomic_ops;         // add, swap, compare-swap
    int unsigned     pct_wide;
    longint unsigned operand_max;        // 0 for any 64-bit operand
    int unsigned     pct_stash_decline;  // stash snoops declined at will; 0 accepts whenever allowed
  } agent_knobs_t;

  function automatic agent_knobs_t default_knobs();
    agent_knobs_t knobs;
    knobs.enable = 1'b0;
    knobs.line_base = 0;
    knobs.line_stride = 1 << SLICE_BITS;
    knobs.line_count = 16;
    knobs.pool_sets = 1;
    knobs.pool_set_step = 0;
    knobs.max_outstanding = 8;
    knobs.pct_load = 50;
    knobs.pct_store = 30;
    knobs.pct_evict = 10;
    knobs.think_max = 4;
    knobs.capacity = 8;
    knobs.pct_atomic = 0;
    knobs.atomic_units = '1;
    knobs.atomic_wide_units = 16'h5555;
    knobs.atomic_ops = 3'b111;
    knobs.pct_wide = 50;
    knobs.operand_max = 0;
    knobs.pct_stash_decline = 0;
    return knobs;
  endfunction

  // A store writes word 0 with the version, word 1 with the line address and
  // the rest from a hash; atomics and I/O writes leave other contents, which
  // only the model knows
  function automatic logic [63:0] pattern_word(longint unsigned line, longint unsigned version,
                                               int unsigned word);
    return sph_model_line_word(longint'(line), longint'(version), int'(word));
  endfunction

  // Word w of the line sits in beat w / 4, bits 64 * (w % 4) upwards
  function automatic data_t pattern_beat(longint unsigned line, longint unsigned version,
                                         int unsigned beat);
    data_t data;
    for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
      data[64*w+:64] = pattern_word(line, version, beat * WORDS_PER_BEAT + w);
    end
    return data;
  endfunction

  // Returns the version held in a line, or sets bad when no version had that content
  function automatic longint unsigned pattern_decode(longint unsigned line, data_t beat0,
                                                     data_t beat1, output bit bad);
    longint version;
    version = sph_model_identify(longint'(line), {beat1, beat0});
    bad = version < 0 || $isunknown({beat1, beat0});
    return bad ? longint'(beat0[63:0]) : version;
  endfunction

  // Value of an atomic operand in a line image
  function automatic longint unsigned operand_value(logic [2*DATA_W-1:0] line_data, int unsigned unit,
                                                    bit wide);
    longint unsigned value = line_data[unit*32+:64];
    return wide ? value : (value & 64'hffff_ffff);
  endfunction

  // Sum of every add that completed, per line and 4-byte unit, over all agents
  longint unsigned atomic_added[longint unsigned];

  function automatic longint unsigned counter_key(longint unsigned line, int unsigned unit);
    return (line << 4) | longint'(unit);
  endfunction

  localparam longint unsigned AGENT_TIMEOUT_CYCLES = 20000;
  localparam int unsigned AGENT_TXNS = 1 << TXN_W;
  localparam longint unsigned AGENT_SWEEP_PERIOD = 256;

  typedef enum int {
    PENDING_NONE,
    PENDING_FETCH_SHARED,
    PENDING_FETCH_OWNED,
    PENDING_UPGRADE,
    PENDING_DROP,
    PENDING_FLUSH,
    PENDING_ATOMIC,
    PENDING_STASH
  } pending_e;

  typedef enum int {
    FOLLOW_NONE,
    FOLLOW_LOAD,
    FOLLOW_STORE
  } follow_e;

  typedef enum int {
    OPERATION_LOAD,
    OPERATION_STORE,
    OPERATION_EVICT,
    OPERATION_ATOMIC
  } operation_e;

  typedef struct {
    int              id;
    operation_e      kind;
    longint unsigned line;
    atomic_args_t    args;
  } operation_t;

  // Stable state and the one transaction a line may have
  class agent_line_c;
    longint unsigned line;
    state_e          state = ST_I;
    longint unsigned version;
    pending_e        op = PENDING_NONE;
    txn_t            txn;
    bit              retried;
    bit              resent;
    bit              timed_out;
    bit              acking;
    longint unsigned issued;
    follow_e         follow = FOLLOW_NONE;
    int              directed = -1;
    atomic_args_t    args;
    int              model_handle;

    function new(longint unsigned address);
      line = address;
    endfunction
  endclass

  // Behavioural private cache with a stable state and at most one transaction per line
  class agent_core_c;
    int unsigned id;

    agent_knobs_t knobs = default_knobs();

    int unsigned loads_done;
    int unsigned stores_done;
    int unsigned evicts_done;
    int unsigned retries_seen;
    int unsigned resends_seen;
    int unsigned snoops_seen;
    int unsigned atomics_done;
    int unsigned stash_accepts;
    int unsigned stash_declines;
    int unsigned stash_fills;
    longint unsigned last_atomic_old;

    agent_line_c lines[longint unsigned];
    bit txn_busy[AGENT_TXNS];
    int unsigned txn_next;
    int unsigned outstanding;
    int unsigned grants_held;
    int unsigned think;
    longint unsigned cycle;
    // Cycles in which no partner withholds packets or credits, for the time-out
    longint unsigned counted_cycle;
    bit partner_withholding;

    longint unsigned retry_q[$];
    longint unsigned held_list[$];
    snp_flit_t parked_q[$];
    operation_t directed_q[$];
    bit directed_blocking[int];
    bit directed_done[int];
    int directed_next;

    req_flit_t req_q[$];
    rsp_in_flit_t rsp_q[$];
    longint unsigned ack_line_q[$];
    dat_in_flit_t dat_q[$];
    dat_out_flit_t fwd_q[$];

    bit beat0_valid;
    dat_out_flit_t beat0_flit;

    // Line records

    function agent_line_c line_find(longint unsigned line);
      if (lines.exists(line)) return lines[line];
      return null;
    endfunction

    function agent_line_c line_get(longint unsigned line);
      agent_line_c record;
      if (lines.exists(line)) return lines[line];
      record = new(line);
      lines[line] = record;
      return record;
    endfunction

    // A line stays busy until the done-ack of its completion has left
    function bit line_busy(longint unsigned line);
      agent_line_c record = line_find(line);
      return record != null && (record.op != PENDING_NONE || record.acking);
    endfunction

    function bit is_owner(state_e state);
      return state == ST_M || state == ST_O || state == ST_E;
    endfunction

    function void set_state(agent_line_c record, state_e state);
      if (record.state == state) return;
      if (record.state == ST_I) begin
        held_list.push_back(record.line);
      end else if (state == ST_I) begin
        foreach (held_list[i]) begin
          if (held_list[i] == record.line) begin
            held_list.delete(i);
            break;
          end
        end
      end
      record.state = state;
      sph_model_set_state(int'(id), longint'(record.line), int'(state));
    endfunction

    // Outbound flits

    function void send_request(req_op_e op, agent_line_c record, bit resend);
      req_flit_t flit;
      flit = '0;
      flit.op = op;
      flit.src = agent_t'(id);
      flit.txn = record.txn;
      flit.resend = resend;
      flit.line = line_addr_t'(record.line);
      if (op == REQ_ATOMIC) begin
        flit.atomic_op = record.args.op;
        flit.atomic_wide = record.args.wide;
        flit.atomic_word = record.args.word;
        flit.operand = record.args.operand;
        flit.compare = record.args.compare;
      end
      req_q.push_back(flit);
    endfunction

    function req_op_e request_op(pending_e op);
      unique case (op)
        PENDING_FETCH_SHARED: return REQ_FETCH_SHARED;
        PENDING_FETCH_OWNED:  return REQ_FETCH_OWNED;
        PENDING_ATOMIC:       return REQ_ATOMIC;
        default:              return REQ_UPGRADE;
      endcase
    endfunction

    function void send_response(rin_op_e op, hid_t hid, state_e state);
      rsp_in_flit_t flit;
      flit.op = op;
      flit.src = agent_t'(id);
      flit.hid = hid;
      flit.state = state;
      rsp_q.push_back(flit);
      ack_line_q.push_back('0);
    endfunction

    function void send_done_ack(agent_line_c record, hid_t hid);
      rsp_in_flit_t flit;
      if (!hid_is_tracker(hid) && !hid_is_done_ack(hid)) begin
        $error("agent %0d line 0x%0h: completion names home id %0d, which is no tracker or done-ack entry",
               id, record.line, hid);
      end
      flit.op = RIN_DONE_ACK;
      flit.src = agent_t'(id);
      flit.hid = hid;
      flit.state = ST_I;
      rsp_q.push_back(flit);
      ack_line_q.push_back(record.line);
      record.acking = 1'b1;
    endfunction

    function void response_sent();
      rsp_in_flit_t flit = rsp_q.pop_front();
      longint unsigned line = ack_line_q.pop_front();
      agent_line_c record;
      if (flit.op != RIN_DONE_ACK) return;
      record = line_find(line);
      if (record != null) record.acking = 1'b0;
    endfunction

    function void send_data(din_op_e op, agent_line_c record, txn_t txn, hid_t hid,
                                      state_e state);
      dat_in_flit_t flit;
      flit.op = op;
      flit.src = agent_t'(id);
      flit.txn = txn;
      flit.hid = hid;
      flit.state = state;
      flit.line = line_addr_t'(record.line);
      for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
        flit.beat = beat[0];
        flit.data = pattern_beat(record.line, record.version, beat);
        dat_q.push_back(flit);
      end
    endfunction

    function void send_forward(agent_line_c record, snp_flit_t snoop, state_e state);
      dat_out_flit_t flit;
      flit.op = DOUT_FORWARD;
      flit.dst = snoop.requester;
      flit.txn = snoop.requester_txn;
      flit.hid = snoop.ack_hid;
      flit.state = state;
      flit.line = line_addr_t'(record.line);
      for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
        flit.beat = beat[0];
        flit.data = pattern_beat(record.line, record.version, beat);
        fwd_q.push_back(flit);
      end
    endfunction

    // Transactions

    function bit txn_available();
      for (int unsigned i = 0; i < AGENT_TXNS; i++) begin
        if (!txn_busy[i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function txn_t txn_alloc();
      for (int unsigned i = 0; i < AGENT_TXNS; i++) begin
        int unsigned candidate = (txn_next + i) % AGENT_TXNS;
        if (!txn_busy[candidate]) begin
          txn_busy[candidate] = 1'b1;
          txn_next = (candidate + 1) % AGENT_TXNS;
          return txn_t'(candidate);
        end
      end
      $fatal(1, "agent %0d: no free transaction id", id);
      return '0;
    endfunction

    function void open_transaction(agent_line_c record, pending_e op, follow_e follow,
                                             int directed);
      record.op = op;
      record.txn = txn_alloc();
      record.retried = 1'b0;
      record.resent = 1'b0;
      record.timed_out = 1'b0;
      record.issued = counted_cycle;
      record.follow = follow;
      record.directed = directed;
      outstanding++;
    endfunction

    function void issue_request(agent_line_c record, pending_e op, follow_e follow,
                                          int directed);
      open_transaction(record, op, follow, directed);
      send_request(request_op(op), record, 1'b0);
    endfunction

    // An atomic goes out from any state; the copy stays until the slice recalls it
    function void issue_atomic(agent_line_c record, atomic_args_t args, int directed);
      record.args = args;
      record.model_handle = sph_model_atomic_begin(longint'(record.line), int'(args.op), int'(args.wide),
                                                   int'(args.word), longint'(args.operand), longint'(args.compare));
      issue_request(record, PENDING_ATOMIC, FOLLOW_NONE, directed);
    endfunction

    // S and E drop without data, M and O flush with it. The copy counts as gone from here on.
    function void issue_evict(agent_line_c record, int directed);
      if (record.state == ST_S || record.state == ST_E) begin
        open_transaction(record, PENDING_DROP, FOLLOW_NONE, directed);
        send_request(REQ_DROP, record, 1'b0);
      end else begin
        open_transaction(record, PENDING_FLUSH, FOLLOW_NONE, directed);
        send_data(DIN_FLUSH, record, record.txn, '0, record.state);
      end
      set_state(record, ST_I);
    endfunction

    function void directed_finish(int id);
      if (id < 0) return;
      if (directed_blocking.exists(id)) begin
        directed_blocking.delete(id);
        directed_done[id] = 1'b1;
      end
    endfunction

    function void do_load(agent_line_c record);
      sph_model_check_data(int'(id), longint'(record.line), longint'(record.version));
      loads_done++;
    endfunction

    function void do_store(agent_line_c record);
      if (record.state == ST_E) set_state(record, ST_M);
      if (record.state != ST_M) begin
        $error("agent %0d line 0x%0h: store in state %s", id, record.line,
               record.state.name());
      end
      record.version = $unsigned(sph_model_store(int'(id), longint'(record.line)));
      stores_done++;
    endfunction

    function void close_transaction(agent_line_c record);
      int directed = record.directed;
      follow_e follow = record.follow;
      txn_busy[record.txn] = 1'b0;
      record.op = PENDING_NONE;
      record.follow = FOLLOW_NONE;
      record.directed = -1;
      outstanding--;
      if (follow == FOLLOW_LOAD) loads_done++;
      if (follow == FOLLOW_STORE) do_store(record);
      directed_finish(directed);
    endfunction

    // Capacity evictions pick a random idle held line
    function void make_room(longint unsigned keep);
      if (!knobs.enable || knobs.capacity == 0) return;
      for (int attempt = 0; attempt < 16 && held_list.size() > knobs.capacity; attempt++) begin
        longint unsigned line = held_list[$urandom_range(held_list.size() - 1, 0)];
        if (line != keep && !line_busy(line) && txn_available()) issue_evict(line_find(line), -1);
      end
    endfunction

    function longint unsigned pool_line();
      longint unsigned copy = knobs.pool_sets > 1 ? longint'($urandom_range(knobs.pool_sets - 1, 0)) : 0;
      return knobs.line_base + copy * knobs.pool_set_step +
          longint'($urandom_range(knobs.line_count - 1, 0)) * knobs.line_stride;
    endfunction

    // Inbound responses

    function void take_response(rsp_out_flit_t flit);
      longint unsigned line = longint'(flit.line);
      agent_line_c record = line_find(line);

      if (flit.op == ROUT_RESEND) begin
        resends_seen++;
        grants_held++;
        return;
      end

      if (record == null || record.op == PENDING_NONE || record.txn != flit.txn) begin
        $error("agent %0d line 0x%0h: %s for txn %0d with no matching transaction", id,
               line, flit.op.name(), flit.txn);
        return;
      end

      unique case (flit.op)
        ROUT_RETRY: begin
          retries_seen++;
          if (record.op == PENDING_DROP || record.op == PENDING_FLUSH) begin
            $error("agent %0d line 0x%0h: eviction refused", id, line);
          end else if (record.retried || record.resent) begin
            $error("agent %0d line 0x%0h: %s refused twice", id, line, record.op.name());
          end else begin
            record.retried = 1'b1;
            retry_q.push_back(line);
          end
        end

        ROUT_UPGRADED: begin
          if (record.op != PENDING_UPGRADE || record.retried) begin
            $error("agent %0d line 0x%0h: upgraded answers %s", id, line, record.op.name());
          end else if (record.state != ST_S && record.state != ST_O) begin
            $error("agent %0d line 0x%0h: upgraded without a copy (state %s)", id, line,
                   record.state.name());
          end
          set_state(record, ST_M);
          send_done_ack(record, flit.hid);
          close_transaction(record);
        end

        ROUT_DROP_ACK: begin
          if (record.op != PENDING_DROP && record.op != PENDING_FLUSH) begin
            $error("agent %0d line 0x%0h: drop-ack answers %s", id, line, record.op.name());
          end
          evicts_done++;
          close_transaction(record);
          release_held(line);
        end

        default: ;
      endcase
    endfunction

    // Answers held during the eviction go out as no copy once its ack is in,
    // and a held stash snoop is then answered as a fresh one
    function void release_held(longint unsigned line);
      for (int i = 0; i < parked_q.size();) begin
        if (longint'(parked_q[i].line) == line) begin
          if (parked_q[i].op == SNP_STASH) answer_stash(parked_q[i]);
          else send_response(RIN_SNOOP_ACK, parked_q[i].hid, ST_I);
          parked_q.delete(i);
        end else begin
          i++;
        end
      end
    endfunction

    // Inbound data

    function void take_data_beat(dat_out_flit_t flit);
      if (!flit.beat) begin
        if (beat0_valid) $error("agent %0d: data beat 0 without beat 1", id);
        beat0_valid = 1'b1;
        beat0_flit = flit;
        return;
      end
      if (!beat0_valid || beat0_flit.line != flit.line || beat0_flit.txn != flit.txn ||
          beat0_flit.op != flit.op) begin
        $error("agent %0d line 0x%0h: data beat 1 without its beat 0", id, flit.line);
        beat0_valid = 1'b0;
        return;
      end
      beat0_valid = 1'b0;
      take_completion(beat0_flit, flit.data);
    endfunction

    function void take_completion(dat_out_flit_t flit, data_t beat1);
      longint unsigned line = longint'(flit.line);
      agent_line_c record = line_find(line);
      longint unsigned version;
      bit bad;

      if (record != null && record.op == PENDING_STASH && flit.op == DOUT_FILL) begin
        take_stash_fill(record, flit, beat1);
        return;
      end
      if (record == null || record.txn != flit.txn || record.retried ||
          (flit.op == DOUT_ATOMIC_OLD) != (record.op == PENDING_ATOMIC) ||
          !(record.op inside {PENDING_FETCH_SHARED, PENDING_FETCH_OWNED, PENDING_UPGRADE, PENDING_ATOMIC})) begin
        $error("agent %0d line 0x%0h: %s for txn %0d with no matching request", id, line,
               flit.op.name(), flit.txn);
        return;
      end
      if (flit.op == DOUT_ATOMIC_OLD) begin
        take_atomic_old(record, flit, beat1);
        return;
      end

      version = pattern_decode(line, flit.data, beat1, bad);
      if (bad) begin
        $error("agent %0d line 0x%0h: %s data does not fit the pattern (version %0d)", id,
               line, flit.op.name(), version);
      end
      sph_model_check_data(int'(id), longint'(line), longint'(version));

      if (record.op != PENDING_FETCH_SHARED ? flit.state != ST_M :
          flit.op == DOUT_FORWARD ? flit.state != ST_S : !(flit.state inside {ST_S, ST_E})) begin
        $error("agent %0d line 0x%0h: %s granted %s for %s", id, line, flit.op.name(),
               flit.state.name(), record.op.name());
      end

      record.version = version;
      set_state(record, flit.state);
      send_done_ack(record, flit.hid);
      close_transaction(record);
      make_room(line);
    endfunction

    // The slice recalled every copy before it sent the old line, ours included
    function void take_atomic_old(agent_line_c record, dat_out_flit_t flit, data_t beat1);
      atomic_args_t args = record.args;
      longint unsigned mask = args.wide ? '1 : 64'hffff_ffff;
      if (flit.state != ST_I) begin
        $error("agent %0d line 0x%0h: atomic-old carries state %s", id, record.line, flit.state.name());
      end
      if (record.state != ST_I) begin
        $error("agent %0d line 0x%0h: atomic-old while the line is still held in %s", id, record.line,
               record.state.name());
        set_state(record, ST_I);
      end
      void'(sph_model_atomic(int'(id), longint'(record.line), record.model_handle, {beat1, flit.data}));
      last_atomic_old = operand_value({beat1, flit.data}, args.word, args.wide);
      if (args.op == ATOMIC_ADD) begin
        longint unsigned key = counter_key(record.line, args.word);
        if (!atomic_added.exists(key)) atomic_added[key] = 0;
        atomic_added[key] = (atomic_added[key] + args.operand) & mask;
      end
      atomics_done++;
      send_done_ack(record, flit.hid);
      close_transaction(record);
    endfunction

    // The fill of an accepted stash is matched by its line, and its txn is zero
    function void take_stash_fill(agent_line_c record, dat_out_flit_t flit, data_t beat1);
      longint version;
      if (flit.txn != '0 || flit.state != ST_E) begin
        $error("agent %0d line 0x%0h: stash fill with txn %0d in %s, expected txn 0 in E", id, record.line,
               flit.txn, flit.state.name());
      end
      if ($isunknown({beat1, flit.data})) $error("agent %0d line 0x%0h: stash fill with unknown data", id, record.line);
      version = sph_model_stash_fill(int'(id), longint'(record.line), {beat1, flit.data});
      record.version = $unsigned(version);
      record.op = PENDING_NONE;
      outstanding--;
      stash_fills++;
      set_state(record, ST_E);
      send_done_ack(record, flit.hid);
      make_room(record.line);
    endfunction

    // A stash is taken only with no transaction on the line, and otherwise or
    // at will the agent declines. The slice never offers a line the agent holds.
    function void answer_stash(snp_flit_t snoop);
      longint unsigned line = longint'(snoop.line);
      agent_line_c record = line_get(line);
      bit decline;
      if (record.state != ST_I) begin
        $error("agent %0d line 0x%0h: stash snoop while the line is held in %s", id, line, record.state.name());
      end
      decline = record.state != ST_I || line_busy(line) || knobs.pct_stash_decline >= 100 ||
          (knobs.pct_stash_decline != 0 && ($urandom % 100) < knobs.pct_stash_decline);
      if (decline) begin
        stash_declines++;
        send_response(RIN_SNOOP_ACK, snoop.hid, ST_I);
        return;
      end

      // From the accept until the fill's done-ack leaves, the stash is the line's transaction
      record.op = PENDING_STASH;
      record.retried = 1'b0;
      record.resent = 1'b0;
      record.timed_out = 1'b0;
      record.issued = counted_cycle;
      record.follow = FOLLOW_NONE;
      record.directed = -1;
      outstanding++;
      stash_accepts++;
      send_response(RIN_STASH_ACCEPT, snoop.hid, ST_I);
    endfunction

    // Snoops are answered from the stable state whatever the line has pending

    function void take_snoop(snp_flit_t snoop);
      longint unsigned line = longint'(snoop.line);
      agent_line_c record = line_get(line);
      state_e state = record.state;

      snoops_seen++;
      if (record.op == PENDING_DROP || record.op == PENDING_FLUSH) begin
        parked_q.push_back(snoop);
        return;
      end

      unique case (snoop.op)
        SNP_FWD_SHARED: begin
          if (is_owner(state)) begin
            send_forward(record, snoop, ST_S);
            set_state(record, state == ST_E ? ST_S : ST_O);
            send_response(RIN_FWD_DONE, snoop.hid, record.state);
          end else begin
            send_response(RIN_SNOOP_ACK, snoop.hid, state);
          end
        end

        SNP_FWD_OWNED: begin
          set_state(record, ST_I);
          if (is_owner(state)) begin
            send_forward(record, snoop, ST_M);
            send_response(RIN_FWD_DONE, snoop.hid, ST_I);
          end else begin
            send_response(RIN_SNOOP_ACK, snoop.hid, state);
          end
        end

        SNP_KILL, SNP_KILL_ALL: begin
          set_state(record, ST_I);
          send_response(RIN_SNOOP_ACK, snoop.hid, state);
        end

        SNP_RECALL, SNP_RECOVER: begin
          set_state(record, ST_I);
          if (is_owner(state)) send_data(DIN_SNOOP_DATA, record, '0, snoop.hid, state);
          else send_response(RIN_SNOOP_ACK, snoop.hid, state);
        end

        SNP_COPY: begin
          if (is_owner(state)) send_data(DIN_SNOOP_DATA, record, '0, snoop.hid, state);
          else send_response(RIN_SNOOP_ACK, snoop.hid, state);
        end

        SNP_STASH: answer_stash(snoop);

        default: begin
          $error("agent %0d line 0x%0h: unknown snoop %0d", id, line, snoop.op);
          send_response(RIN_SNOOP_ACK, snoop.hid, state);
        end
      endcase
    endfunction

    // Operations, random or directed; each returns 0 when it cannot start yet

    function bit start_operation(operation_e kind, longint unsigned line, int directed,
                                           bit limited, atomic_args_t args = '0);
      agent_line_c record = line_get(line);
      bit room = txn_available() && (!limited || outstanding < knobs.max_outstanding);
      if (line_busy(line)) return 1'b0;

      unique case (kind)
        OPERATION_LOAD: begin
          if (record.state != ST_I) begin
            do_load(record);
            directed_finish(directed);
          end else if (room) begin
            issue_request(record, PENDING_FETCH_SHARED, FOLLOW_LOAD, directed);
          end else begin
            return 1'b0;
          end
        end

        OPERATION_STORE: begin
          if (record.state == ST_M || record.state == ST_E) begin
            do_store(record);
            directed_finish(directed);
          end else if (!room) begin
            return 1'b0;
          end else if (record.state == ST_I) begin
            issue_request(record, PENDING_FETCH_OWNED, FOLLOW_STORE, directed);
          end else begin
            issue_request(record, PENDING_UPGRADE, FOLLOW_STORE, directed);
          end
        end

        OPERATION_ATOMIC: begin
          if (!room) return 1'b0;
          issue_atomic(record, args, directed);
        end

        default: begin
          if (record.state == ST_I) begin
            directed_finish(directed);
          end else if (room) begin
            issue_evict(record, directed);
          end else begin
            return 1'b0;
          end
        end
      endcase
      return 1'b1;
    endfunction

    function int unsigned pick_unit(logic [15:0] units);
      int unsigned choices[$];
      for (int unsigned u = 0; u < 16; u++) begin
        if (units[u]) choices.push_back(u);
      end
      return choices[$urandom_range(choices.size() - 1, 0)];
    endfunction

    // Random arguments within the knobs; a compare-swap matches about half the time when we hold the line
    function bit random_args(agent_line_c record, output atomic_args_t args);
      atomic_op_e ops[$];
      logic [15:0] wide_units = knobs.atomic_wide_units & 16'h5555;
      args = '0;
      if (knobs.atomic_ops[0]) ops.push_back(ATOMIC_ADD);
      if (knobs.atomic_ops[1]) ops.push_back(ATOMIC_SWAP);
      if (knobs.atomic_ops[2]) ops.push_back(ATOMIC_CAS);
      if (ops.size() == 0 || (knobs.atomic_units == 0 && wide_units == 0)) return 1'b0;
      args.op = ops[$urandom_range(ops.size() - 1, 0)];
      args.wide = wide_units != 0 && (knobs.atomic_units == 0 || ($urandom % 100) < knobs.pct_wide);
      args.word = 4'(pick_unit(args.wide ? wide_units : knobs.atomic_units));
      args.operand = knobs.operand_max != 0 ? 64'($urandom_range(32'(knobs.operand_max), 1)) :
          {$urandom, $urandom};
      args.compare = {$urandom, $urandom};
      if (args.op == ATOMIC_CAS && record.state != ST_I && $urandom_range(1, 0) == 1) begin
        args.compare = operand_value({pattern_beat(record.line, record.version, 1),
                                      pattern_beat(record.line, record.version, 0)}, args.word, args.wide);
      end
      return 1'b1;
    endfunction

    function bit directed_waiting(longint unsigned line);
      foreach (directed_q[i]) begin
        if (directed_q[i].line == line) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Directed operations keep their order per line
    function void run_directed();
      bit blocked[longint unsigned];
      for (int i = 0; i < directed_q.size();) begin
        operation_t operation = directed_q[i];
        if (!blocked.exists(operation.line) &&
            start_operation(operation.kind, operation.line, operation.id, 1'b0, operation.args)) begin
          directed_q.delete(i);
        end else begin
          blocked[operation.line] = 1'b1;
          i++;
        end
      end
    endfunction

    function void run_random();
      longint unsigned line;
      int unsigned pick;
      if (!knobs.enable || knobs.line_count == 0) return;
      if (think != 0) begin
        think--;
        return;
      end

      line = pool_line();
      if (line_busy(line) || directed_waiting(line)) return;
      pick = $urandom_range(99, 0);
      if (pick < knobs.pct_load) void'(start_operation(OPERATION_LOAD, line, -1, 1'b1));
      else if (pick < knobs.pct_load + knobs.pct_store)
        void'(start_operation(OPERATION_STORE, line, -1, 1'b1));
      else if (pick < knobs.pct_load + knobs.pct_store + knobs.pct_evict)
        void'(start_operation(OPERATION_EVICT, line, -1, 1'b1));
      else if (pick < knobs.pct_load + knobs.pct_store + knobs.pct_evict + knobs.pct_atomic) begin
        atomic_args_t args;
        if (random_args(line_get(line), args)) void'(start_operation(OPERATION_ATOMIC, line, -1, 1'b1, args));
      end
      think = $urandom_range(knobs.think_max, 0);
    endfunction

    // A refused request goes out again only with both its retry and a grant in hand
    function void run_resends();
      while (grants_held != 0 && retry_q.size() != 0) begin
        agent_line_c record = line_find(retry_q.pop_front());
        if (record == null || !record.retried) continue;
        grants_held--;
        record.retried = 1'b0;
        record.resent = 1'b1;
        send_request(request_op(record.op), record, 1'b1);
      end
    endfunction

    function void sweep();
      longint unsigned idle[$];
      foreach (lines[line]) begin
        agent_line_c record = lines[line];
        if (record.op == PENDING_NONE) begin
          if (record.state == ST_I && !record.acking) idle.push_back(line);
        end else if (!record.timed_out && counted_cycle - record.issued > AGENT_TIMEOUT_CYCLES) begin
          record.timed_out = 1'b1;
          $error("agent %0d line 0x%0h: %s (txn %0d) not completed after %0d cycles", id,
                 line, record.op.name(), record.txn, AGENT_TIMEOUT_CYCLES);
        end
      end
      foreach (idle[i]) begin
        if (!directed_waiting(idle[i])) lines.delete(idle[i]);
      end
    endfunction

    function void reset_state();
      foreach (lines[line]) begin
        if (lines[line].state != ST_I) begin
          sph_model_set_state(int'(id), longint'(line), int'(ST_I));
        end
      end
      lines.delete();
      foreach (txn_busy[i]) txn_busy[i] = 1'b0;
      txn_next = 0;
      outstanding = 0;
      held_list.delete();
      grants_held = 0;
      think = 0;
      retry_q.delete();
      parked_q.delete();
      foreach (directed_q[i]) directed_finish(directed_q[i].id);
      foreach (directed_blocking[id]) directed_done[id] = 1'b1;
      directed_blocking.delete();
      directed_q.delete();
      req_q.delete();
      rsp_q.delete();
      ack_line_q.delete();
      dat_q.delete();
      fwd_q.delete();
      beat0_valid = 1'b0;
    endfunction

    function new(int unsigned agent_id);
      id = agent_id;
    endfunction

    function void configure(agent_knobs_t knobs_in);
      knobs = knobs_in;
      think = 0;
    endfunction

    // One clock edge: retire sent flits, take inbound ones, then start new work
    function void step(bit link_up, bit req_sent, bit rsp_sent, bit dat_sent, bit fwd_sent,
                       bit snp_valid, snp_flit_t snp_flit, bit rsp_valid, rsp_out_flit_t rsp_flit,
                       bit dat_valid, dat_out_flit_t dat_flit);
      cycle++;
      if (!partner_withholding) counted_cycle++;

      if (req_sent) void'(req_q.pop_front());
      if (rsp_sent) response_sent();
      if (dat_sent) void'(dat_q.pop_front());
      if (fwd_sent) void'(fwd_q.pop_front());

      if (rsp_valid && rsp_flit.dst != agent_t'(id)) begin
        $error("agent %0d: response for agent %0d", id, rsp_flit.dst);
      end else if (rsp_valid) begin
        take_response(rsp_flit);
      end
      if (dat_valid && dat_flit.dst != agent_t'(id)) begin
        $error("agent %0d: data for agent %0d", id, dat_flit.dst);
      end else if (dat_valid) begin
        take_data_beat(dat_flit);
      end
      if (snp_valid && snp_flit.dst != agent_t'(id)) begin
        $error("agent %0d: snoop for agent %0d", id, snp_flit.dst);
      end else if (snp_valid) begin
        take_snoop(snp_flit);
      end

      if (link_up) begin
        run_resends();
        run_directed();
        run_random();
      end
      if (cycle % AGENT_SWEEP_PERIOD == 0) sweep();
    endfunction

    function operation_t post(operation_e kind, longint unsigned line, bit blocking,
                              atomic_args_t args = '0);
      operation_t operation;
      operation.id = directed_next++;
      operation.kind = kind;
      operation.line = line;
      operation.args = args;
      directed_q.push_back(operation);
      if (blocking) directed_blocking[operation.id] = 1'b1;
      return operation;
    endfunction

    function bit take_done(int operation_id);
      if (!directed_done.exists(operation_id)) return 1'b0;
      directed_done.delete(operation_id);
      return 1'b1;
    endfunction

    function bit is_idle();
      return outstanding == 0 && parked_q.size() == 0 && directed_q.size() == 0 &&
          req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0 && fwd_q.size() == 0;
    endfunction

    function state_e state_of(longint unsigned line);
      agent_line_c record = line_find(line);
      return record == null ? ST_I : record.state;
    endfunction

    // Version of the held copy, or -1 without one
    function longint version_of(longint unsigned line);
      agent_line_c record = line_find(line);
      if (record == null || record.state == ST_I) return -1;
      return longint'(record.version);
    endfunction

    // Every held line is evicted, in no particular order
    function void evict_all();
      foreach (held_list[i]) void'(post(OPERATION_EVICT, held_list[i], 1'b0));
    endfunction

  endclass

endpackage
