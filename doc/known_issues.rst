Known issues
============

Every unit of the slice is built and wired, and no port of ``sph_top`` is tied
off. The missed targets and the weaknesses found by tests, probes or reading
are listed below, each with its reason. Each figure names the make target that
measured it.

.. list-table:: Missed targets and open weaknesses
   :header-rows: 1
   :widths: 45 55

   * - The equivalence proof of the routed netlist matches registers freely
       and runs with the checker's control rule off (``make pnr``).
     - With the rule on, the checker gave no answer, because the reset
       synchronizer's output flop had no partner. Glitches on the clock and
       reset nets are therefore not checked.
   * - The gate-level tests run the synthesized netlist without delays, not
       the routed one (``make pnr``).
     - They check function and the exit from reset from unknown state, not
       timing, which the layout's own timing covers.
   * - The two-line run of the protocol model takes a new request or
       eviction on a line only once the line's last transaction has left
       every link and the home (``make model``). Races of two transactions on
       one line, count mode, atomics, the free choice of done-ack name and
       the progress check run only in the one-line run, and no run has three
       or more transactions in flight.
     - Without the cut neither two-line run finished (40,290,000 states
       explored in 3,122 s). The request refused while the other line holds
       a tracker is a cover point that no run reaches and no test checks
       (see Protocol models).
   * - Under a load of about 45, with two runs at a time, the one-line run
       and ``sf_pipe_memory`` reached the five-minute limit (``make -j2
       model``).
     - ``make model`` runs them one at a time, and on revision 73be461 each
       passed in 57 to 186 s beside a CI run.
   * - The tracker's hold-time bound is proved at one set of small terms
       (S = 2, R = 2, W = 1, A = 1, D = 2, L = 1, V = 1, 3 agents) and with
       no protocol errors (``make formal-full``).
     - Nothing proves the formula for larger terms, where overlapping waits
       might add up. The top-level check holds every segment to the
       formula's bound with each term set to the longest wait seen in that
       segment, and the closest segments reach 96 % and 91 % of their bounds
       (165 of 171 cycles large, 52 of 57 small, both in
       ``victim_under_load`` on revision 73be461, ``make coverage``), so a
       seed could trip it without a tracker fault. The formula's slack (2V, 9A, N(2A + 2)) also
       lets a tracker that is slower than usual by less than that pass.
   * - The proof of the credit counts (``ingress.credits``) ends undecided
       rather than with a trace on a fault that shows only after more than
       three cycles from reset, such as a credit lost at a drop
       (``make formal``).
     - Under abc pdr the set took 223 s of its 240 s limit at a load of 40
       to 55 and timed out once, so since revision c6d25bb it proves by
       k-induction at depth 3. It then took 7 to 14 s with the proofs pinned
       to two cores beside 8 to 16 busy loops, where abc pdr took 70 s and
       106 s. An undecided proof still fails the target, and ``ingress.sim``
       gives the trace.
   * - The four-tracker hazard proof (``hazard.prove4``) took 180 s of its
       240 s limit with the proofs pinned to two cores beside 8 busy loops,
       and timed out once there at 243 s (``make formal``).
     - Its induction step takes nearly all of the time, and other solvers
       (yices, boolector, z3) and depths 4 and 5 were no faster. Shortening
       the induction needs helper invariants, which were not written.
   * - The resend proof ends undecided at depth 3 on the ingress before the
       kept-entry fix, rather than failing (``make formal``).
     - The same property run in the simulator fails there and passes after
       the fix, so the fault is caught, but only by simulation.
   * - A resend that arrives before its grant left the slice is not logged
       as a protocol error.
     - Grants are counted when queued, not when sent. Only an agent that
       breaks the protocol can show it.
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
   * - The resend proof reduces the request link to its head flit
       (``make formal``).
     - On the whole ingress it did not finish in 10 minutes. The same
       properties pass in the simulator on the whole ingress.
   * - The large build's park runs on the register-file macro models only in
       the ingress unit testbench. The top-level tests use the RAM wrapper's
       behavioural model.
     - The unit testbench fails at cycle 72 with the pass-through removed, so
       the macro form is exercised where the read-ahead matters.
   * - Faults M43 and M49 are waived, which is the most the mutant rules
       allow, and M26 is proved equivalent only at ``sph_tracker``'s default
       ``ID`` (``make mutants``).
     - Only an agent that breaks the agent rules could show M43. The reset
       value of ``lane_passed_q`` (M49) is read only in the first cycle after
       reset, while the init sweep keeps every bank off the lookup port, and
       no miter can be built around the directory arrays. ``ID`` sets
       constant output fields alone, so the other instances are alike.
   * - ``sph_top`` has 857 lines that are neither comments nor blank, past
       the guide of about 600 lines of logic, ``sph_sf_pipe`` has 657 and
       ``sph_tracker`` 623.
     - Nearly all of the top's lines are instance connections, one port a
       line. The tracker's stash phase went into ``sph_tracker_stash``, and
       ``sph_tracker_absorb`` and ``sph_tracker_stash`` sit inside
       ``sph_tracker_plan``, which left the tracker's own state machine and
       ports. The snoop filter pipeline grew with the hang and timing mends
       and was not split again. Every other module is under 600
       (``sph_tracker_plan`` 578, ``sph_mem_wb`` 573, ``sph_ingress`` 572).
   * - ``throughput_uniform`` has no margin. At 0.5 requests a cycle the
       outbound data link and AXI read data carry two beats a request, which
       is their whole capacity, so every lost cycle shows in the rate.
     - Drops and requests share the request link and one buffer in the
       slice. A drop now passes lane E in the cycle of a flush's second beat,
       which cured the soak seed that reached 0.498 (run ``drop_backlog_a``),
       but a drop still waits on a flush's own turn, in 4.2 % of the cycles
       of that seed. Traffic with more dirty evictions than the test's was not
       measured.
   * - Three directed tests meet their race only in a narrow window.
       ``race_completion_vs_lookup`` lines up the completion write and the
       lookup in 2 of 14 rounds, and in ``race_victim_completion_early`` the
       fill leaves one cycle before the victim read answers.
       ``race_flush_during_spec_read`` reaches its case in 4 of 22 rounds.
     - Each test fails when its race is not met, so a timing change in the
       design shows as a failing test, not as a silent pass, and the window
       must then be moved.
   * - ``race_claim_fail_release`` runs in the snoop-filter unit testbench,
       with the trackers driven by the testbench.
     - At the top level an agent's miss always writes its entry, and atomics
       and I/O accesses reserve no way, so a miss that ends with a release
       and no write cannot be made there. The tracker's own parking after a
       refused claim is checked in the engine unit testbench (a refused victim
       claim gives the way back and parks), not by this test.
   * - Deliberate test bug B06 is caught only by the done-ack entry's hold
       bound, one cycle past it, and the expected messages of B01, B03, B06
       and B07 would also match other checks of the home (``make
       test-bugs``).
     - The reference model found nothing in that run, and the cause of the
       long hold was not traced.
   * - The reference model corrects its matching of copy snoops only
       between I/O reads of one line. A write matched to the wrong
       transaction is not corrected, and a moved read is checked only against
       the latest point at which it found no owner.
     - The one traced case (``io_backpressure``, ``held_a_stimulus_3``) is
       between reads, and ``io_reads_held_on_r`` reproduces it. No failure of
       the other kinds has been seen.
   * - A read parked behind a write-back asks for release one cycle later
       than before, and a blocked read holds up the AR queue entry behind it
       for one cycle.
     - Both come from storing each read's write-back compare in the AR queue
       to shorten the read port's first cycle. ``throughput_uniform`` still
       reaches 0.500 a cycle with AXI R busy in every cycle.
   * - Before repair, synthesis misses 2083 ps by 70.3 ps on the large
       build (the release stage's home id into a back-invalidation slot's
       data-takes register) on revision ce9fa02, where the -2.9 ps of
       revision a653de2 was to be kept, and the small build meets it with
       25.6 ps to spare (``make synth``). After repair both builds meet the
       clock, the large build by +6.7 ps and the small build by +12.7 ps.
     - The five worst paths are those of revision a653de2, and none of them
       passes through the error records. Taking the held record out of every
       tracker (about 3,500 flops in the large build) drew the cell mapping
       anew. A second attempt cut all five paths without changing a cycle at
       the ports (the slot's targets worked out with and without the cycle's
       absorb, the release given to the hazard unit one-hot from flops, the
       collector's all-in flags registered, the absorbed agent one-hot, the
       busy records' ways one-hot). Its three syntheses gave -28.7, -99.3 and
       -124.8 ps on the large build and -0.0, +13.0 and -83.0 ps on the small
       one, each time on paths that it had not touched or had already cut, so
       it was not kept. The history is in the synthesis and layout document
       (Synthesis and layout, "Worst paths before repair").
   * - The small build's layout on revision ce9fa02 keeps 863.9 ps of setup
       at the fast corner, against 882.0 ps on revision 2fd6c93, and 13.2 ps
       of hold there, against 17.4 ps on the stash revision b399316
       (``make pnr``).
     - At the default placement density of 0.60 the layout of revision
       a653de2 missed setup at the slow corner by 38.2 ps on the snoop
       filter's busy record. Of the two densities tried next, 0.62 kept
       +183.1 ps at the slow corner and 0.58 was kept, which gives +247.2 ps
       setup and +38.4 ps hold at the slow corner on revision ce9fa02. The
       fast corner's hold path loses a few picoseconds in routing from the
       repair's 20 ps margin.
   * - Faults M51 and M60 survive their tests and are listed in
       ``dv/known_failures.txt`` (``make mutants``).
     - Both are equivalent by reading. M51 sets a stash flag at a tracker's
       free that every decision loads before it is read, and a miter of
       ``sph_tracker`` fails only on a memory-write accept that the array
       never gives, while one of ``sph_tracker_array`` ran out of time. M60
       sets the stash bit of a victim read's operation, which reaches only
       the lookup result that a victim read never raises, and no miter fits
       around the directory arrays. The waiver limit of two is used by M43
       and M49.
   * - With no stash in the traffic, the write-back buffer now starts an AXI
       write one cycle later than release 1.0 when AXI W holds back its
       beats.
     - The W engine starts an entry only with room for both of its beats,
       so that a stash fill never waits behind half a W packet. W carries the
       same beats in the same order, and ``throughput_uniform`` still reaches
       0.500 a cycle.
   * - The tracker proof ties the stash off, so the stash phase's hold time
       is checked only by the top-level tracker check (``make formal``).
     - The proof's harness has no rules for the stash answer and fill. The
       simulation holds every stashed write to the bound with its extra
       *S* + *D* + 3\ *A*.
   * - With stashed writes in the mix, the outbound data link was idle while
       an agent's fill was owed in 3 cycles just after a stash fill's grant on
       the large build, and in 25 cycles with a stash fill refused the read
       port and 54 just after a grant on the small build, on revision 1277e9a
       (``make coverage``, ``throughput_stash_mix``).
     - The test counts a fill as owed before its data is in the slot, so
       these cycles are not shown to be ones in which another packet could
       have gone, and they were not traced. The large build's data link
       carried 0.952 flits a cycle, its fills and the two beats of each
       accepted stash, so the lower request rate (0.450) is the link's
       capacity shared with the stash fills.
   * - The protocol model's stash runs leave out the stash that finds no
       way and the recover broadcast, and ``protocol_stash_park`` took 189 s
       of the five-minute limit at a load of 4 to 7 (``make model``).
     - The model has no snoop-filter capacity and no lost directory field.
       Both cases have directed tests (``stash_no_way``,
       ``stash_on_lost_directory``).
   * - Under a flood of one set the park fills and requests are refused
       with retry while trackers are free. With 160 fetches to one set, one a
       cycle, the large build refuses 15 requests, the first after 147
       arrivals with 40 trackers free. The small build refuses none of its 40
       (``make test``, ``park_hot_set_no_retry``).
     - Lookups, completion writes, victim reads and relookups of one set
       share one bank, which does one operation a cycle, and the request
       lane, the park's head included, waits while a bank has no room, as
       the specification allows. No requirement covers this load, and every
       refused request is resent once and served. Victim reads and
       relookups that have waited 16 cycles claim their queue places ahead
       of the lane, and other relookups leave room for it.
   * - ``hot_sets_mix`` on four sets with memory 100 cycles away
       (``four_sets_memory_100_a``), which stopped at the tracker check's
       ``done_ack_a``, passes on revision a653de2 (``make coverage``,
       ``make test``).
     - Which change of the tracker check or the RTL cured it was not traced,
       and seeds 10 and 14 of this traffic, which failed the same way, were
       not run again.
   * - The design's own hold assertion (``frees_in_bound_a`` in
       ``sph_tracker``) counts only the cycles in which every wait of the
       tracker is on the slice alone.
     - A partner may withhold for as long as it likes, so any wait on memory,
       a snoop answer, a credit or another holder of the line clears the
       count. A tracker lost in such a wait (parked forever, a lookup never
       answered, an answer lost inside the slice) is left to the testbench's
       tracker check and the proofs.
   * - The testbench's hold terms do not leave out cycles in which AXI
       WREADY is low or the I/O master holds R or B, and the memory term is
       worked out from the memory model's settings, without its per-line
       extra latency and the gaps between read beats.
     - The specification takes each term from the longest wait seen since
       reset. No test holds these long enough to reach a bound.
   * - Relookups and victim reads are guaranteed a queue place only within a
       number of the bank's operations, not of cycles, and the snoop-filter
       pipeline model still lets a relookup in whenever its queue has a free
       place (``make model``).
     - Completion writes go ahead of every queued operation, so a bank
       flooded with writes delays all of them. The model's rule is coarser
       than the RTL's and was not updated with it.
   * - Only the arbiter's assertions check that a requester does not withdraw
       a held request at the ports that rely on it (the release stage's write
       port and the slots' reservation port have no handshake assertion).
     - Every requester was read and none withdraws there. The engine unit
       test of a withdrawn release depends on exact timing, and it fails when
       its case is not reached.
   * - An unexpected answer can still corrupt a line when an agent breaks
       the rules in a burst. A recall, copy or recover
       target of a tracker whose snoop-data has its first beat three or four
       cycles ahead of its snoop-ack at an idle data link gets the packet
       into the tracker's data slot, and the transaction uses it although
       the packet is logged as unexpected. Snoop-data whose first beat
       arrives before the tracker or slot absorbs the same agent's eviction
       is taken as the agent's answer, and so is snoop-data from a copy
       target after its flush, so an I/O read can return the packet's data.
       In a slot's recover, the first M or O packet that the entry takes can
       shut out the owner's data.
     - Each needs an agent that breaks the agent rules twice within a few
       cycles. The ingress refuses the packet when the snoop-ack leaves the
       response buffer in the packet's start cycle or the next, which is as
       late as it can see before the beats are written. A later snoop-ack
       needs either the ingress to drop it while the packet is on its way to
       the tracker, on the response path that feeds every tracker, or the
       tracker to take the packet as the agent's answer. Until the eviction
       is absorbed the slice cannot tell the packet from a real answer, and
       a copy target may lawfully flush right after its copy data.
   * - The testbench's tracker check judges the kind of a snoop answer only
       for the stray agents that a test names, and it does not flag a
       done-ack from an agent other than the one that owes it. A recover
       target's stray data before or with its own answer is not tested, and
       neither are a tracker's recover or copy targets, nor a stray answer
       that arrives between a decision and the departure of its snoop.
     - The tracker proofs take the check's rules as their environment, which
       offers any kind of answer from an agent that owes one and a done-ack
       from any other agent. The testbench's agents send neither, and the
       model and the data checks still see each such answer. The
       specification does not say which of two data answers of a recover
       target counts.
   * - ``park_hot_set_no_retry`` counts a grant as owed from the retry's
       departure to its grant's departure, so a refusal decided while a
       free entry is already kept for a grant whose message has not yet
       left is also accepted.
     - The kept count and the owed count are read at the ingress's ports,
       one of which moves a cycle before the other.
   * - The timing gates of ``make synth`` and ``make pnr`` require every
       register to be clocked, a nonzero count of timed endpoints and no
       unmatched constraint, and the layout's DRC report is read only when
       the router wrote one.
     - A constraint set that leaves some ports untimed still passes while
       every register is clocked and every command matches. The DRC count of
       the layout's metrics is still required.
   * - Every process of the testbench draws from one random stream, so adding
       a test gives a seed another stimulus. The top-level testbench keeps
       its draws out of short-circuit operands, so a build with coverage
       counters runs the stimulus of a plain one, but the unit testbenches of
       the back-invalidation engine and the memory master's slave model do
       not, and their coverage runs can differ from plain ones.
     - ``stash_random_mix`` fell below its own minimum this way, and it now
       tops itself up at the quiet slice. Other random tests check no
       minimum of their own. A few ``$urandom`` calls inside ``&&`` are
       compiled alike in both builds but not short-circuited as the
       language requires, so another simulator could draw differently.
   * - The round robin's prefix fill and lowest-bit pick are written out in
       ``sph_rr_arb``, ``sph_engine_arb``, ``sph_ingress_grant``,
       ``sph_sf_victim``, ``sph_sf_lookup`` and ``sph_bi_engine``.
     - ``sph_engine_arb`` keeps its own copy so that its held grant and mask
       stay off the late ready. A shared package function was not written.
   * - The saturating count whose carry out of its low bits waits a cycle
       is written out twice, for ``OVERFLOW`` in ``sph_err_log`` and for
       ``SF_SINGLE_COUNT`` in ``sph_regs``.
     - Each sits on a short path of its own, and a shared module was not
       written.
   * - No top-level test reaches the engine's source for snoop-data to a
       tracker, and no stray-answer test runs beside error injection or
       count mode (``stray_storm`` keeps its stray agents out of every snoop).
     - The ingress logs stray snoop-data to a tracker unless the sender owes
       data, and the one case that reaches the tracker, data ahead of the
       sender's own snoop-ack, is the data-slot weakness above. The engine's
       unit testbench drives that source directly.
   * - The kill-target rows of ``stray_kill_data_slot`` with the first beat
       at the snoop-ack pass on the RTL from before the slot mend, so they
       are not shown to catch that case. The memory model checks a second
       write per line, not a reused AWID across lines.
       ``stray_answer_tracker_reused`` meets its race in exactly one cycle
       and reads signals inside the design.
     - Before the mend the other kill-target rows fail, first on the
       write-back buffer's own assertion. A timing change in the design
       makes ``stray_answer_tracker_reused`` fail on its race check rather
       than pass without the race, and it cannot run on the netlist.
   * - Before the mend, ``victim_set_overflow`` hung the small build only
       with exactly 20 fetches to the set (17 to 40 were tried), and random
       traffic on hot sets never reached the hang (``make test``).
     - The directed test and the snoop-filter unit test
       ``victim_read_under_relookups``, which fails without the victim
       read's claim, cover the case.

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
   * - While grants are owed, freed park entries go to them first, and a new
       request that finds every entry full or kept is retried.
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
       The way is not retired, because the requester rewrites it.
     - Only the victim's tag can have been in that way, and answering with no
       entry would leave its holders unrecalled.
   * - A back-invalidation slot writes victim data to memory only when the
       owner answered M or O.
     - Data from an E owner equals memory.
   * - A stash is declined with snoop-ack I, and only the accept is a new
       answer code.
     - A decline is a non-holder's answer, and the target owes one answer
       at a time, so the snoop-ack cannot be mistaken for another answer.
   * - A stash fill carries ``txn`` zero, and the target matches it by its
       line.
     - The target sent no request, and agent rule 1 leaves it no other
       transaction on the line.
   * - The stash enable is bit 2 of ``CTRL``, and a target outside the build
       is logged as class 6.
     - Both reuse fields that exist, and software already handles class 6
       as an I/O error.
   * - A snoop-ack in a holder state from a stash target counts as the
       decline and is logged as a protocol error.
     - The target can hold no copy by then, so the answer breaks the agent
       rules, and taking it as the decline keeps the line from hanging.
