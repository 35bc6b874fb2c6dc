Protocol models
===============

We check the coherence protocol with two Murphi models in ``model/``. The
first one follows the messages between three caching agents and the home. The
second one follows the snoop-filter pipeline cycle by cycle. Both run under
rumur, and ``make model`` (or ``make -C model``) generates their checkers,
compiles them with ``-O2 -mcx16`` and fails unless each one ends with no error
and no deadlock. Generated files and logs go to ``build/model/``.

========================  ==========  ============  ======================================
Model                     States      Time          Result
========================  ==========  ============  ======================================
``protocol.m``            1,887,717   90 to 92 s    no error, no deadlock, liveness holds
``sf_pipe.m``             1,348,034   78 to 117 s   no error, no deadlock
========================  ==========  ============  ======================================

The times are the checkers' own run times in two ``make -C model`` runs on
the project machine, which took 3.6 and 4.3 minutes in all with code
generation and compilation. A model that runs past five minutes is cut down, and the sections
below say what each one leaves out.

Message model
-------------

Contents
~~~~~~~~

The model holds three agents (a scalarset, so symmetric states are merged) and
one line. The number of lines is a constant, and two did not fit in the run
time. Each agent keeps its cache state (M, O, E, S or I), whether its copy
is the latest version, its pending transaction (fetch-shared, fetch-owned,
upgrade or an eviction), a held snoop answer, and its refused and granted
requests. The home keeps the directory entry with the pointer limit lowered to
one, so a second sharer puts the entry in count mode. It keeps one active
transaction per line with a FIFO of waiters, two trackers shared by active and
waiting requests, the retry and resend bookkeeping, and memory.

The links give no ordering at all. Because no agent ever has two messages of
one kind in flight for one line, we hold every link as one slot per agent, line
and kind (request or eviction, snoop, snoop answer, done-ack, response or
data), and any full slot may be delivered next. This is the same as a multiset
per link, and the model asserts that a slot is empty before it is filled.

The home runs every request through a lookup step and a decision step, so an
eviction can arrive in between. The rules are those of the specification:

* Fetch-shared is forwarded to an owner. Without one, the home fills E when
  nobody else holds the line and S when somebody does.
* Fetch-owned is forwarded to an owner that has no sharers. Otherwise the
  home recalls the owner and kills the sharers, or sends kill-all in count
  mode.
* Upgrade by the recorded owner kills the other copies (kill-all to everybody
  but the requester in count mode) and is answered with upgraded.
* Upgrade by a listed sharer kills the other sharers and the owner and is
  answered with upgraded.
* Any other upgrade is served as fetch-owned. In count mode the kill-all then
  includes the upgrader, and the home waits for its own answer too.
* In count mode the completion goes out once exactly count holder answers are
  in, and the line stays busy until every answer is in.
* An eviction to an idle line updates the entry at once. An eviction to a busy
  line is acknowledged at once. It is recorded if the decision has not been
  taken yet and applied to the lookup result. If the agent owes the tracker
  an answer, the agent ends unlisted, the eviction counts as one holder answer
  in count mode, and the data source waits for the agent's own answer.
  Otherwise it edits the live state.
* Fetch-shared and fetch-owned start a speculative read. Its data is dropped
  when flush or snoop data is the source or the owner forwards.

Agents answer every snoop once, from their current stable state, and hold the
answer while their own eviction waits for its drop-ack. A refused agent
resends only when it holds both a retry and a resend grant, in either arrival
order, and the home reserves a tracker for every grant it sends.

A copy's data is a single bit that says whether it is the latest version. A
store by the M holder clears that bit in memory, in the tracker's speculative
and flush data and in every data message in flight, so any later use of an
older version shows up as a stale copy.

Checks
~~~~~~

==========================================  =============================================
Check                                       How
==========================================  =============================================
Single writer or many readers               invariant over all agents
Every load returns the last write           invariant: every valid copy is the latest
                                            version
Directory and count match the caches        invariant on every idle line, assertion at
                                            every decision (an eviction still in flight
                                            counts as a copy)
Pointer limit                               invariant on the stored entry
Holder answers never exceed the count       assertion at every holder answer
Unexpected messages                         assertion in every receive rule (drop-ack
                                            without an eviction, upgraded without a copy,
                                            data for a holder, an answer nobody waits for)
Every transaction can complete              liveness: from every state a state with
                                            every line idle and nothing pending is
                                            reachable
Deadlock                                    rumur's default check
==========================================  =============================================

The model also carries cover points, so a run fails if one of the races below
is never reached. A run reaches all of them: count mode entered, an eviction
absorbed before the lookup, an owner upgrading in count mode, an upgrade
served as a full miss, an upgrader snooped by its own kill-all, an eviction
crossing a forward and crossing a recall, an eviction counted as a holder
answer, the requester evicting before its done-ack, a snoop overtaken by its
drop-ack, a snoop meeting a pending upgrade, a held snoop answer, a refused
request, a grant arriving before its retry, and a dropped speculative read.

Left out
~~~~~~~~

* The second line. With two lines the checker passed 19 million states in ten
  minutes without finishing, and it still ran past fifteen minutes when only
  one line at a time was allowed to carry agent transactions. The lines share
  nothing in the home but the trackers and each agent's grants, so the only
  behavior we lose is an agent holding refused requests for two lines at
  once.
* Atomics, I/O reads and writes, the copy snoop, recovery after a lost
  directory field (shared-by-all and retired entries) and back-invalidation.
  We did not try recovery, because the model with the full agent behavior
  already reaches 1.9 million states and a recover broadcast adds an answer
  from every agent.
* Link credits, link-up, resets, SECDED and memory errors.
* The round robin over agents with retries owed. Grants go to any such agent,
  which covers every order the round robin can produce.

Decisions
~~~~~~~~~

* The tracker lists the requester in its live state as soon as it sends the
  forward (as a sharer for forward-shared, as the only owner for
  forward-owned). If the forwarder answers with no copy, the requester is taken
  out again and the home's fill decides its state. See race_forward_then_evict.
* A forward target, or a recalled owner, that answers with no copy must have
  had its own eviction absorbed while it owed the answer. Anything else is a
  protocol error, and the model asserts it.
* Recall data and absorbed flush data never both arrive for one tracker.
* An eviction to an idle line updates the entry and is acknowledged in one
  step, and a memory read happens when its data is needed. The write-back
  buffer keeps later reads behind the write, so this loses no ordering.
* A speculative read captures memory as it is when the read is issued, which
  is the oldest data it could return.
* When a forwarder answers with no copy in count mode, the fill grants S.
* New requests are refused while any refused request is still owed a grant,
  so a freed tracker goes to a refused request before any new one.

Snoop-filter pipeline model
---------------------------

Contents
~~~~~~~~

The model holds the snoop-filter RAM as two banks of two sets of two ways,
three lines that all map to bank 0 set 0 (so the set overflows and needs a
victim), two trackers, one back-invalidation slot and the hazard unit's rule
of one active entry per line. Every rule firing is one clock cycle, in which
lane R may bring a new lookup for an idle line, lane E a read-modify-write for
an idle line, the write port one write, the look-up-again port one lookup, and
the slot may end its recall.

Each bank has a write queue and a lookup queue, both three deep, and issues
one operation a cycle. Writes (completion writes, the slot's invalidation,
scrubs and the second half of a read-modify-write) go first. A lookup or
read-modify-write leaves its queue only when the write queue is empty and no
operation on its set is in the compare stage (ordering rule 1). A lookup
reads the RAM in cycle n, compares in cycle n+1, where it also sets its
busy-way record, and hands its result to the tracker in cycle n+2. The wake
flag of a result covers wake pulses in cycles n to n+2, and a tracker that
parks in cycle n+2 sees pulses from that cycle on.

A lookup that hits takes the hit way, even when another tracker has reserved
it as a victim. A miss takes an invalid way free of records, then a valid way
free of records as victim (the lowest one), and otherwise parks. A tracker
that needs a victim while the slot is busy gives the way back and parks. The
slot claims the victim line in the next cycle through lane R. If the line is
busy, the requester gives back the way and parks. Otherwise the slot looks the
line up behind every earlier operation on the set, writes the way invalid
right after the read, and recalls for any number of cycles. The requester's
completion write to that way waits until the invalidating write has reached
the RAM.

A tracker ends at any cycle with a new version of its line, an empty entry,
or, when it did not hit, a release without a write. A read-modify-write
leaves a new version or an empty entry. A correctable error may appear in any
valid entry, one at a time. A lookup that reads one in a way that is not busy
and has not been written since queues a scrub write, which is dropped if a
write to that way enters the bank before it is done.

Directory contents are reduced to a present flag and a version parity per
line, which is enough to tell a stale read or an overwritten update from the
right one.

Checks
~~~~~~

==========================================  =============================================
Check                                       How
==========================================  =============================================
No line has two valid entries in a set      invariant over the RAM, assertion at compare
No lookup reads stale state                 assertion at every RAM read: the line reads
                                            as the last value serialized for it (the
                                            expected old value for a read-modify-write)
No write overwrites a newer entry           assertion at every completion, invalidation,
                                            scrub and read-modify-write write: the way
                                            still holds what its writer read
Nothing parks forever                       a rule may stop new traffic at any time, and a
                                            state in which nothing but an empty cycle can
                                            fire is then a deadlock, so a parked lookup
                                            with no wake left in flight fails the run
Queues never overflow                       assertion at every push
==========================================  =============================================

Left out
~~~~~~~~

* Lines in other sets and banks. A fourth line in bank 0 set 1 (with
  four-deep queues) took the checker past 4.4 million states in six and a
  half minutes without finishing,
  so the second set and the second bank hold no lines and only the first set
  is exercised.
* Replay cycles after a correctable error (the corrected result comes out in
  the normal cycle), double-bit errors, retired ways, shared-by-all entries
  and the init sweep.
* Ownership-based victim choice and the rotating pointer. The lowest valid way
  free of records is taken, which is one of the choices the RTL can make.
* Port contention for the give-back of a way after a failed claim or a missing
  slot. These happen in the cycle of the result instead of through the write
  port.

Decisions
~~~~~~~~~

* A way stays busy until its completion write has reached the RAM, not only
  until the write port took it. See race_completion_vs_lookup.
* The slot's claim enters the hazard unit through lane R, so a new request for
  the victim line in the same cycle cannot also become active. See
  race_claim_vs_request.
* A way given back without a write pulses the bank's wake like a completion
  write. See race_claim_fail_release.
* A slot ending pulses the wake of every bank, because a parked requester may
  be waiting for any slot.
* The slot writes the victim way invalid even when a read-modify-write has
  already emptied it, which is harmless because the way stays reserved.
* The look-up-again port serves the slot first and then the trackers in
  order. Lane R and lane E need room for two operations in the lookup queue.
* The scrub guard (no write to the way since the read) never fires in this
  model. Writes go first, and rule 1 holds every later lookup of the set
  until the scrub is done, so no way can be reserved and written in between.
  We keep the guard because it costs little and protects against a later
  change of the queue order.

Counterexamples
---------------

Each counterexample below was found by a model run and fixed in the model as
described. Every one gets a directed test on the RTL with the name given.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Failing case
     - Fix
   * - race_forward_then_evict
     - Agent 0 holds the line in E or M. Agent 1 sends fetch-owned, agent 0
       forwards and sends forward-done I, and agent 1 takes the data, sends
       done-ack and flushes. The flush reaches the home before the
       forward-done, finds agent 1 unlisted and is acknowledged, and the
       forward-done then makes agent 1 the owner of a line it no longer
       holds. With fetch-shared and a drop the same order lists a phantom
       sharer.
     - The requester is in the tracker's live state from the moment the
       forward is sent. The test delays agent 0's forward-done until agent 1's
       eviction is acknowledged and expects no protocol error and an entry
       without agent 1.
   * - race_completion_vs_lookup
     - Tracker A has missed in set S and reserved its invalid way 0. Its
       completion write is taken by the write port in the cycle in which a
       lookup for another line of set S reads the RAM. The record was cleared
       with the write, so the lookup sees way 0 free and invalid and takes it,
       and its completion later overwrites A's new entry.
     - Keep the way busy while its completion write is queued. The test lines
       up a completion write and a lookup in the same set in one cycle and
       expects the lookup to take another way or park.
   * - race_claim_vs_request
     - A request for line V passes the hazard unit in the cycle in which the
       slot claims V as a victim, and both become active on V.
     - The claim takes lane R. The test sends a request for the victim line in
       the cycle of the claim and expects one of them to wait.
   * - race_claim_fail_release
     - A lookup for X needs victim V, and a request for V passes the hazard
       unit first, so the claim fails and X's tracker parks. V's tracker
       misses (an eviction has emptied V) and ends with a release and no
       write, so no wake comes and X waits for ever once traffic stops.
     - A release pulses the bank's wake. The test stops traffic after V's
       tracker ends and expects X to complete.
   * - race_victim_completion_early
     - Found with the wait of the requester's completion write removed. The
       requester writes its new line into the victim way before the slot's
       invalidating write, which then erases the new entry.
     - None needed, the wait is in the design. The test makes the requester's
       transaction short and the recall long, and checks the entry after the
       slot ends.

Checking the checks
-------------------

To see that the checks can fail, we ran each model once with one rule of the
design taken out. Every run but the last found the fault at once.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Rule taken out
     - What failed
   * - An absorbed eviction from an agent that owes no answer edits the live
       state
     - message model, directory disagrees with the caches at the next lookup
   * - Absorbed flush data is the source ahead of speculative data
     - message model, a copy that is not the latest version
   * - An evicting agent holds its snoop answer until its drop-ack
     - message model, an owner answers with no copy and no eviction
   * - An eviction from an agent that owes a kill-all answer counts as a holder
       answer
     - message model, deadlock (the writer waits for a holder answer that
       never comes)
   * - The requester's completion write waits for the slot's invalidation
     - pipeline model, race_victim_completion_early
   * - A way stays busy while its completion write is queued
     - pipeline model, race_completion_vs_lookup
   * - A release pulses the bank's wake
     - pipeline model, race_claim_fail_release
   * - A scrub is dropped after a write to its way
     - nothing, as explained above
