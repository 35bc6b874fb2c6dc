Known issues
============

The slice serves coherent reads, writes, upgrades and evictions end to end.
The units below are specified in the interface specification and not built
yet, and until they are, their ports are held in the idle state given here.
Missed targets and weaknesses found by tests, probes or reading follow.

.. list-table:: Not built yet
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - There is no back-invalidation engine. A request that misses in a set
       whose ways are all valid gives its reserved way back and looks up again
       on every wake of its bank, so it waits until an eviction frees a way.
     - Capacity eviction comes after the race handling in the build order.
       The snoop filter holds twice the cached lines, and no listed test
       fills a set.
   * - Recover broadcasts are issued by the trackers, but nothing can create a
       shared-by-all entry or a retired way yet, because error injection is
       driven by the register block. The recover path has no top-level test.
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
   * - The top level has no input for the slice's own number, so a line
       address rebuilt from the snoop filter (a victim or an error record)
       carries zero select bits.
     - The filter does not store the select bits. Only slice 0 is correct
       until a strap input is added, which the back-invalidation engine
       needs.

.. list-table:: Missed targets and open weaknesses
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - ``throughput_uniform`` on the large build reaches 0.475 requests per
       cycle against the 0.5 target, with 59.5 of 64 trackers in use
       (``make test``, listed in ``dv/known_failures.txt``).
     - A tracker is held about 127 cycles against the 114 of the budget:
       107 until the memory read returns, 4 to the first data flit, 12 for
       the fill and done-ack round trip, and 4 to write and release. Two
       attempts did not close it (writing the entry before the done-ack
       broke two race tests and gave 0.480). The next step is freeing the
       tracker before the done-ack, with a separate table that keeps the
       line busy.
   * - Memory data does not cut through to the data link. A fill starts one
       cycle after the read's last beat is in the data buffer.
     - The data buffer already sustains one flit a cycle, and cut-through
       only shortens the tracker hold time.
   * - Synthesis meets 2083 ps by its own layout estimate with 28 ps to spare
       on the large build and 16 ps on the small one (``make synth``).
       Before repair, paths from the tracker state through the 64-way
       arbiters, from the lookup result into the trackers, and the eviction's
       directory re-encode in a snoop-filter bank miss by up to 166 ps.
     - Each of these paths has a known RTL fix (one-hot arbiter masks, a
       registered decision input, removing an agent in the pointer form).
       Place and route has not been run.
   * - Synthesis reports reads that can pass the end of arrays whose size is
       not a power of two (hazard wait lists, busy records, FIFOs).
     - The indices stay in range by construction, but synthesis and
       simulation may disagree if they do not.
   * - Line coverage is measured (``make coverage``: 99 % of 1,543 points in
       ``rtl/``) and not yet gated. Verilator counts each branch arm as its
       own point, and no separate branch figure is reported.
     - The coverage gate joins CI once every unit runs at the top level.
   * - Eleven of the thirty one-line faults of ``dv/mutants.tsv`` survive the
       unit testbench named in their row (``make mutants``), and one more is
       equivalent and waived in the table. Each survivor is listed in
       ``dv/known_failures.txt``.
     - The unit testbenches check results, not arbiter fairness, and most
       survivors are reset values that are rewritten before use. The
       snoop-filter survivor that loses a wake between a lookup's read and its
       result (M30) points at a missing directed test of that window.
   * - CI takes about half an hour against the ten-minute aim, most of it
       building the two top-level testbenches and the thirty fault copies.
     - The large top-level testbench alone takes several minutes to compile.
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
   * - A back-invalidation slot writes victim data to memory only when the
       owner answered M or O.
     - Data from an E owner equals memory.
