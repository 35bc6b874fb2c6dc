// A tracker's hold-time bound, shared by the testbench and the tracker proof
package sph_tb_bound_pkg;

  /* verilator coverage_off */

  typedef logic [31:0] cycles_t;

  // Latencies of a tracker's neighbours, each the largest allowed
  typedef struct packed {
    cycles_t snoop;         // S, snoop answer after its job is taken
    cycles_t memory_read;   // R, read data after the read is taken
    cycles_t memory_write;  // W, write done after the write is taken
    cycles_t accept;        // A, a port takes a request or finishes a started one
    cycles_t done_ack;      // D, done-ack after the completion or forward starts
    cycles_t lookup;        // L, lookup result after allocation or a relook
    cycles_t victim;        // V, wake after a park, slot outcome, victim read
  } terms_t;

  // A lookup that ends in a park or a refusal: from its start (the allocation
  // or a relook taken) to the next relook taken
  function automatic cycles_t round_bound(terms_t t);
    return t.lookup + 2 * t.victim + 3 * t.accept + 4;
  endfunction

  // The last lookup, from its start to the free tracker: the victim claim and
  // read, two jobs and their answers, a read that waits behind one in flight,
  // the completion and its done-ack, the memory and snoop filter writes, the
  // release, and one rewrite or release again for each absorbed eviction
  function automatic cycles_t run_bound(terms_t t, int unsigned agents, bit stash = 1'b0);
    return t.lookup + 2 * t.victim + t.snoop + 2 * t.memory_read + t.memory_write + t.done_ack +
        9 * t.accept + cycles_t'(agents) * (2 * t.accept + 2) + 14 + (stash ? stash_bound(t) : '0);
  endfunction

  // What a stashed write adds: the stash snoop's answer, the fill's start and
  // last beat with the port it waits for, and the target's done-ack
  function automatic cycles_t stash_bound(terms_t t);
    return t.snoop + t.done_ack + 3 * t.accept;
  endfunction

  function automatic cycles_t tracker_bound(terms_t t, int unsigned agents, int unsigned rounds, bit stash = 1'b0);
    return cycles_t'(rounds) * round_bound(t) + run_bound(t, agents, stash);
  endfunction

  // Latencies of the tracker proof. A segment's bound in simulation takes each
  // term as seen in the transaction, and never below these, because the bound
  // is proved at these terms and not below them.
  localparam terms_t PROOF_TERMS = '{
      snoop: 2,
      memory_read: 2,
      memory_write: 1,
      accept: 1,
      done_ack: 2,
      lookup: 1,
      victim: 1
  };

  function automatic terms_t larger_terms(terms_t a, terms_t b);
    terms_t t;
    t.snoop = (a.snoop > b.snoop) ? a.snoop : b.snoop;
    t.memory_read = (a.memory_read > b.memory_read) ? a.memory_read : b.memory_read;
    t.memory_write = (a.memory_write > b.memory_write) ? a.memory_write : b.memory_write;
    t.accept = (a.accept > b.accept) ? a.accept : b.accept;
    t.done_ack = (a.done_ack > b.done_ack) ? a.done_ack : b.done_ack;
    t.lookup = (a.lookup > b.lookup) ? a.lookup : b.lookup;
    t.victim = (a.victim > b.victim) ? a.victim : b.victim;
    return t;
  endfunction

`ifndef SYNTHESIS
  // Segments of every tracker in one run, for the summary line
  int unsigned segments = 0;
  cycles_t longest_segment = 0;
  cycles_t longest_segment_bound = 0;
  string longest_segment_tracker = "none";
  cycles_t closest_segment = 0;
  cycles_t closest_segment_bound = 0;
  string closest_segment_tracker = "none";
  int unsigned segments_over = 0;
  bit segment_summary_done = 1'b0;

  function automatic void record_segment(cycles_t length, cycles_t bound, string tracker);
    segments++;
    if (length > bound) segments_over++;
    if (length > longest_segment) begin
      longest_segment = length;
      longest_segment_bound = bound;
      longest_segment_tracker = tracker;
    end
    if (longint'(length) * longint'(closest_segment_bound) >= longint'(closest_segment) * longint'(bound)) begin
      closest_segment = length;
      closest_segment_bound = bound;
      closest_segment_tracker = tracker;
    end
  endfunction
`endif

endpackage
