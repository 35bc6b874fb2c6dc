Known issues
============

The slice serves coherent reads, writes, upgrades and evictions end to end,
and frees snoop-filter ways by back-invalidation. The units below are
specified in the interface specification and not built yet, and until they
are, their ports are held in the idle state given here. Missed targets and
weaknesses found by tests, probes or reading follow.

.. list-table:: Not built yet
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - Recover broadcasts are issued by the trackers and by back-invalidation
       slots, but nothing can create a shared-by-all entry or a retired way
       yet, because error injection is driven by the register block. The
       recover path has no top-level test.
     - Error injection and the error log come with the register block.
   * - The atomic ALU is missing, and agents must not send atomic requests.
       One that arrives is logged as a protocol error and gets no completion.
     - Atomics are last in the build order.
   * - The I/O bridge is missing. ``s_axi_awready_o``, ``s_axi_wready_o`` and
       ``s_axi_arready_o`` are held low, and no response is sent.
     - The bridge is last in the build order. An I/O master simply waits, and
       nothing it sends is lost.
   * - The APB registers and the error log are missing. ``apb_pready_o`` is
       held high, ``apb_pslverr_o`` high and ``apb_prdata_o`` zero, so every
       access ends at once with an error. Speculative reads are always
       enabled, and error events are not recorded.
     - The registers are last in the build order.
   * - ``irq_o`` is held low.
     - It is driven by the error log, which is missing.

.. list-table:: Missed targets and open weaknesses
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - ``throughput_uniform`` on the large build reaches 0.477 requests per
       cycle against the 0.5 target, with 58 of 64 trackers in use on
       average and 1.4 of 16 done-ack entries (``make test``, listed in
       ``dv/known_failures.txt``).
     - The done-ack table, the early snoop filter write and memory
       cut-through are built and their directed tests pass, but a fill from
       memory goes to the router as soon as its read is out and binds its
       done-ack entry there, so an entry is held for the whole memory latency
       and only about a quarter of the fills and forwards find one free. A
       trial that sent the fill only when its read had returned gave every
       fill an entry and cut trackers in use to 53.7, but still 0.476,
       because the write-back buffer (12.8 of 16 entries on average, full at
       times) then held back the flushes that full caches send before each
       miss, and it gave up cut-through, so it was not kept. This is the
       third attempt at the target (0.475, then 0.480 in a reverted trial).
       The next steps are binding the entry when the fill leaves the router
       and shortening write-back entry hold times.
   * - Synthesis misses 2083 ps before repair by 239.6 ps on the large build
       (a tracker's ``state_q`` into its own ``live_q``) and by 192.3 ps on
       the small one (the write-back buffer's ``b_entry_q`` into its AW
       FIFO). The tool's estimate after repair meets it by 3.2 ps and 2.4 ps
       (``make synth``).
     - Two rounds of RTL repair removed the decision path, the tracker
       arbiters and the eviction re-encode from the worst paths. The tracker
       state update and the write-back buffer's entry compares need a
       pipeline stage each. Place and route has not been run.
   * - Line coverage is measured (``make coverage``: 99 % of 1,543 points in
       ``rtl/``) and not yet gated. Verilator counts each branch arm as its
       own point, and no separate branch figure is reported.
     - The coverage gate joins CI once every unit runs at the top level.
   * - One of the 32 one-line faults of ``dv/mutants.tsv`` (M33, the reset
       value of a back-invalidation slot's write-back flag) survives its unit
       testbench and is listed in ``dv/known_failures.txt``. Two more are
       waived as equivalent in the table with their reasons (M24, M26), and
       the other 29 are caught (``make mutants``). Two rows left the table
       because their lines were rewritten away (M04, M21), and six followed
       their line to its new form with the same fault (M08, M09, M17, M22,
       M27, M28).
     - M33 is most likely equivalent, because the flag is loaded before it
       is read, but no proof has been run, and a third waiver is not allowed.
   * - Two deliberate test bugs of ``dv/test_bugs.tsv`` (B02, a count-mode
       drop that does not lower the count, and B04, count mode entered at
       four sharers) are not shown to be caught (``make test-bugs``).
     - The large random mix and hammering one line never reach those
       package lines, and the count-mode overflow test they name needs its
       own check of the stored count.
   * - CI (``.ci/run`` from a fresh clone) takes 35 minutes against the
       ten-minute aim: lint 63 s, elab 2 s, the 32 fault copies 1,153 s and
       the tests 870 s (121 runs pass, one known failure).
     - Each fault copy builds its own unit testbench, four at a time, and the
       test step compiles fourteen testbenches from an empty compiler cache,
       the large top-level one for about ten minutes. Lint time is mostly
       Verilator unrolling the loops of ``sph_sf_lookup``.
   * - The hazard unit's proof (``make formal``) is complete for 2 trackers,
       the 4 slots and 1 done-ack entry. With 4 trackers and 2 done-ack
       entries it had not finished after 15 minutes.
     - The proof covers every kind of entry and the hand-off between them,
       which the smallest size already exercises.
   * - The protocol and pipeline models (``make model``) were not re-run
       after the back-invalidation engine and the done-ack table were built,
       and the protocol model has no done-ack entry.
     - Both parts are covered by directed and random top-level tests and by
       the snoop-filter and engine unit testbenches.
   * - The memory error response knob of the testbench memory is not used by
       any listed test.
     - Errors are only recorded by the register block, which is missing.
   * - The protocol model checks one line with three agents, and the
       pipeline model three lines in one set.
     - Two lines, or a second set, take the checker past five minutes
       (``doc/protocol_model.rst``).

The plan left the points below open, and the interface specification settles
them as follows.

.. list-table:: Settled in the specification
   :header-rows: 1
   :widths: 45 55

   * - Choice
     - Reason
   * - Snoop-data is the whole answer to recall, recover or copy from an
       owner, with no separate snoop-ack.
     - One answer per snoop keeps the counting rule simple.
   * - An owner in E answers recall, recover and copy with data.
     - The slice cannot tell whether E has silently become M.
   * - A forward that finds S or I is answered with snoop-ack and the state
       is kept.
     - The owner has dropped its copy, and the slice then supplies the data.
   * - Resend grants belong to an agent, not to a request, and their ``txn``
       and ``line`` fields are not used.
     - Grants and retries cross on the network, so a grant cannot name the
       request reliably.
   * - While grants are owed, freed trackers go to them first and new
       requests are retried.
     - Otherwise new requests could starve a refused one, breaking the
       one-retry bound.
   * - A request with ``resend`` set and no grant outstanding is logged and
       handled as a new request.
     - It is an agent error, and refusing it as usual cannot hang the slice.
   * - The E or S state of a fill is fixed at the decision, so a requester
       left alone by later drops can still get S.
     - The decision is the only point where the slice holds a complete view.
   * - An agent owes an answer from the decision that makes it a target.
     - An eviction can be absorbed before the snoop leaves the slice.
   * - The slice sends the two beats of a data packet in consecutive cycles,
       and partners may leave gaps.
     - Agents and the testbench then need no reassembly across packets.
   * - ``link_up_o`` rises within ``SF_BANK_SETS`` + 16 cycles, and the
       initial credits follow within 16 cycles.
     - A bound is needed for reset tests, and it leaves room for pipeline
       stages.
   * - A partner's outbound buffer holds 1 to 31 flits, and at least 2 on
       the data link.
     - The credit counters are 5 bits wide, and a data packet needs two
       credits to start.
   * - The atomic offset is ``atomic_word`` times 4, and atomic-old carries
       the whole old line.
     - The 4-bit field covers 16 words of 4 bytes, and a line packet reuses
       the data format.
   * - Compare-swap writes the line to memory whether or not it matches.
     - Every atomic then ends the same way.
   * - Supported I/O accesses are single beats or INCR bursts of at most 32
       bytes a beat inside one line. A refused write takes all its beats.
     - The bridge makes one line transaction per access, and the master must
       see a complete AXI exchange.
   * - An I/O write recalls the owner only when it leaves bytes unwritten,
       and writes partial strobes when no cache owned the line.
     - A full write needs no old data.
   * - A flush from an unlisted agent is written to memory.
     - The slice cannot tell which copy is right, and a correct directory never
       produces this case.
   * - Unused op codes and unexpected answers are dropped and logged.
     - Dropping keeps the slice running, and the log shows the fault.
   * - The register map, reset values, log depth of 8 and counter set are as
       the specification gives them.
     - The plan named the registers but no layout.
   * - A victim read that finds a double-bit error in the named way's tag
       answers with a shared-by-all entry, and the slot recovers by broadcast.
     - Only the victim's tag can have been in that way, and answering with no
       entry would leave its holders unrecalled.
   * - A back-invalidation slot writes victim data to memory only when the
       owner answered M or O.
     - Data from an E owner equals memory.
