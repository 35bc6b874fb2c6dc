Known issues
============

Every unit of the slice is built and wired, and no port of ``sph_top`` is tied
off. The missed targets and the weaknesses found by tests, probes or reading
are listed below, each with its reason.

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
   * - Synthesis misses 2083 ps before repair by 172.5 ps on the large build
       and by 180.0 ps on the small one, both on a tracker's ``state_q`` into
       its own error record and live directory state. The tool's estimate
       after repair meets it by 45.7 ps and 6.6 ps (``make synth``).
     - The register block and the I/O bridge were repaired in the RTL and
       have positive slack. The remaining paths need a pipeline stage in
       their units, and concrete fixes are worked out but not applied: the
       tracker's error record taken from registered causes and absorbed
       evictions applied one cycle late, a registered error output of the
       engine, the write-back done decode taken out of two arbiter requests
       in the memory master, the atomic ALU's old-word select in a stage of
       its own, and a registered wake head in lane R. Place and route has not
       been run.
   * - ``sph_tracker`` has about 750 lines that are not comments, past the
       limit of about 600 lines of logic, and ``sph_sf_bank``,
       ``sph_sf_pipe`` and ``sph_mem_wb`` are close to it.
     - Three parts of the tracker were split out (data slot, done-ack name,
       release stage). Its port list and register declarations make up much
       of what is left, and a further split has to cut its state machine.
   * - ``CNT_SPEC_DROPPED`` counts only speculative reads whose beats were
       discarded because the data slot held or expected other data. A read
       made useless by a forward lands in the slot unused and is not counted,
       so ``regs_reset_access`` fails on both builds (listed in
       ``dv/known_failures.txt``).
     - The event comes from the memory master's drop flag. Counting every
       unused read needs the tracker's final data source, and several
       trackers can settle in one cycle, so the event has to become a count
       or be queued.
   * - ``victim_under_load`` at slice 3 on the large build fails with a
       reference-model error (listed in ``dv/known_failures.txt``).
     - A back-invalidation slot leaves out of its kill-all broadcast an agent
       whose drop it absorbed before the snoops went out, because that agent
       no longer holds the line. The specification sends kill-all to every
       agent but the owner, and the model waits for the left-out agent's
       answer. The slot's choice looks safe, but either the specification
       and the model must allow it or the slot must snoop every agent. The
       same run passed on the previous revision, where the timing never
       produced this case.
   * - ``io_hammer_one_line`` and ``io_random_mix`` fail on the large build
       on their progress floors (5 I/O accesses finish in the hammering run,
       and too few in the random mix). Both pass on the small build, and the
       hammering bound holds on both (at most 32 requests served ahead of an
       I/O access on the large build).
     - An I/O access takes about 600 cycles under random traffic on the
       large build, because the bridge waits behind every agent for the line
       and for resend grants. Whether that is the expected share for one port
       among 32 agents or a slow path in the bridge or the ingress has not
       been worked out.
   * - The reference model's home plan leaves out lines written by the I/O
       bridge, so snoops sent for I/O accesses are checked only by the
       directed I/O tests. Their snoop filter entries are still compared with
       the caches at every quiet point.
     - I/O transactions have no request on the agent links for the model to
       follow. Feeding the bridge's requests to the model is the next step.
   * - An error that a completion write removes between a lookup's first
       read and its replay is never logged.
     - The replay reads the set again after the queued writes, and by then
       the way holds the new entry. Only a busy way can be written in that
       window, and errors in busy ways are only logged anyway.
   * - Line coverage is measured (``make coverage``: 99 % of 1,543 points in
       ``rtl/``) and not yet gated. Verilator counts each branch arm as its
       own point, and no separate branch figure is reported.
     - The coverage gate joins CI once every unit runs at the top level.
   * - Two of the 38 rows of ``dv/mutants.tsv`` survive their unit testbench
       and are listed in ``dv/known_failures.txt``: M33 (the reset value of a
       back-invalidation slot's write-back flag) and M40 (the write-back
       buffer's reset loop running one index past the end). Two more are
       waived as equivalent in the table with their reasons (M24, M26). Rows
       M35 to M40 were drawn for the register block, the I/O bridge and the
       memory master before any run of them, and M35 to M39 are caught
       (``make mutants``).
     - Both survivors are most likely equivalent: the flag is loaded before it
       is read, and a write to index 16 of a 16-entry array has no effect.
       No proof has been run, and a third waiver is not allowed.
   * - Two deliberate test bugs of ``dv/test_bugs.tsv`` (B02, a count-mode
       drop that does not lower the count, and B04, count mode entered at
       four sharers) are not shown to be caught (``make test-bugs``).
     - The large random mix and hammering one line never reach those
       package lines, and the count-mode overflow test they name needs its
       own check of the stored count.
   * - CI (``.ci/run`` from a fresh clone) takes 37 minutes against the
       ten-minute aim: lint 65 s, elab 2 s, the 38 fault copies 1,228 s
       (34 caught, 2 waived, 2 known survivors) and the tests 902 s (170 runs
       pass, 6 known failures).
     - Each fault copy builds its own unit testbench, four at a time. The
       top-level builds now take a few minutes, since every test runs from its
       own initial block, and the longest build is the snoop filter's unit
       testbench. Lint time is mostly Verilator unrolling the loops of
       ``sph_sf_lookup``.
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
