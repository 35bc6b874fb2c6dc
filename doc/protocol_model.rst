Protocol models
===============

We check the coherence protocol with two Murphi models in ``model/``. The
first one follows the messages between three caching agents and the home. The
second one follows the snoop-filter pipeline cycle by cycle. Both run under
rumur, and ``make model`` (or ``make -C model``) generates their checkers,
compiles them with ``-O2 -mcx16``, runs each on two threads with its memory
capped at 6 GiB, and fails unless each run ends with no error, no deadlock
and every cover point reached within the specification's five minutes. rumur
has no hard memory cap of its own, so the cap is a shell limit, and a checker
that reaches it stops with "out of memory". A run that reaches the time limit
fails and prints how many states it explored and what it left out. Generated
files and logs go to ``build/model/``.

The message model runs on two lines with one agent transaction per line at a
time, on one line with atomics added and two agent transactions in flight,
and twice more on one line with stashed I/O writes (see the contents below).
Every run but the two-line one checks progress (the liveness property), which
rumur proves one backward step over every state per pass. The pipeline model
runs once with correctable errors, once with completions held for their
done-ack, and once with write-backs and speculative reads.

.. list-table:: Results of ``make model``
   :header-rows: 1
   :widths: 30 13 10 11 36

   * - Run
     - States
     - Time
     - Memory
     - Result
   * - ``protocol`` (two lines, one transaction per line at a time)
     - 2,429,600
     - 87 s
     - 444 MiB
     - no error, no deadlock, every cover point reached
   * - ``protocol_one_line`` (one line with atomics, at most two
       transactions in flight)
     - 3,855,921
     - 210 s
     - 482 MiB
     - no error, no deadlock, every cover point reached, liveness holds
   * - ``protocol_stash`` (one line with stashed writes, two trackers, one
       agent transaction at a time)
     - 1,288,061
     - 90 s
     - 157 MiB
     - no error, no deadlock, every cover point reached, liveness holds
   * - ``protocol_stash_park`` (one line with stashed writes, one tracker,
       two agent transactions)
     - 2,858,778
     - 189 s
     - 343 MiB
     - no error, no deadlock, every cover point reached, liveness holds
   * - ``sf_pipe`` (correctable errors and scrubs)
     - 1,348,034
     - 92 s
     - 143 MiB
     - no error, no deadlock
   * - ``sf_pipe_done_ack`` (ways held for the done-ack)
     - 819,098
     - 62 s
     - 98 MiB
     - no error, no deadlock
   * - ``sf_pipe_memory`` (write-backs and reads)
     - 1,030,292
     - 95 s
     - 113 MiB
     - no error, no deadlock

The figures come from one ``make model`` on revision f707310 with the stash
added to the message model, one run at a time while other work kept the
8 cores at a load average of 4 to 7. The whole target took 18 minutes. The
times are wall-clock times of the checkers alone, without code generation
and compiling, and the memory is the peak resident size. Clearing unused
tracker data took the one-line run down from 4,690,603 states. The search of
``protocol_stash_park`` takes 62 s, and its progress check the rest.

The two-line run counted 2,429,566 states before the stash was added. The
model of that revision with only the new state variables added, and no rule
changed, counts 2,429,600 states with the same 8,829,440 rule firings. rumur's
symmetry reduction is heuristic and depends on how the state is laid out,
so the difference comes from the layout and not from a change of
behaviour.

The times grow about threefold under heavy load, and two runs then reach the
limit. In a ``make -j2 model`` run on the files of commit a750f88, two runs at
a time at a load average of about 45, the two-line run took 231 s,
``sf_pipe`` 277 s and ``sf_pipe_done_ack`` 180 s. The one-line run searched
all of its states in about 281 s with no error, no deadlock and every cover
point reached, and the limit stopped its progress check. ``sf_pipe_memory``
stopped after 840,000 states with no error. The stash runs were not measured
under such load. At the same factor ``protocol_stash_park`` would reach the
limit in its progress check.

Message model
-------------

Contents
~~~~~~~~

The model holds three agents and two lines, both scalarsets, so states that
differ only by a renaming of agents or of lines are merged. Each agent keeps,
per line, its cache state (M, O, E, S or I), whether its copy is the latest
version, its pending transaction (fetch-shared, fetch-owned, upgrade, atomic
or an eviction), a held snoop answer, and its refused and granted requests.
Grants are counted per agent, so a grant may be spent on a refused request of
either line. The home keeps, per line, the directory entry, memory, and one
active transaction with a FIFO of waiters. The two lines share two trackers,
which serve active and waiting requests, a park of one entry, the retry and
resend bookkeeping, and a done-ack table of one entry.

We run the model four times, and the runs split the races between them:

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Setting
     - ``protocol_one_line``
     - ``protocol``
     - ``protocol_stash``
     - ``protocol_stash_park``
   * - Lines
     - one
     - two
     - one
     - one
   * - Trackers
     - two
     - two
     - two
     - one
   * - Agent transactions
     - at most two in flight, on the one line
     - one per line at a time, so two at most
     - one at a time
     - at most two in flight
   * - Pointer limit
     - one, so a second sharer puts the entry in count mode
     - three, so the entry never enters count mode
     - one
     - three
   * - Atomics
     - yes
     - no
     - yes
     - no
   * - Stashed I/O writes
     - no
     - no
     - yes
     - yes
   * - Done-ack name
     - a message may take the free entry or name its tracker
     - a message takes the entry whenever it is free
     - free choice
     - free choice
   * - Progress check
     - yes
     - no
     - yes
     - yes

In the two-line run a line takes a new request or eviction only once its
last transaction has left every link and the home, so the races between two
transactions of one line are left to the one-line run. The two lines still
run side by side, and their transactions meet in the shared trackers, the
park, the retry and grant bookkeeping, the done-ack entry and the speculative
reads that outlive their line. For example, both trackers can be held by
late speculative reads while agent 0 asks for line A and agent 1 for line B,
so the first request parks and the second is refused.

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
* Fetch-shared, fetch-owned and atomics start a speculative read. Its data is
  dropped when flush or snoop data is the source or the owner forwards.
* An atomic, which an agent may send from any state, recalls the owner and
  kills every sharer, the requester included, or sends kill-all to every
  agent but the owner in count mode. Once the answers are in it takes the
  owner's or flush data, or memory data, writes the new value to memory and
  sends atomic-old, which the requester acknowledges like a fill. The entry is
  written empty. Atomics are in the one-line run only.

The tracker hand-off follows the specification step by step. A completion
that the router has taken (fill or upgraded) starts on its link in a later
step of its own, and only then is its done-ack name chosen. A forward names
its entry when the snoop is sent, and the owner copies the name into its data.
Each link is offered at most one entry a cycle, so a message may name its
tracker even while an entry is free. The model therefore lets every message
take the free entry or name its tracker, which covers the offers of every
table size. The two-line run takes the entry whenever it is free, so a
message names its tracker there only while the other line holds the entry.
The tracker writes the directory entry once every snoop answer is in and its
completion has started, and hands the line to its entry in the same step. A tracker that named itself keeps the line until its done-ack
arrives. A done-ack that reaches its entry before the hand-off is recorded,
and the line is released when both are in. Releasing the line wakes the
oldest waiter. When a forwarded owner answers with no copy, the home fill
replaces the forward and carries the forward's name. A tracker whose
speculative read is still out when it lets its line go stays in use until the
read returns, so it can keep a request of the other line parked or refused.

Requests take trackers in the order they arrive. A request goes straight to
a free tracker only while the park is empty, and otherwise joins the park's
tail, whose head takes the next tracker that frees. A request is refused only
when every park entry holds a request or is kept for a grant. The slice keeps
a freed entry for an owed grant in the same cycle, so the model lets a new
request park only while the free entries outnumber the grants still owed.
Which agent gets the next grant is left free. A resent request spends its
kept entry and goes straight on if the park is empty and a tracker is free,
and joins the park otherwise.

Agents answer every snoop once, from their current stable state, and hold the
answer while their own eviction waits for its drop-ack. A refused agent
resends only when it holds both a retry and a resend grant, in either arrival
order. An agent echoes the name of its completion in its done-ack.

The two stash runs add an I/O master that writes the line, whole or in part,
with one of the three agents as stash target. It stands outside the agent
scalarset, takes a tracker whenever one is free, since the bridge is never
parked or refused, and may start its next write to the line once the last
one has had its response. That write then waits in the line's wait list
behind the stash. The tracker records the target as its requester, so the
stash fill, its done-ack name and the hand-off are those of any fill.

At the decision the stashed write starts the I/O write's first phase: recall
to the owner of a partial line and kill to the owner of a whole one, kill to
every listed sharer, or in count mode kill-all to every agent but the owner.
When that phase sends the target nothing, the stash snoop goes out with it.
Otherwise the tracker holds the stash snoop back until the target's own
first-phase answer has arrived. An absorbed eviction of the target does not
release it. A stashed partial write issues a speculative read like a fetch,
and merges into recalled or flushed owner data, or into memory data when
there is no owner or the owner answers without a copy. Once no copy is left
(every answer in, or in count mode the counted holders and every pointer
snoop) and its data is settled, the merged line goes to memory and the I/O
master gets its response.

After an accept, once the line has merged and every first-phase answer is
in, the tracker sends the target a fill in E and makes it the owner. The
entry write and hand-off then follow as for any fill, and an eviction of the
target absorbed before the entry write leaves the entry invalid. After a
decline, under the same two conditions, the tracker writes the entry invalid
and releases the line without waiting for a done-ack.

The target answers under agent rule 10. It accepts only while it has no
transaction on the line, so a request in flight, parked, waiting in the
line's wait list or refused makes it decline, and it may also decline at
will. A target whose eviction is pending holds the stash snoop until its
drop-ack and then answers as for a fresh one. From the accept until its fill
arrives the stash is the target's transaction on the line, and it counts
toward the limit on agent transactions, which the I/O writes do not. The
stash snoop and its answer have link slots of their own, so that a model in
which they meet a first-phase snoop or answer of the same target can still
run and be caught by the checks below.

A copy's data is a single bit that says whether it is the latest version. A
store by the M holder clears that bit in memory, in the tracker's speculative
and flush data, in a completion waiting for its link and in every data message
in flight, so any later use of an older version shows up as a stale copy.
Once a tracker has decided its completion and waits for no forward answer,
or once flush or snoop data has replaced memory as its source, it clears the
speculative and flush data that can no longer be used. States that differ
only in such data are then merged. The merge of a stashed write works the
other way round: memory and the merged line become the latest version, and
every other copy, message and tracker source of the line becomes stale.

Checks
~~~~~~

==========================================  =============================================
Check                                       How
==========================================  =============================================
Single writer or many readers               invariant over all agents
Every load returns the last write           invariant: every valid copy is the latest
                                            version, and an atomic works on the latest
                                            version (assertion)
Memory and the stashed copy hold the        assertions: a stashed partial write merges
written data                                the latest line, the stash fill carries the
                                            merged line, memory still holds it when a
                                            declined stash ends, and no flush of an
                                            older version reaches memory. A copy left
                                            at the merge turns stale and fails the
                                            invariant above.
Directory and count match the caches        invariant on every idle line and every line
                                            held by its done-ack entry, assertion at every
                                            decision (an eviction or a data completion
                                            still in flight counts as a copy)
Directory after a stash                     assertion at the entry write: the target is
                                            the only holder listed, or nobody is once it
                                            has evicted. A declined stash writes the
                                            entry invalid, and the invariant above
                                            checks both against the caches.
Pointer limit                               invariant on the stored entry
Holder answers never exceed the count       assertion at every holder answer
One name per transaction                    assertion when a name is chosen, and the
                                            requester asserts that it gets one completion
Done-ack reaches its own transaction        assertion at every done-ack: an entry must be
                                            busy for that line and requester and not yet
                                            acknowledged, a tracker must still hold the
                                            line and have named itself
Unexpected messages                         assertion in every receive rule (drop-ack
                                            without an eviction, upgraded without a copy,
                                            data for a holder, an answer nobody waits for)
Stash snoop only where it is expected       assertion at its arrival: the target holds no
                                            copy, no data is on its way to it, no
                                            first-phase snoop is still in its slot and no
                                            other answer is held. No other snoop may reach
                                            an agent whose accepted stash is pending.
Stash answer tells accept from decline      assertion at the slice: the target owes the
                                            tracker no first-phase answer, so its
                                            snoop-ack I can only be the decline
One response per I/O write                  assertion at the merge
Every transaction can complete              liveness, every run but the two-line one:
                                            from every state a state with every line
                                            idle, nothing pending, no entry held, every
                                            tracker free, the park empty and no I/O
                                            write waiting for its response is reachable
Deadlock                                    rumur's default check, every run
==========================================  =============================================

The model also carries cover points, so a run fails if one of the races below
is never reached. The one-line run must reach count mode entered, an eviction
absorbed before the lookup, an owner upgrading in count mode, an upgrade
served as a full miss, an upgrader snooped by its own kill-all, an eviction
crossing a forward and crossing a recall, an eviction counted as a holder
answer, the requester evicting before its done-ack, a snoop overtaken by its
drop-ack, a snoop meeting a pending upgrade, a held snoop answer, a refused
request, a grant arriving before its retry, a parked request, a parked
request going on behind a busy line, a resent request going straight on and
one joining the park, a dropped speculative read, a speculative read still
out when its line is let go, an eviction rewriting a written entry, a home
fill replacing a forward, a completion that names an entry, a completion
that names its tracker, an early done-ack, an eviction meeting a handed-off
line, a requester evicting after the hand-off, an atomic recalling the
requester's own copy and an atomic in count mode. Three points need the
second line, and the one-line run counts them as reached: a request refused
while the other line holds a tracker, an agent refused on both lines at once,
and a completion that names its tracker while the other line holds the entry.

The two-line run must reach the points of the shared resources: a refused
request, an agent refused on both lines at once, a parked request, a resent
request going straight on and one joining the park, a grant arriving before
its retry, a speculative read still out when its line is let go, a dropped
speculative read, an early done-ack, and a completion that names an entry,
one that names its tracker and one that does so while the other line holds
the entry. It counts as reached the points of races within one line, of
count mode and of atomics, which it cannot produce. It also counts as reached
a request refused while the other line holds a tracker. With one transaction
per line, both trackers are full only when speculative reads that outlived
their lines hold them, so neither line holds a tracker when a request is
refused. No run of the model reaches that point.

The stash runs must also reach the points of the stash, which the other runs
count as reached:

* a stash to a listed sharer, to the dirty owner of a partial write, and in
  count mode
* a stash snoop that goes out with a first phase snooping other agents
* the target's eviction crossing its first-phase snoop while that snoop is
  still on its way, and the stash snoop sent on the target's answer after
  that eviction (design review, row 47)
* in count mode, the merge and the stash snoop while the kill-all broadcast
  is still going out (row 47)
* a stash snoop meeting the target's refused request (row 51), its parked
  request, and its request waiting in the line's wait list
* a stash snoop held for a drop-ack, and one accepted after it
* a decline by a target with a transaction, and one at will
* an accept while first-phase answers are still due, and one before the merge
* accept and decline after an empty, a pointer and a count-mode first phase
* a partial write merging owner data, and one merging memory data
* a stash fill that names an entry, and one that names its tracker
* the target evicting its stashed line before the hand-off
* an I/O write waiting behind a stash

One agent transaction is never refused, so ``protocol_stash`` counts as
reached the stash snoop meeting a refused request, the points of refusals,
resends and grants, and a home fill replacing a forward, which needs an
eviction crossing another agent's request. With one tracker no request waits
in a line's wait list, and with three pointers there is no count mode, so
``protocol_stash_park`` counts as reached the stash snoop meeting a waiting
request, the I/O write waiting behind a stash, and every point of count mode
and of atomics. Both count the points of the second line as reached.

Left out
~~~~~~~~

The two-line run leaves out the following, and the one-line run checks each
of them on its line:

* Two transactions on one line at once, and every race between them. These
  are an eviction absorbed before the lookup or crossing a snoop, an upgrade
  that loses to another writer, a snoop meeting a pending request or
  overtaken by a drop-ack, the requester evicting before or after its
  done-ack, an eviction meeting a handed-off line, a home fill replacing a
  forward, and a request waiting behind its own line's transaction.
* Count mode and its kill-all counting.
* Atomics.
* A message naming its tracker while the entry is free.
* The progress check. Only deadlock, where no rule can fire, is checked on
  two lines, so a request that waits for ever while other traffic goes on
  is found only on one line.

The one-line runs leave out the second line, so the races between lines
through the trackers, the park, the grants and the done-ack entry are checked
only by the two-line run, with the limits above. Every run leaves out:

* Three or more agent transactions in flight at once (requests, refused and
  parked ones included, and evictions).
* A transaction on one line while the other line has two. A request refused
  while the other line holds a tracker is therefore never reached, as said
  above. No top-level test checks that case either. retry_resend refuses
  requests from every agent over many lines, but it does not check which
  lines held the trackers at the refusal.
* A park of more than one entry, so a request never parks behind another
  parked request, and a request never parks in the cycle a tracker frees.
* I/O reads, unstashed I/O writes, the copy snoop, recovery after a lost
  directory field (shared-by-all and retired entries) and back-invalidation.
  A recover broadcast adds an answer from every agent, and the I/O accesses
  other than stashed writes would each add a run of their own.
* Memory writes and their responses. A write-back is in memory once the home
  takes it, so no hand-off waits for a write response.
* A woken request that issues no speculative read. The specification lets
  the slice issue one or not, and the model always does.
* Link credits, link-up, resets, SECDED and memory errors.
* The round robin over agents with retries owed. Grants go to any such agent,
  which covers every order the round robin can produce.

The stash runs also leave out:

* A stash that finds no way, which is dropped and counted and then runs as an
  unstashed write. The message model has no snoop-filter capacity, so every
  stash holds a way. The stash never takes a victim, so the pipeline model
  has nothing to add here either.
* A recover broadcast as the first phase, as in every run.
* The write-back entry of the stashed line, its stash-pending mark, its
  release at the later of its write response and the stash's end, and the
  read port that the stash fill shares with AXI W. Memory takes the merged
  line at the merge, and the fill carries that line, so the model checks
  what the fill carries but not where it is kept meanwhile.
* The stash-enable bit, targets outside the build and refused (SLVERR)
  writes, which the bridge settles before a write reaches the slice.
* I/O writes to the other line, so the order of same-ID writes to two lines
  is not checked. The next write to the same line starts at the previous
  one's response, as the bridge allows.
* Two agent transactions together with count mode or with a request waiting
  in the line's wait list. ``protocol_stash`` has one agent transaction at a
  time, and ``protocol_stash_park`` one tracker and three pointers. So two
  holders evicting across a count-mode stash broadcast, and a stash snoop
  meeting a refused request beside a request waiting behind the stash, are
  not checked. With two trackers, count mode and two agent transactions the
  checker had explored 19 million states in ten minutes with about a million
  still queued. With one tracker and count mode it finished in 5.6 million
  states and 143 s once, but reached the limit in another run at a load
  average of 7.5, so the park run leaves count mode out.
* Atomics in ``protocol_stash_park``. ``protocol_stash`` has them, and an
  atomic meets a stash only in the line's wait list or as a pending
  transaction of the target.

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
* A park entry that frees while a grant is owed is kept for the grant, so a
  refused request gets an entry before any new one. Trackers are never kept.
* The router taking a completion and the completion starting on its link are
  two steps, and the entry is written only after the start, because until then
  the tracker does not know which name the requester will use. An eviction
  absorbed before the write edits the live state.
* The entry write and the hand-off to a done-ack entry are one step. In the
  RTL an eviction can meet the tracker between them and is written again by
  the tracker. It leaves the same entry as an eviction that meets the
  handed-off line, which the model does check.
* A line held by its done-ack entry is checked against the caches like an
  idle line. Its fill may still be on the way, so a data completion in flight
  counts as a copy. An eviction that meets such a line updates the entry as
  for an idle line, also when it comes from the requester before its
  done-ack.
* A home fill that replaces a forward keeps the forward's name and goes out
  only after the owner's no-copy answer. The model never fills on an absorbed
  eviction alone.
* A tracker that named itself releases the line at its done-ack, after its
  entry write and the start of its completion, in the same step that frees
  it.

The stash added these:

* The write's response (the merge) needs no copy left. In the exact modes
  that is every first-phase answer. In count mode it is the counted holder
  answers and the owner's answer, and the kill-all answers of the other
  agents, the target's own included, may still be on their way.
* The stash snoop that was held back goes in the step in which the target's
  own first-phase answer arrives. An absorbed eviction of the target
  releases nothing, although in count mode it completes the count.
* A stashed partial write whose owner answers the recall with no copy (its
  drop was absorbed) merges into memory data, its speculative read or a
  read at the merge. One whose owner's flush was absorbed merges into the
  flushed data.
* The target never owes the tracker a first-phase answer and a stash answer
  at once. A snoop-ack I from the target is therefore the decline exactly
  when its first-phase answer is already in, although the flit carries no
  snoop code.
* After an accept the entry is written when the fill has started, as for
  any fill, and not at the done-ack. An eviction of the target absorbed
  before that write leaves the entry invalid, and one absorbed after it
  rewrites the entry.
* After a decline the line is released only when the merged line is in the
  write-back buffer and every first-phase answer is in. A decline can come
  before both, for example from a target that the first phase did not snoop.
* A stash snoop that reaches an agent holding a copy, or any snoop that
  reaches an agent while its accepted stash is pending, is an error. Agent
  rule 10 says nothing about either, because the slice never sends them.
* The fill waits for every first-phase answer as the specification says,
  although the model does not need it (see `Checking the checks`_). Only in
  count mode can answers still be due after the merge, and they come from
  agents that hold nothing.

Snoop-filter pipeline model
---------------------------

Contents
~~~~~~~~

The model holds the snoop-filter RAM as two banks of two sets of two ways,
three lines that all map to bank 0 set 0 (so the set overflows and needs a
victim), two trackers, one done-ack entry, one back-invalidation slot, one
write-back buffer entry and the hazard unit's rule of one active entry per
line. Every rule firing is one clock cycle, in which lane R may bring a new
lookup for an idle line, lane E a read-modify-write, the write port one write
or a done-ack one held line, the look-up-again port one lookup, and the slot
may end its recall or a write-back get its response.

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
or, when it did not hit, a release without a write. In the run with held
ways (``sf_pipe_done_ack``), a new version hands the line and way to the
done-ack entry if it is free, and otherwise the tracker keeps them. Either
way the line stays busy for requests and the way stays in the busy records
until a later done-ack, which wakes the bank. A read-modify-write leaves a
new version or an empty entry, and it may also meet a line held for its
done-ack.

In the run with the memory side (``sf_pipe_memory``), a read-modify-write
that empties the entry is a write-back with data and takes the write-back
buffer entry as it passes lane E. Every request starts a speculative read.
The read goes to memory at the earliest in the next cycle, and only when no
write-back of its line is waiting for its response, which covers a
write-back that passed lane E in the same cycle as the request.

In the run with errors (``sf_pipe``), a correctable error may appear in any
valid entry, one at a time. A lookup that reads one in a way that is not busy
and has not been written since queues a scrub write, which is dropped if a
write to that way enters the bank before it is done. Ways held for a
done-ack count as not busy for a scrub.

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
No read passes an earlier write-back        assertion when a read goes to memory: no
                                            write-back of its line is waiting for its
                                            response
Nothing parks forever                       a rule may stop new traffic at any time, and a
                                            state in which nothing but an empty cycle can
                                            fire is then a deadlock, so a parked lookup
                                            with no wake left in flight fails the run
Queues never overflow                       assertion at every push
==========================================  =============================================

With the read rule as modeled, the read check holds by construction. It fails
once the read is compared at its request instead (``COMPARE_AT_ISSUE``
false), and the deadlock check shows that reads held behind a write-back
always go out.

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
* Correctable errors together with held ways or with the memory side, and
  held ways together with the memory side. With all three the checker had
  explored 0.4 million states after 70 s with 0.2 million more queued, and
  with errors and held ways it had explored 0.25 million after 84 s on one
  thread with 0.13 million queued. Both queues were still growing at a
  third of the old model's rate, so we stopped them. A scrub of a way held
  for its done-ack is therefore not checked.
* Evictions absorbed by an active tracker, clean evictions of the last holder,
  and data values. A speculative read is checked only for its order against
  write-backs.
* A slot ending in the same cycle as a write response, and a done-ack in the
  same cycle as a completion write.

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
* A done-ack that releases a held line pulses the wake of its bank. A
  completion write also pulses it, although its way stays busy until the
  done-ack.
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
described, and each has a directed test under the name in its row. Five of
them are top-level tests of ``dv/tests.txt`` on both builds
(race_forward_then_evict, same_cycle_writeback_and_read,
done_ack_ways_then_miss, race_victim_completion_early and
stash_evict_crossing_kill). The stash runs found no counterexample to the
specification's rules for stashed writes. Their row was found with the rule
that they were written to check taken out. The other three are
races inside one unit, so we line them up at that unit's ports.
race_completion_vs_lookup and race_claim_fail_release are directed phases of
the snoop filter unit testbench, and race_claim_vs_request is a directed
phase of the hazard unit testbench. Such a phase runs in every seed of its
testbench on both builds, and the testbench's ``runs.txt`` also has a seed
named after it, so ``dv/bin/run_tests --test race_claim_vs_request`` runs it.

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
     - Keep the way busy while its completion write is queued. The test
       offers A's completion write and a lane lookup of another line of S at
       offsets of up to three cycles either way. It fails unless at least one
       write is taken in the cycle of the lookup's RAM read (two cycles before
       its result), and it expects the lookup to take another way or park.
   * - race_claim_vs_request
     - A request for line V passes the hazard unit in the cycle in which the
       slot claims V as a victim, and both become active on V.
     - The claim takes lane R. The test sends a request for V in the cycle of
       the claim, up to two cycles before it, up to two cycles after the claim
       is taken, and right after a claim that waited for the lane R stall. It
       fails unless a claim and a request for one line met in one cycle, and
       it expects exactly one of the two to wait in every case.
   * - race_claim_fail_release
     - A lookup for X needs victim V, and a request for V passes the hazard
       unit first, so the claim fails and X's tracker parks. V's tracker
       misses (an eviction has emptied V) and ends with a release and no
       write, so no wake comes and X waits for ever once traffic stops.
     - A release pulses the bank's wake. The test holds every other way of
       S, refuses X's victim because V's tracker holds V, and drops V's only
       sharer before V's lookup, so V's tracker misses into the emptied way
       while X is parked. With no other traffic, V's tracker gives the way
       back without a write, and X must wake and take that way. In the slice
       an agent's request that misses installs the requester, and atomics and
       I/O accesses reserve no way, so V's tracker would end with a write or
       hold no way at all. The test therefore plays the trackers from the
       testbench, as the model does.
   * - race_victim_completion_early
     - Found with the wait of the requester's completion write removed. The
       requester writes its new line into the victim way before the slot's
       invalidating write, which then erases the new entry.
     - None needed, the wait is in the design. The test serves the requester
       from a memory that answers in one or two cycles while the recall waits
       300 cycles in the fabric. It fails unless the requester's fill leaves
       before the victim read answers, and it checks that the completion write
       follows that answer and that the entry is right after the slot ends.
   * - same_cycle_writeback_and_read
     - Found with the read compared at its request. A write-back of line X
       passes lane E and a request for X passes lane R in the same cycle. The
       request's compare misses the write-back entry taken in that cycle, so
       its speculative read goes to memory in the next cycle while the write
       is still unanswered and returns the old data.
     - The read is compared with every write-back entry when it goes to
       memory. The test holds back the write response and expects no read of
       X before it and the written-back data in the fill.
   * - done_ack_ways_then_miss
     - Found with the wake on a done-ack removed. Both ways of a set are held
       for their done-acks, one by the done-ack entry and one by a tracker
       that found the table full. A miss in the set parks, and when both
       acks arrive nothing wakes it.
     - Every release of a busy record wakes its bank. The test holds every
       way of a set for its done-ack and expects the miss to take a victim
       once the acks arrive.
   * - stash_evict_crossing_kill
     - Found with the stash snoop sent with the first phase although the
       target is listed. Agent 0 holds the line in E after an earlier
       accepted stash. A stashed whole-line write for agent 0 sends it kill
       and the stash snoop together, and the stash snoop arrives first and
       finds agent 0 holding the line. If holders declined instead, the
       decline (snoop-ack I) would reach the slice while agent 0 still owed
       its kill answer, and the slice could not tell the two apart.
     - None needed, the stash snoop waits for the target's own first-phase
       answer in the design. The test holds the snoop link to the target,
       so its kill or recall waits in the fabric while the target evicts, and
       fails if a stash snoop leaves before the target's answer. It expects
       the accept, the target in E and the written line in memory, with
       every strobe set in its partial round. stash_listed_sharer sends the same write to an E owner
       without the eviction.

Checking the checks
-------------------

To see that the checks can fail, we ran each model once with one rule of the
design taken out. Every run found the fault except those of the scrub guard
and of the stash fill's wait. The message model runs were made on its
one-line form, before the second line and the park were added, and have not
been repeated since, except the two stash rows, which were run on
``protocol_stash``.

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
   * - A done-ack that lets a held way go wakes its bank
     - pipeline model (held ways), deadlock, done_ack_ways_then_miss
   * - A read is compared with the write-back buffer when it goes to memory
     - pipeline model (memory side), a read passes an earlier write-back,
       same_cycle_writeback_and_read
   * - The stash snoop waits for the target's own first-phase answer when
       the first phase snoops the target
     - message model, stash snoop to a holder, stash_evict_crossing_kill.
       With holders declining instead, the decline reaches the slice while
       the target still owes its kill answer.
   * - The stash fill waits for every first-phase answer, not only for the
       merge
     - nothing, in 2,071,203 states, as explained under the decisions
