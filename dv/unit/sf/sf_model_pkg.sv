// Reference model of the snoop filter for tb_sf
//
// Each set of the test pool keeps a base state and a log of the events that
// an unresolved lookup may or may not have seen. A lookup result is legal if
// it is legal for the set as read at some cycle between its acceptance and
// two cycles before the result. Operations that travel through the bank
// queue (lookups, evictions and victim reads) are applied in acceptance order,
// and completion writes and releases take effect for reads in later cycles.
package sf_model_pkg;

  import sph_cfg_pkg::*;
  import sph_pkg::*;

  typedef enum int {
    EV_WRITE,
    EV_RELEASE,
    EV_RECORD,
    EV_EVICT,
    EV_VICTIM,
    EV_READ
  } event_kind_e;

  // Slice number of the slice under test, for rebuilt line addresses
  slice_t slice_id;

  // Fault of one code word: 0 none, 1 single, 2 double
  class SetState;
    sf_tag_t tag[SF_WAYS];
    sf_dir_t dir[SF_WAYS];
    int tag_fault[SF_WAYS];
    int dir_fault[SF_WAYS];
    bit record_valid[NUM_HOME_IDS];
    int record_way[NUM_HOME_IDS];

    function new();
      for (int w = 0; w < SF_WAYS; w++) begin
        tag[w] = '0;
        dir[w] = '0;
        tag_fault[w] = 0;
        dir_fault[w] = 0;
      end
      for (int h = 0; h < NUM_HOME_IDS; h++) begin
        record_valid[h] = 1'b0;
        record_way[h]   = 0;
      end
    endfunction

    function SetState copy();
      SetState other;
      other = new();
      other.tag = tag;
      other.dir = dir;
      other.tag_fault = tag_fault;
      other.dir_fault = dir_fault;
      other.record_valid = record_valid;
      other.record_way = record_way;
      return other;
    endfunction

    function bit busy(int way);
      for (int h = 0; h < NUM_HOME_IDS; h++) begin
        if (record_valid[h] && record_way[h] == way) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Held by a tracker or slot. A done-ack entry's way is final.
    function bit live(int way);
      for (int h = 0; h < DONE_ACK_HID_BASE; h++) begin
        if (record_valid[h] && record_way[h] == way) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit valid(int way);
      return dir[way].kind != DIR_INVALID && dir[way].kind != DIR_RETIRED;
    endfunction
  endclass

  function automatic string describe(SetState state);
    string text;
    text = "";
    for (int w = 0; w < SF_WAYS; w++) begin
      text = {
        text,
        $sformatf(
            "\n    way %0d tag %h dir %h faults %0d/%0d busy %b",
            w,
            state.tag[w],
            state.dir[w],
            state.tag_fault[w],
            state.dir_fault[w],
            state.busy(
                w
            )
        )
      };
    end
    return text;
  endfunction

  class Event;
    event_kind_e kind;
    bit handoff;
    int next_hid;
    bit applied;
    bit expect_valid;
    sf_dir_t expect_dir;
    longint time_;
    longint seq;
    int hid;
    int way;
    sf_tag_t tag;
    sf_dir_t dir;
    bit write;
    agent_t agent;
    line_addr_t line;
    int tag_fault;
    int dir_fault;
    bit optional;
  endclass

  class Lookup;
    int hid;
    line_addr_t line;
    bit alloc;
    bit stash;
    longint accept;
    longint seq;
  endclass

  typedef struct {
    err_class_e class_;
    sf_index_t set;
    way_t way;
    line_addr_t line;
    agent_t agent;
    bit retire;
    bit optional;
  } expected_error_t;

  localparam sf_dir_t SHARED_ALL_DIR = '{kind: DIR_SHARED_ALL, default: '0};
  localparam sf_dir_t RETIRED_DIR = '{kind: DIR_RETIRED, default: '0};

  bit trace;

  class SetModel;
    sf_index_t index;
    SetState base;
    Event log[$];
    Lookup pending[$];
    longint last_result;
    expected_error_t expected[$];

    function new(sf_index_t set_index);
      index = set_index;
      base = new();
      last_result = 0;
    endfunction

    // Faults seen by a read: classified, and repaired in ways that are not held
    // by a tracker or slot. The record names the way's own line.
    function void read_faults(SetState state, bit commit, bit optional = 1'b0);
      for (int w = 0; w < SF_WAYS; w++) begin
        if (state.tag_fault[w] != 0 || state.dir_fault[w] != 0) begin
          if (commit) begin
            expected_error_t e;
            e.class_ = (state.tag_fault[w] == 2) ? ERR_SF_TAG_DOUBLE :
                (state.dir_fault[w] == 2) ? ERR_SF_DIR_DOUBLE : ERR_SF_SINGLE;
            e.set = index;
            e.way = way_t'(w);
            e.line = (state.tag_fault[w] == 2) ? '0 : {state.tag[w], index, slice_id};
            e.agent = '0;
            e.retire = state.tag_fault[w] == 2 && !state.live(w);
            e.optional = optional;
            expected.push_back(e);
            if (trace) begin
              $display("model: expect class %0d set %0d way %0d busy %b line %h optional %b",
                       e.class_, index, w, state.busy(w), e.line, optional);
            end
          end
          if (!state.live(w)) begin
            if (state.tag_fault[w] == 2) begin
              state.tag[w] = '0;
              state.dir[w] = RETIRED_DIR;
            end else if (state.dir_fault[w] == 2) begin
              state.dir[w] = SHARED_ALL_DIR;
            end
            state.tag_fault[w] = 0;
            state.dir_fault[w] = 0;
          end
        end
      end
    endfunction

    function bit has_faults(SetState state);
      for (int w = 0; w < SF_WAYS; w++) begin
        if (state.tag_fault[w] != 0 || state.dir_fault[w] != 0) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void apply(SetState state, Event e, bit commit);
      case (e.kind)
        EV_WRITE: begin
          if (e.write) begin
            state.tag[e.way] = e.tag;
            state.dir[e.way] = e.dir;
            state.tag_fault[e.way] = e.tag_fault;
            state.dir_fault[e.way] = e.dir_fault;
          end
          if (e.handoff && state.record_valid[e.hid]) begin
            state.record_valid[e.next_hid] = 1'b1;
            state.record_way[e.next_hid] = state.record_way[e.hid];
          end
          state.record_valid[e.hid] = 1'b0;
        end
        EV_RELEASE: state.record_valid[e.hid] = 1'b0;
        EV_RECORD: begin
          state.record_valid[e.hid] = 1'b1;
          state.record_way[e.hid]   = e.way;
        end
        EV_READ: read_faults(state, commit, e.optional);
        EV_EVICT: evict(state, e, commit);
        EV_VICTIM: victim(state, e, commit);
        default: ;
      endcase
    endfunction

    function void evict(SetState state, Event e, bit commit);
      int way;
      bit exempt;
      bit listed;
      dir_live_t live;
      read_faults(state, commit);
      way = -1;
      exempt = 1'b0;
      for (int w = 0; w < SF_WAYS; w++) begin
        if (state.dir[w].kind == DIR_RETIRED) exempt = 1'b1;
        if (state.valid(w) && state.dir[w].kind == DIR_SHARED_ALL) exempt = 1'b1;
        if (state.valid(w) && state.tag[w] == line_tag(e.line)) way = w;
      end
      listed = 1'b0;
      if (way >= 0) begin
        live = dir_decode(state.dir[way]);
        listed = (live.owner_valid && live.owner == e.agent)
            || (live.kind == DIR_EXACT && live.sharers[e.agent])
            || (live.kind == DIR_COUNT && live.count != 0);
        state.dir[way] = dir_encode(dir_remove(live, e.agent));
      end
      if (commit && !exempt && !listed) begin
        expected_error_t x;
        x.class_ = ERR_PROTOCOL;
        x.set = index;
        x.way = '0;
        x.line = e.line;
        x.agent = e.agent;
        x.retire = 1'b0;
        x.optional = 1'b0;
        expected.push_back(x);
      end
    endfunction

    // The named way as a victim read sees it. The way is reserved, so a lost
    // tag can only be the victim's, and a field that still shows a copy is
    // answered as shared by all.
    function void named_view(SetState state, Event e, output bit match, output sf_dir_t dir);
      int w;
      w = e.way;
      if (state.tag_fault[w] == 2) begin
        match = state.dir_fault[w] == 2 || state.valid(w);
        dir = SHARED_ALL_DIR;
      end else begin
        dir = (state.dir_fault[w] == 2) ? SHARED_ALL_DIR : state.dir[w];
        match = dir.kind != DIR_INVALID && dir.kind != DIR_RETIRED && state.tag[w] == e.tag;
      end
      if (!match) dir = '0;
    endfunction

    function void victim(SetState state, Event e, bit commit);
      bit match;
      sf_dir_t dir;
      named_view(state, e, match, dir);
      read_faults(state, commit);
      if (commit) begin
        e.applied = 1'b1;
        e.expect_valid = match;
        e.expect_dir = dir;
      end
      if (match) begin
        state.tag[e.way] = '0;
        state.dir[e.way] = '0;
        state.tag_fault[e.way] = e.tag_fault;
        state.dir_fault[e.way] = e.dir_fault;
      end
    endfunction

    // Expected answer of a victim read, from the state just before it
    function void victim_expect(Event e, output bit match, output sf_dir_t dir);
      SetState state;
      if (e.applied) begin
        match = e.expect_valid;
        dir = e.expect_dir;
        return;
      end
      state = base.copy();
      foreach (log[i]) begin
        if (log[i] == e) break;
        apply(state, log[i], 1'b0);
      end
      named_view(state, e, match, dir);
    endfunction

    // State after every logged event, for picking evictions and final checks
    function SetState latest();
      SetState state;
      state = base.copy();
      foreach (log[i]) apply(state, log[i], 1'b0);
      return state;
    endfunction

    function bit queued(Event e);
      return e.kind == EV_EVICT || e.kind == EV_VICTIM;
    endfunction

    function void fold();
      longint min_accept;
      longint min_seq;
      min_accept = 64'h7fff_ffff_ffff_ffff;
      min_seq = 64'h7fff_ffff_ffff_ffff;
      foreach (pending[i]) begin
        if (pending[i].accept < min_accept) min_accept = pending[i].accept;
        if (pending[i].seq < min_seq) min_seq = pending[i].seq;
      end
      while (log.size() > 0) begin
        if (queued(log[0]) ? (log[0].seq >= min_seq) : (log[0].time_ >= min_accept)) begin
          break;
        end
        apply(base, log[0], 1'b1);
        void'(log.pop_front());
      end
    endfunction

    // Set as read at cycle read_cycle by lookup
    function SetState state_at(Lookup lookup, longint read_cycle);
      SetState state;
      state = base.copy();
      foreach (log[i]) begin
        if (queued(log[i]) ? (log[i].seq < lookup.seq) : (log[i].time_ < read_cycle)) begin
          apply(state, log[i], 1'b0);
        end
      end
      return state;
    endfunction

    // Legality of one result against one state; an empty string is legal.
    // A victim is an invalid way, else a way with no owner, else any way that
    // is not busy, and among those allowed it is the first one above the last
    // victim of the bank (last_victim), wrapping around. A stash lookup holds
    // the hit way, or on a miss an invalid way that is not busy, or nothing,
    // and never parks or takes a victim.
    function string judge(Lookup lookup, SetState read_state, sf_lookup_rsp_t rsp, bit hit_reserved,
                          int last_victim, output bit faults_seen);
      SetState state;
      bit lost[SF_WAYS];
      int hit_way;
      bit any_free;
      bit any_candidate;
      bit any_no_owner;
      bit retired;
      int way;
      sf_dir_t view[SF_WAYS];
      state = read_state.copy();
      faults_seen = has_faults(state);
      for (int w = 0; w < SF_WAYS; w++) begin
        lost[w] = state.live(w) && state.tag_fault[w] == 2;
        view[w] = (state.live(w) && state.tag_fault[w] != 2 && state.dir_fault[w] == 2) ?
            SHARED_ALL_DIR : state.dir[w];
      end
      read_faults(state, 1'b0);
      hit_way = -1;
      any_free = 1'b0;
      any_candidate = 1'b0;
      any_no_owner = 1'b0;
      retired = 1'b0;
      for (int w = 0; w < SF_WAYS; w++) begin
        if (!lost[w] && !state.live(w)) view[w] = state.dir[w];
        if (!lost[w] && view[w].kind == DIR_RETIRED) retired = 1'b1;
        if (!lost[w] && view[w].kind != DIR_INVALID && view[w].kind != DIR_RETIRED) begin
          if (state.tag[w] == line_tag(lookup.line)) begin
            if (hit_way >= 0) return "two ways hold the line";
            hit_way = w;
          end
          if (!state.busy(w)) begin
            any_candidate = 1'b1;
            if (!view[w].owner_valid) any_no_owner = 1'b1;
          end
        end
        if (!lost[w] && view[w].kind == DIR_INVALID && !state.busy(w)) any_free = 1'b1;
      end

      if (hit_way >= 0) begin
        if (!rsp.hit) return "expected a hit";
        if (int'(rsp.way) != hit_way) return "hit in the wrong way";
        if (rsp.dir != view[hit_way]) begin
          return $sformatf("hit directory differs: expected %h got %h", view[hit_way], rsp.dir);
        end
        if (rsp.recover != (view[hit_way].kind == DIR_SHARED_ALL)) return "recover on hit";
        if (rsp.need_victim || rsp.park) return "hit with victim or park";
        if (hit_reserved != state.busy(hit_way)) return "reserved-way flag";
        if (rsp.stash_way != lookup.stash) return "stash way flag on a hit";
        return "";
      end

      if (rsp.hit) return "unexpected hit";
      if (hit_reserved) return "reserved-way flag on a miss";
      if (rsp.recover != retired) return "recover on miss";
      way = int'(rsp.way);
      if (lookup.stash) begin
        if (rsp.need_victim || rsp.park) return "stash with victim or park";
        if (any_free && !rsp.stash_way) return "stash took no free way";
        if (!any_free && rsp.stash_way) return "stash way without a free way";
        if (any_free && (lost[way] || view[way].kind != DIR_INVALID || state.busy(way))) begin
          return "stash way is not free";
        end
        return "";
      end
      if (rsp.stash_way) return "stash way without stash";
      if (!lookup.alloc) begin
        if (rsp.need_victim || rsp.park) return "victim or park without alloc";
        return "";
      end
      if (any_free) begin
        if (rsp.need_victim || rsp.park) return "victim or park with a free way";
        if (lost[way] || view[way].kind != DIR_INVALID || state.busy(way)) begin
          return "reserved way is not free";
        end
        return "";
      end
      if (any_candidate) begin
        int expected_way;
        expected_way = -1;
        for (int step = 1; step <= SF_WAYS; step++) begin
          int w;
          w = (last_victim + step + SF_WAYS) % SF_WAYS;
          if (expected_way < 0 && !lost[w] && !state.busy(w) && state.valid(w)
              && (!any_no_owner || !view[w].owner_valid)) begin
            expected_way = w;
          end
        end
        if (!rsp.need_victim || rsp.park) return "expected a victim";
        if (lost[way] || state.busy(way) || !state.valid(way)) return "victim way not allowed";
        if (any_no_owner && view[way].owner_valid) return "victim has an owner";
        if (way != expected_way) begin
          return $sformatf("victim way %0d, expected %0d after %0d", way, expected_way, last_victim);
        end
        if (rsp.victim.tag != state.tag[way] || rsp.victim.dir != view[way]) begin
          return $sformatf(
              "victim entry differs: expected %h %h got %h %h",
              state.tag[way],
              view[way],
              rsp.victim.tag,
              rsp.victim.dir
          );
        end
        return "";
      end
      if (!rsp.park || rsp.need_victim) return "expected park";
      return "";
    endfunction
  endclass

endpackage
