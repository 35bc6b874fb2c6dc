Known issues
============

Every unit of the slice is built and wired, and no port of ``sph_top`` is tied
off. The missed targets and the weaknesses found by tests, probes or reading
are listed below, each with its reason. Each figure names the make target that
measured it.

.. list-table:: Missed targets and open weaknesses
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - ``throughput_uniform`` on the large build reaches 0.490 requests
       per cycle against the 0.5 target (``make coverage``, listed in
       ``dv/known_failures.txt``). The outbound
       data link carries 0.980 flits per cycle and sat idle in 161 of 8,000
       cycles while fills waited. AXI read data runs at 0.981 beats per cycle
       and is never held back. The best figure, 0.491, came from a soak seed
       (``make soak``).
     - Done-ack names are now chosen when a completion or forward starts on
       its link, the write-back buffer has 32 entries with at most 16 writes
       on AXI, and memory beats have their own array, so AXI read data is
       never held back. Every fill and forward now names a done-ack entry
       (5.4 of 16 in use), and 54.7 of 64 trackers are in use. At 0.5
       requests a cycle the outbound data link must be busy in every cycle,
       so its idle cycles while fills wait are what is left. With two
       requests allowed per agent by the test's traffic definition and a
       111-cycle request-to-completion time, the agents also have little
       slack. Earlier attempts reached 0.475 and 0.477.
   * - Synthesis misses 2083 ps before repair by 166.4 ps on the large build
       and by 164.6 ps on the small one. The estimate after repair meets it by
       43.1 ps and 9.6 ps (``make synth``).
     - Two rounds of RTL fixes moved the tracker's live entry and absorb
       cause, the write-back buffer's entry offers, the engine's reservation
       port, the snoop-filter pipeline's input and the APB outputs behind
       registers. Still open: a back-invalidation slot's snoop job into the
       snoop queue (small), the decision's terms into a tracker's holder
       count and the victim read into the engine's events (large), the
       memory master's read wait and release, and the atomic ALU's add. A
       register stage in front of a normal read's write-back compare was
       built and held back, because it put a read without a speculative read
       on AR in cycle 7, past the 6-cycle limit for the first memory read.
   * - The equivalence proof of the routed netlist matches registers freely
       and runs with the checker's control rule off (``make pnr``).
     - With the rule on, the checker gave no answer, because the reset
       synchronizer's output flop had no partner. Glitches on the clock and
       reset nets are therefore not checked.
   * - The gate-level tests run the synthesized netlist without delays, not
       the routed one (``make pnr``).
     - They check function and the exit from reset from unknown state, not
       timing, which the layout's own timing covers.
   * - The small build's ``resend_before_retry`` fails its check that some
       resend grant reaches its agent ahead of the delayed retry (0 of 162
       came first), and so do 11 of its 16 soak runs (``make test``,
       ``make soak``, listed in ``dv/known_failures.txt``). Under the coverage
       counters the same seed passes.
     - The RTL is the same as when the run last passed. Bisection puts the
       change at the testbench commit that added the request covergroup and
       the new cover points, which changes no stimulus on purpose, so the
       check depends on the run's timing. The cause has not been worked out.
   * - In the small build's ``io_hammer_one_line``, an I/O access was seen
       served after 10 other transactions against the ordering bound of 8
       (soak run ``all_agents_io_stimulus_6``), and after 9 under the coverage
       counters on an earlier tree (``make soak``, ``make coverage``).
     - The count may include forwards that are charged when their data
       reaches the requester rather than when the slice serves them, but this
       has not been worked out.
   * - ``make soak`` on this revision: 563 of 592 runs pass. Of the 29 that
       fail, 16 are ``throughput_uniform`` (0.489 to 0.491) and 11 are the
       small build's ``resend_before_retry``, both listed above. The other
       two are single seeds: ``axi_error_responses`` (large,
       ``random_errors_a_stimulus_1``), where the slice sends kill-all while
       the reference model holds four sharer pointers and no owner, and
       ``io_reset_mid_traffic`` (small, ``three_resets_a_stimulus_8``), where
       the slice also kills an agent that the model does not list.
     - Neither has been traced. The first is the count-mode boundary of a
       drop around a tracker's first write, where the model and the slice
       may disagree on which form the stored entry took. The second runs I/O
       accesses, whose lines the model's home plan does not follow.
   * - The reference model's home plan leaves out lines written by the I/O
       bridge, so snoops sent for I/O accesses are checked only by the
       directed I/O tests, and the request covergroup has no I/O accesses.
       Their snoop filter entries are still compared with the caches at every
       quiet point.
     - I/O transactions have no request on the agent links for the model to
       follow. Feeding the bridge's requests to the model is the next step.
   * - The covergroup's ``victim`` and ``parked`` outcomes are inferred at the
       ports.
     - The ports do not say which lookup took a victim, so each victim is
       charged to the youngest open fetch or upgrade of its set.
   * - ``upgrade_grant_credits_withheld`` does not reach a full done-ack table
       in the cycle its grants start (``make test``).
     - Its four grants still found free entries. The engine unit testbench
       and the done-ack proof cover the case of a grant that names its
       tracker.
   * - An error that a completion write removes between a lookup's first
       read and its replay is never logged.
     - The replay reads the set again after the queued writes, and by then
       the way holds the new entry. Only a busy way can be written in that
       window, and errors in busy ways are only logged anyway.
   * - The hazard unit is proved complete at 2 trackers, and at 4 trackers
       only checked to depth 7, which does not reach the claim bound
       (``make formal``).
     - The 4-tracker complete proof did not finish in 15 minutes, and the
       bounded check grows about threefold per step. Cover properties show
       that the claim bound and the stall are reached at both sizes, so the
       2-tracker proof covers them.
   * - No proof shows that a tracker frees within the specification's
       hold-time bound. The release stage's share and the done-ack table's
       release bound are proved (``make formal``), and every top-level test
       checks the bound per tracker in simulation.
     - A proof of the whole tracker needs a model of the decision, the snoop
       answers and memory, and did not fit this work.
   * - The resend proof reduces the request link to its head flit
       (``make formal``).
     - On the whole ingress it did not finish in 10 minutes. The same
       properties pass in the simulator on the whole ingress.
   * - The protocol model checks one line twice, once with the done-ack
       table free and once with it held by another line, and frees a tracker
       whose speculative read is still out. The pipeline model checks errors,
       held done-ack ways and write-backs with reads in three runs, so a
       scrub of a held way is not checked (``make model``).
     - Two full lines, or all features in one pipeline run, take the checker
       past five minutes (``doc/protocol_model.rst``).
   * - Fault M43 is waived, and M26 is proved equivalent only at
       ``sph_tracker``'s default ``ID`` (``make mutants``).
     - Only an agent that breaks the agent rules could show M43. ``ID`` sets
       constant output fields alone, so the other instances are alike.
   * - ``sph_tracker_array`` has about 608 lines that are not comments, and
       ``sph_tracker`` about 589, at the limit of about 600 lines of logic.
     - The tracker's plan and live entry, absorbed evictions, victim claim
       and error record are modules of their own. The array's decision and
       arbiters are the next candidates to move out.
   * - Sixteen files of ``rtl/`` differ from Verible's default formatting
       (``verible-verilog-format --verify``), thirteen of them already before
       this revision.
     - Reformatting moves and rewraps lines that rows of ``dv/mutants.tsv``
       name, so it is to be done in one change together with following those
       rows.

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
