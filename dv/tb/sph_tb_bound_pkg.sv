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
  function automatic cycles_t run_bound(terms_t t, int unsigned agents);
    return t.lookup + 2 * t.victim + t.snoop + 2 * t.memory_read + t.memory_write + t.done_ack +
        9 * t.accept + cycles_t'(agents) * (2 * t.accept + 2) + 14;
  endfunction

  function automatic cycles_t tracker_bound(terms_t t, int unsigned agents, int unsigned rounds);
    return cycles_t'(rounds) * round_bound(t) + run_bound(t, agents);
  endfunction

endpackage
