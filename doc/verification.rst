Verification
============

Reference model
---------------

The C reference model keeps, next to the golden memory and every agent's
permitted state, the directory that the slice must record for each line: the
owner, the sharers, and whether the stored entry is exact or in count mode.
The monitor feeds it every request, eviction, snoop, answer, completion,
drop-ack and done-ack seen at the slice's ports. Answers and completions
update the directory as the tables of the interface specification say
(requests by directory state, count-mode requests, snoop answers), and an
eviction removes its agent when it arrives.

Snoops are grouped into transactions by their home id and line. A request's
transaction is named by its completion, and a back-invalidation slot's by its
home id. Each transaction starts from the directory as it stood when the
previous one on the line could have ended (done-ack, every answer and every
planned snoop in). The model then checks, at every snoop and at the
completion, that what the slice sent is exactly what the decision table gives
for that directory: the snoop kinds and targets (forward-shared or
forward-owned to the owner, recall, kill to each listed sharer, kill-all to
every agent but the owner and a fetch-owned requester in count mode), the
completion kind and granted state, and that a completion from the slice comes
only after every listed holder it snooped has answered or dropped its copy. A
slot must recall the owner and kill exactly the victim's sharers.

We cannot see when a transaction decides, so an eviction that was not yet
acknowledged when the previous transaction ended may or may not be in the
decision. The model accepts either, trying every such set (up to ten
evictions, beyond which the transaction is counted as unchecked).

An entry in the large build enters count mode once it lists a fifth sharer,
either at the decision (the requester of a shared fill) or at an old owner's
forward-done S, and a later drop only lowers the count. An eviction seen after
a transaction's first snoop or completion came after its decision, so it
cannot keep the entry out of count mode. The model therefore expects count
mode when the decision's sharers, with every uncertain eviction applied and
the requester added, number more than four. It accepts either form when the
fifth sharer rests on an eviction that may have come before the decision, or
on a forward-done S seen less than 8 cycles after a drop, and it expects the
exact form otherwise. For example, with four sharers and no owner, a
fetch-shared whose fill is sent and a drop that arrives after it leave count
mode with a count of four.

A second line of the model checks the rest of the protocol: a transaction may
only start on a line once the previous one could have ended, and an eviction
must come from an agent that the directory lists.

I/O accesses
~~~~~~~~~~~~

A transaction of the I/O bridge has no request on the agent links, so the I/O
master tells the model about every supported access twice: when its address is
accepted, and when the first beat of its response (R or B) appears. The access
was served somewhere in between, after every access accepted before it on the
same line. We match it in one of two ways.

* A transaction on the line whose snoops carry a tracker id and that ends
  without a completion to any agent is the bridge's, and so is one that sends
  copy. It is matched to the oldest open access on the line whose plan it
  fits, and every open access ahead of that one must have been served without
  a snoop. A read plans copy to the owner. A write plans recall to the owner
  when it leaves bytes of the line unwritten and kill otherwise, kill to each
  sharer, and in count mode kill-all to every agent but the owner.
* An access that no such transaction has taken by its response was served
  between two transactions on its line. The directory must then, at some point
  after the access was accepted, have called for no snoop: no owner for a
  read, and nobody listed for a write.

An I/O read leaves the directory as it was, and the owner keeps its state. An
I/O write leaves it empty. When an agent's completion arrives for a
transaction that fits both the agent's request and an open access (the access
then served first and the request after it without a snoop), the model keeps
the request's reading and lets the access go unmatched, and the access then
needs no snoop-free point of its own. The model's summary counts such
accesses as possibly served in a request's transaction. A match is certain
when no other transaction on the line could have been the access's, or that
of an open access ahead of it. A write matched for certain lands in the
model's copy of the line when its transaction ends, so every later fill,
forward, I/O read and memory write of the line must carry it. The response of
one access settles only that access and the open ones ahead of it, because
the transaction under way may still belong to an agent's request. The
exception is an access that needed a snoop and got none from that
transaction. It can only have been served after the transaction ended, and a
transaction that ends without a completion is the bridge's, so the
transaction is matched at once.

The oldest open read is not always the right one. A read that found the line
with no owner may have been served from memory while its response waits on a
held R channel, for example behind a read of another line with the same ID.
Its place in the line's order then lies before the owner appeared, and the
copy snoop that the model gave it belongs to the next read. We see this when a
read that needed a snoop shows its first beat without one. The model then
moves the copy snoops of the snooped reads ahead of it one read later each,
back to the first read that can have gone from memory, and counts that read as
served without a snoop. That read must have found the line with no owner after
the transaction of the snooped access ahead of it, because the bridge serves a
line's accesses in acceptance order, and every read must have been accepted
before the transaction it takes started. Only an unbroken run of snooped reads
is moved, and writes never are. The summary counts the moves.

The data at the I/O port is checked against the model's copy of the line. A
supported write is held as pending bytes and strobes from its last W beat. It
lands, merged into the line's current content, when its response arrives or
its transaction is matched for certain, or earlier when a fill, forward, I/O
read or memory write of the line shows its bytes. Every pending write to the
line that was accepted before it lands first, since the bridge serves a line's
accesses in acceptance order. A read must return, on the bytes it covers, a
content that the line held between the read's acceptance and its last beat.
It must not show a write accepted after it, nor any content that followed
such a write. Every memory write of the line must carry a content the model
knows (the current one, the current one with pending writes merged in, or an
older one allowed by the write order), and a memory write with partial
strobes must write exactly the bytes of an I/O write to a line that no cache
owned. At the end of every test the caches give back their lines, and memory
must then hold the current content of each line, I/O writes included.

These checks run in every test, because the I/O master reports every
supported access, and the probe read after each reset is one. For example,
``io_random_mix`` checks each random read against the writes of six IDs and
the agents' stores to the same pool of lines. The model's summary gives the
I/O reads and writes by the directory found and by outcome, the same classes
that the request covergroup counts for them.

Stashed writes
~~~~~~~~~~~~~~

The I/O master tells the model, at the AW handshake, which writes stash and
into which agent. It decides this as the bridge does: the hint set,
``CTRL.STASH_EN`` set at that edge, a supported access and a target below
``NUM_AGENTS``. The monitor then reports the stash snoop, its answer, the
stash fill and the fill's done-ack.

A stash snoop joins the write's own transaction, or starts it when the first
phase snoops nobody, and it is given to the oldest open stashed write on the
line with that target. The model checks that it comes from a tracker, that the
target owes that home id no first-phase answer and is not listed in the
directory, and that no first-phase snoop reaches the target after it. The
answer must be in state I. A stash fill may come only after the accept and
after every first-phase answer, with the directory empty, and its data must be
exactly the line with the stashed write merged in, together with every write
accepted before it. From the fill on the directory holds the target as owner
in E, and at quiet points the snoop filter must agree. After a decline or a
drop the directory stays empty. A stashed partial write that reaches memory
with partial strobes after its stash went ahead is an error.

A drop shows no flit, so the model infers it when the line moves on without
the write's stash snoop: a completion, a back-invalidation slot, another
tracker's snoop of the line, a later stash snoop or a quiet point. A drop is
an error when the first phase found the line listed, because a hit always
keeps its way. The model counts accepts, declines and drops since reset
(``sph_model_stash_counts``, cleared by ``sph_model_stash_clear``), so tests
compare them with the three ``CNT_STASH_*`` registers after ``wait_quiet``.
It also queues one sample per ended stash, with its outcome and the kind of
its first phase, for the stash covergroup (``sph_home_stash_sample``).

Snoop filter against the caches
-------------------------------

At every quiet point of a test (agents idle, fabric and memory empty, the
slice silent for 50 cycles) the testbench reads every way of every bank out of
the RAM models, decodes it and hands each valid entry to the model. A way word
is decoded as the tag code word in bits 38:0 and the directory code word in
bits 77:39, each with its data in the low bits. The directory field is
``sf_dir_t`` (pointer count in the top bits of ``sharers`` and pointers from
bit 0 in the large build, a presence vector in the small build, the count in
the low bits in count mode). The check bits are not checked.

.. list-table:: Quiet-point checks
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Failure message
   * - Exact entry lists exactly the caches' owner and S holders
     - snoop filter entry does not match the caches
   * - Count entry has the caches' owner and a count equal to the S holders
     - snoop filter count entry does not match the caches
   * - Form is the one the directory rules give (count mode above four
       sharers until an exclusive owner or an empty entry)
     - snoop filter entry should be in count mode, or in count mode that
       should list its sharers
   * - Every line held by a cache has an entry, and no line has two
     - line held by caches has no snoop filter entry, snoop filter lists the
       line twice
   * - Pointers in range, no agent twice, owner not also a sharer, no valid
       entry that lists nobody
     - home check: ... holds ...

The reference model accepts a recover broadcast only on a line whose directory
field a test has reported lost, or in a set with a retired way. It then expects
recover to every agent, and a completion as on an invalid entry (a fill in E
for a fetch-shared, in M otherwise) only after every agent has answered or
dropped its copy.

At quiet points a shared-by-all entry counts as the entry of its line, with
any holders, and a retired way must have its directory fields zero. A set with
retired ways may have as many lines held by caches without an entry as it has
retired ways.

Top-level tests
---------------

Every test below runs on the top-level testbench with the reference model
checking each load, the single-writer rule and the memory write order. A test
passes when it ends with every agent idle, the fabric empty, all credits back
and no model error.

The testbench drives ``slice_id_i`` from ``+SLICE=n`` (default 0), and every
line address it makes carries that slice's select bits. A run in
``dv/tests.txt`` may list plusargs after its seed, for example
``small random_mix pool_8_slice_1 13 +SLICE=1``.

Checks in every test
~~~~~~~~~~~~~~~~~~~~

* A snoop comes from a tracker or a back-invalidation slot, and a slot sends
  only recall, kill, kill-all or recover.
* A forward names for the done-ack either its own tracker or a done-ack entry.
  The owner copies that name into the forwarded data, and the requester's
  done-ack carries it back.
* A fill, upgraded or atomic-old names a tracker or a done-ack entry, and so
  does every done-ack.
* Requests take trackers in the order in which they arrived on the request
  link. The testbench queues each request flit as it arrives and matches it
  with the ingress's ``alloc_valid_o`` and ``alloc_req_o``. A request that a
  later one passed must be refused, so it waits for its retry, and one still
  waiting at the end fails the test. I/O accesses are left out, because the
  bridge takes turns with the park's head.
* The park never holds and keeps more than ``PARK_ENTRIES`` entries together,
  and it is empty with no entry kept at the end.
* Memory writes of a line carry data that the slice took in on its data link
  (flush or snoop-data), in the order it took it in. Superseded versions may
  be skipped. This check is off for tests that use atomics or the I/O bridge,
  whose writes carry new data.
* A stash snoop names a tracker and goes to an agent that owes that tracker
  no first-phase answer, with at most one stash snoop open per agent and
  home id. It is answered once, by stash-accept or snoop-ack I. The stash
  fill is in E with txn 0, comes only after the accept and after every
  first-phase answer, and its done-ack is counted. The monitor and the
  testbench's own stash log both check this, and the stash log keeps the
  cycles of each stash snoop, answer, fill and done-ack for the tests.

Back-invalidation
~~~~~~~~~~~~~~~~~

Lines of one set are built from a set index and a tag, so a test can fill a
set with exactly ``SF_WAYS`` lines and then miss in it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``victim_under_load``
     - Random traffic from every agent on two sets with ``SF_WAYS`` + 8 lines
       each and a fabric delay of 1 to 16 cycles. Victims must be taken and
       some must have dirty owners. At the end every cache evicts everything
       and memory must hold the last version of every line.
   * - ``victim_dirty_waiting_request``
     - Every way holds a dirty line and recalls are held in the fabric. A
       request for the recalled line waits until the slot ends, then misses.
       Memory holds the owner's data, and the victim is snooped once.
   * - ``victim_races_upgrade``
     - The victim is the only way without an owner, shared by two agents. One
       of them stores while its kill is held (an upgrade that crosses the kill)
       or after it (a fetch-owned). The store must be served by a fill in M.
   * - ``victim_count_mode``
     - Large build. A victim in count mode without an owner gets kill-all
       from its slot, exactly one per agent, and a read of it waits.
   * - ``victim_writeback_crosses_recall``
     - The owner flushes its victim line with the recall held, either before
       the recall reaches it or while the flush itself is held. Memory must
       end with the flushed data.
   * - ``victim_all_slots_busy``
     - Five misses need victims while recalls are held. Exactly four recalls
       may be out, at least one miss must wait, and all finish once the
       recalls go.
   * - ``victim_all_ways_busy``
     - Every way is held by a tracker waiting for its forward. A miss in the
       set must take no victim while they wait, then complete.
   * - ``race_victim_completion_early``
     - A miss takes a dirty victim while the recall is held for 300 cycles
       and memory answers in one or two cycles. The requester's fill must
       leave before the snoop filter answers the victim read, its completion
       write must follow that answer, and after the slot ends a store by
       another agent must be forwarded from the requester.
   * - ``victim_set_overflow``
     - From an idle slice, one fetch-shared a cycle from the agents in turn
       to distinct lines of one set (32 lines of set 0x321 in the large
       build, 20 in the small one, ``+COUNT``), with a fabric delay of 1 and
       memory 100 cycles away. The fetches past ``SF_WAYS`` need victims
       while every slot is busy. Every fetch must be filled within 4000
       cycles, each victim snooped once by its slot, and exactly ``SF_WAYS``
       lines of the set stay cached.
   * - ``hot_sets_mix``
     - Random fetches, upgrades, drops, flushes and atomics from every agent
       on three sets of 24 lines each (``+SETS``, ``+LINES``), with a fabric
       delay of 1, memory 20 cycles away (``+MEMORY``) and 30,000 cycles of
       traffic. The seed draws the sets unless ``+SET`` and ``+SET_STEP``
       give them. No read may start with an ARID whose last read has not
       returned. At the end every line is read once more and every cache
       gives its lines back. A fourth run has four sets of 12 lines, memory
       100 cycles away and mostly loads.

Tracker hand-off
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``hammer_fetch_owned``
     - Every agent stores to one line with a fabric delay of 4, so nearly
       every request is served by a forward. The arrival-order and one-retry
       bounds hold.
   * - ``forward_done_ack_table_full``
     - Held done-acks fill the done-ack table (16 large, 4 small). A forward
       sent then must name its tracker. With the table free again, a forward
       must name a done-ack entry.
   * - ``writeback_crosses_forward_slow_bresp``
     - The owner flushes across a forward while the write response takes 400
       extra cycles, and a reader asks before that response. The requester's
       early done-ack must not release the line.
   * - ``done_ack_ways_then_miss``
     - Every way of a set is held for a done-ack (all by done-ack entries in
       the large build, half of them in the small one). A miss must wait and
       then take a victim once the acks arrive.
   * - ``fills_stalled_on_credits``
     - Throughput-like traffic on a two-flit data buffer, with the outbound
       data credits withheld in bursts of 20 to 120 cycles. As in
       ``credit_exhaustion_snoop``, the fabric is set first and the slice is
       then reset with its partners, so that the depth is given at link-up.
       Every fill is checked by the model, and the data credits the slice
       holds plus its data flits not yet delivered to an agent must never
       exceed two.
   * - ``credit_exhaustion_snoop``
     - The agents' snoop buffer holds one flit. A partner gives its buffer
       depth as credits at link-up, so the test sets the fabric and then
       resets the slice with its partners. Set after link-up, the new depth
       would leave the slice every credit handed out before it, and the
       broadcast would not wait. Every agent reads a line and the last one
       writes it, so every other agent is snooped (kill-all in the large
       build), and 6,000 cycles of random traffic follow. Counted at the
       ports, the snoop credits the slice holds plus the snoop flits not yet
       delivered to an agent must never exceed one.
   * - ``snoop_credits_withheld``
     - Forwards between two writers spend the slice's snoop credits while the
       fabric returns none. A write of a line shared by every agent but the
       writers and a write of a line shared by two agents then wait for
       credits. Meanwhile ``NUM_TRACKERS`` + 8 cold fetches, a flush and a
       drop must be served with no snoop leaving, and the flushed data must
       reach memory. Once credits return (two at a time), both writes end in
       M, the first after one answer from each sharer, and every snoop of the
       first write leaves before any of the second.
   * - ``own_evict_overtakes_done_ack``
     - The requester evicts its line (drop, flush, and flush after a forward)
       while its own done-ack is held, early and 30 cycles later. A later
       writer must snoop nobody.

``throughput_uniform`` runs the throughput conditions of the specification
with every agent allowed four requests outstanding. On the large build it
fails below 0.5 requests a cycle and on any retry, and on the small build it
only reports. Besides the rate it prints the mean and peak of trackers in use
(from ``trk_free_o`` of the tracker array), done-ack entries named and not yet
acknowledged (from the links), write-back entries in use (allocations at the
memory master's ``wb_alloc`` and ``mw`` ports, frees at B), and parked
requests (from the ingress's ``park_used_o``). The figures below are counted
at the slice's ports over the measured window.

.. list-table:: Port figures of the throughput runs
   :header-rows: 1
   :widths: 35 65

   * - Figure
     - Counted as
   * - AXI read data idle while memory had data due
     - cycles without an R handshake in which the memory model held read
       data whose latency had passed, so only RREADY could stop it
   * - Outbound data link idle while owed fills waited
     - cycles without a flit on the outbound data link in which a request had
       its memory read's data back (the read is matched to the request by its
       ARID and the tracker the request took), had no completion yet, and had
       no forward sent for it. The speculative read of a forwarded request
       owes no fill, and neither does a read of a line whose request is still
       waiting behind another. A forward that finds no copy, after which the
       slice does fill, is not counted.
   * - Request-link flits per cycle
     - request flits (new, resent and clean evictions) over the window
   * - Request link out of credits while a flit was due
     - cycles without a request-link flit in which the fabric held no request
       credit and had a flit whose delay had passed
   * - Response-link flits per cycle
     - outbound response flits (drop-acks, upgraded, retries and grants)
       over the window
   * - AXI write slots in use
     - AW handshakes minus B handshakes, sampled every cycle

``throughput_overload`` runs the same traffic with eight transactions per
agent (256 in all, evictions included), more than the trackers and the park
hold together. It reports its rate, retries and both link loads and has no
target. Its ``four_each_a`` run keeps the earlier load of four per agent.

Data sources, done-ack names and the write-back buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most of these tests set a fixed fabric delay and a fixed memory latency, so
that a packet released from the fabric lands on a known cycle, and they time
their releases from the cycle the speculative read was seen on AXI. Every
fill is checked by the reference model and every test runs with the slice's
own assertions on. Most end by checking that no done-ack name is outstanding
on the links, that no done-ack entry still holds a line, and that no entry was
held past its bound. The memory model can hold AW or AR off (``aw_hold``,
``ar_hold``), delay every write response (``write_extra``), space the two beats
of a read (``read_beat_gap``) and fail any write (``writes_refused``), and the
fabric can space the two beats of every packet to the slice
(``home_beat_gap``). As the interface specification says under Hold-time
bounds, cycles in which a partner withholds packets or credits do not count.
These are the cycles with AW or AR held, a fabric hold or credits withheld, and
they count neither toward the tracker check and the home check nor toward the
monitor's completion bound or an agent's time-out. The write delay is part of
the memory term.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``stale_fill_window``
     - The requester's speculative read is out while the owner's flush, the
       owner's forward, snoop data of an O owner, or an E or M owner's
       eviction after it forwarded arrives 16 cycles before to 12 cycles after
       the memory data, one cycle apart (8 kinds). An I/O read copies the line
       from its M owner, which then stores and flushes. Both answers wait in
       the fabric, and the copy is let go 2 to 16 cycles ahead of the memory
       data and the flush 1 to 8 cycles after the copy. All of it runs with the two beats of every read back to back and
       up to three cycles apart, and the I/O rounds also with one idle cycle
       between the beats of every packet to the slice (1,888 rounds). Each
       requester gets exactly one completion with the current data, a home
       fill that replaces a forward carries the forward's name, the I/O read
       returns a version the line held during the read, and the flushed data
       reaches memory.
   * - ``race_flush_during_spec_read``
     - The owner's flush and a fetch-shared or fetch-owned of its line are let
       go from the fabric 2 cycles before to 8 cycles after each other, with
       a fabric delay of 1 and memory 200 cycles away. In some rounds the
       speculative read must go out ahead of the flush's memory write and the
       owner must see no snoop, so the flush is absorbed before any snoop
       leaves. Every fetch gets one fill with the flushed data.
   * - ``race_flush_after_spec_read``
     - The owner's flush and its forward are held in the fabric, and a
       fetch-shared (fetch-owned in the second round) is sent. The flush goes
       once a memory read of the line newer than the owner's own fetch is on
       AXI, with memory 150 or 250 extra cycles away in the first two rounds.
       Each round must see the flush reach the slice while that read is still
       out, counted at the ports as ``flush_after_spec_read_c`` counts it, and
       the fetch must end holding the line.
   * - ``forward_name_kept``
     - A forward names a done-ack entry. The owner's flush crosses it, with
       memory data early or late, and the home fill that replaces the forward
       must carry the forward's name. Then the owner forwards and evicts (a
       flush from O, a drop from S) and its eviction overtakes the
       forward-done. The requester must get the forward alone, and its
       done-ack must carry the forward's name.
   * - ``victim_reserved_entry_unused``
     - A slot reserves a write-back entry for a dirty victim whose flush
       crosses the recall (before the recall reaches the owner, and while the
       flush is held), and for a shared-by-all victim with no owner, taken
       while every other way of its set is held for a done-ack. A read of the
       victim sent while the slot is busy must be served, and the victim must
       see no memory write beyond its own flush.
   * - ``upgrade_grant_credits_withheld``
     - Four upgrades wait for outbound response credits while held done-acks
       fill the done-ack table and further fetches cycle through the free
       trackers. From the upgrade request to its done-ack, no message for
       another line may carry the name that the grant carries.
   * - ``same_cycle_writeback_and_read``
     - An M owner's flush and a fetch-shared or fetch-owned of the same line
       are released from the fabric up to 4 cycles apart either way, while the
       flush's write waits, in the buffer with AW held off or on AXI with its
       response 60 cycles late. The fetch must get the flushed data, and
       memory's check that no read starts while a write of its line is open
       stays on.
   * - ``axi_writes_sixteen``
     - ``WB_ENTRIES`` + 8 flushes with write responses 400 cycles late. Exactly
       16 writes are on AXI at the peak, and every line ends in memory with its
       flushed data.
   * - ``wb_full_slot_reserve``
     - ``WB_ENTRIES`` + 4 flushes with write responses 300 cycles late, then a
       miss in a full set of dirty lines. The slot's recall must complete, the
       victim's data reach memory and the miss be served.
   * - ``two_writebacks_one_line``
     - An M owner's flush crosses a forward-owned and supplies the fill, and
       the new owner stores and flushes again while the first write is still
       unanswered (400 extra cycles, and behind 16 other writes in the second
       round). Two flushes of the line must be open at once, and memory must
       end with the second.
   * - ``io_read_absorbs_drop``
     - A sharer drops its copy 0 to 9 cycles after an I/O read's memory read
       went out (memory answers after 200 cycles), and, in a second round,
       while the O owner's copy answer is held in the fabric. The read's
       tracker absorbs the drop. At the next quiet point the snoop filter must
       not list the sharer, and a later writer must not kill it.
   * - ``stall_read_address``
     - One fetch-shared at an idle slice while memory holds ARREADY low for
       70,000 cycles (``+STALL=n`` sets the length). No assertion may fire,
       the read must still wait on AR at the end of the stall, and the fetch
       must then get its fill in E.
   * - ``stall_snoop_answer``
     - The same with the line in M at another agent, whose forward-done is
       held in the fabric for 70,000 cycles after it forwarded. The requester
       ends in S and the owner in O after one snoop.
   * - ``stall_snoop_credits``
     - The same with no snoop credit returned for 70,000 cycles, after
       forwards between two writers spent every credit the slice held. No
       snoop may leave during the stall, and the fetch completes after it.

Park, retries and grants
~~~~~~~~~~~~~~~~~~~~~~~~

Most park tests hold every tracker with cold fetches whose memory data comes
back 300 cycles late, then send further fetches from all agents but the last,
whose port stays free for hand-made flits. They use a fixed fabric delay and a
fixed memory latency. The retry tests give the agents more requests than the
trackers and the park hold together: ``(NUM_TRACKERS + PARK_ENTRIES) /
NUM_AGENTS + 6`` each, with no think time and memory 100 or 300 cycles away.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``park_arrival_order``
     - ``PARK_ENTRIES`` - 4 fetches park behind full trackers without a retry
       or a memory read. Eight more arrive while the park drains. The first
       memory reads of the parked and later lines must come in arrival order.
       A tracker counts as free from its ``trk_free_o`` once no allocation has
       named it for three cycles, and no more than 2 cycles in a row may pass
       without an allocation while one is free and requests are parked.
   * - ``park_evict_parked_line``
     - An M owner flushes, and one of two sharers drops, a line whose request
       is parked. Both get their drop-acks while the requests are still
       parked. The fetch-shared then gets E with the flushed data and snoops
       nobody, and the fetch-owned kills only the sharer that kept its copy.
   * - ``park_atomic``
     - Adds of 1 from four agents (two in the small build) to a line held in
       M elsewhere park behind full trackers. The old values must rise by one
       in arrival order, the owner is recalled once, and the line ends
       uncached with the sum.
   * - ``park_reset_grants_owed``
     - Reset with the park full and eight grants owed, then with eight
       entries kept for grants held in the fabric. The park is empty after
       reset, the first access after link-up is served, no retry or grant
       leaves in the next 200 cycles, and a last round refuses and grants
       again.
   * - ``park_io_bridge_loop``
     - Agents keep more requests outstanding than trackers and park entries
       (memory 200 cycles away) while the I/O master runs reads and writes on
       eight lines in a loop. I/O accesses must be answered OKAY, some while
       the park is full, and the agents' grants must match their retries
       with no entry kept at the end.
   * - ``park_grant_after_drain``
     - The trackers and the park are full and ``PARK_ENTRIES`` + 4 more
       fetches are refused. Each must be retried once and granted once, and
       some resends must go straight to a free tracker after the park has
       drained.
   * - ``park_one_entry_read_ahead``
     - Requests are sent whenever fewer than two are parked or on their way,
       with memory 300 cycles away in the large build and 100 in the small
       one, so that the park holds zero to two requests while every tracker
       is busy. At least 20 requests must arrive
       with exactly one parked, and every request is served once with data
       the reference model accepts.
   * - ``park_resend_parks``
     - Trackers free one every 6 cycles, so the resends of eight refused
       fetches arrive while requests are still parked and must park in their
       kept entries with no error logged. A resend without a grant from the
       free port then parks as a new request, is served, and is logged once
       as a protocol error.
   * - ``park_stray_resend_refused``
     - With every tracker busy and every park entry full, the free port sends
       a resend for which it holds no grant. It is refused like a new request
       and logged once as a protocol error. Its grant follows, the proper
       resend is filled, and no other request is refused.
   * - ``park_resend_unused_op``
     - The last three ports stay free for hand-made flits. Three trackers free
       early, while the other trackers and the parked requests that take the
       early ones stay busy for 3000 cycles. Those ports are refused with the
       park full and get their grants, and five more fetches are refused
       after them. Each of the three ports then resends
       with an unused op code (5, 6 and 7). Each resend must spend its grant
       and free its kept entry, which goes at once to an owed grant, so the
       park ends full with no entry kept and two grants still owed, and the
       log must hold exactly one class 3 record for each port with its line.
       The park then drains, every grant goes out, every request is served
       once, and the three requests sent again as new ones are filled.
   * - ``hammer_one_line`` (``+BACKGROUND``)
     - Every agent hammers one line while the test keeps cold fetches
       outstanding, so that the slice holds ``+BACKGROUND`` more requests
       than its trackers and park together. Hammering requests must be
       refused too, none more than once, and none may wait behind more than
       ``NUM_AGENTS`` - 1 requests that arrived before it. For a resent
       request the count starts at the resend.
   * - ``retry_resend``
     - The retry load above with memory 300 cycles away. Every refused
       request is retried once and granted once.
   * - ``resend_before_retry``
     - The same with memory 100 cycles away and every retry delayed by 600
       cycles in the fabric, so that grants reach their agents first. A
       delayed retry holds no response-link credit (it has left the
       endpoint's buffer), because a held credit would let the slow retries
       stop every other response.
   * - ``park_hot_set_no_retry``
     - ``NUM_TRACKERS`` + ``PARK_ENTRIES`` fetch-shared (160 in the large
       build, 40 in the small one) to distinct lines of set 0x321, one a
       cycle from the agents in turn, with a fabric delay of 1 and memory 10
       cycles away. The lane waits while the set's bank has no room, so the
       park can fill. A request may be refused only while every park entry
       holds a request, is kept or goes to an owed grant, and each refused
       request is resent once and served. No more than 2 cycles in a row may
       pass without an allocation while a tracker is free, requests are
       parked, no woken waiter passes and every bank has room, and each
       victim is snooped once.

Count mode with five readers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``count_mode_five_readers`` (large build) reads a line with five agents one at
a time and runs the quiet-point check after each. The entry must hold four
pointers after the fourth reader and a count of five after the fifth. A sixth
agent then reads the line while its memory read is slowed by 400 cycles, and
two of the first readers drop their copies during that read, so the tracker
absorbs both drops. The read must not complete before the drops, must send no
kill-all, and the quiet-point check then reads back a count of four. A seventh
agent writes the line. The write must go out as kill-all to every agent but
the writer and complete after exactly four holder answers, every other agent
must end in I, and a following read must snoop only the new owner.

``count_mode_drop_after_decision`` runs on both builds. Four agents share a
line, and a fifth reads it from a memory that answers after exactly 200
cycles. One of the four drops its copy 176 to 207 cycles after that read went
out, one offset per round over 32 rounds, so the drop meets the tracker
before its entry is written, in the cycles around the write, and after the
fill. A writer must then complete after exactly four holder answers, and in
the large build its snoops must be kill-all to every other agent. In the last
round an M owner and four sharers hold a line, and the forward snoop of a
fifth reader is held in the fabric while a sharer drops. The writer must then
recall the owner, and in the large build send kill-all to every agent but the
owner and itself. The small build runs the same steps and must kill exactly
the holders of its presence vector.

``race_late_snoop_next_copy`` holds a forward-shared on its way to an M owner,
which flushes and asks for the line again. The owner's new request must not be
served before it has answered the forward. In the large build a kill-all to a
non-holder of a count-mode line is held past the writer's completion, and that
agent's fetch must wait until the kill-all has been answered.

Registers, errors and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive the register block through the testbench's APB4 driver
(``sph_tb_apb``). Its ``read`` and ``write`` tasks take a byte strobe and a
protection type, count wait states, and give up on a transfer that reset cuts
off. When a test offers a transfer in the first cycle after reset (the
``junk`` flag of ``reset_all``), the driver also starts a read of ``ID`` in
that cycle, and the test checks that it completes with the right value and at
most three wait states. Register offsets, fields and reset values come from
``sw/sph_regs.h`` through a small DPI file (``dv/tb/sph_tb_regs_dpi.c``), and
the tests hold them against the register map of the specification, so the
header, the RTL and the specification cannot drift apart unnoticed.

Errors are injected through ``INJECT_CTRL`` and the two masks. A test first
finds the way that holds its line by reading the snoop filter's RAM models,
arms the injection, makes a request whose completion write takes the flipped
bits, and then makes a lookup of another line of the same set, which finds the
error in a way that is not busy. Each injected error is found before the next
quiet point, because the quiet-point check reads raw entries. Protocol errors
are sent by the last agent's port while that agent stays idle (a "phantom"
agent). The testbench takes the home's answers to those flits out of the
fabric before they reach the agent, and the test keeps the monitor's books
level for each flit that breaks the protocol on purpose.

.. list-table:: Error and register tests
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``regs_reset_access``
     - Header offsets and reset values against the specification, and
       ``CONFIG0`` and ``CONFIG1`` against the build. Every register at its
       reset value during the init sweep, a read of ``ID`` and a write in the
       first cycle after reset, ``STATUS.INIT_DONE`` before and after link-up.
       PSLVERR with no effect for writes to read-only registers, reads of
       ``ERR_LOG_CTRL`` and every unlisted word of the first 256 bytes (and a
       spread above), reading zero. Exactly the listed fields of every
       read-write register, byte strobes, every ``PPROT`` value, ``INT_STATUS``
       write-one-to-clear, the interrupt against ``INT_ENABLE``. The event
       counters against the flits and AXI handshakes seen at the ports,
       ``SPEC_READ_EN`` off (a forwarded fetch reads no memory) and
       ``COUNTER_CLEAR``. ``CTRL`` resets to 0x0000_0005, and the three stash
       counters must not move in a run without stashes.
   * - ``sf_error_recovery``
     - Random traffic on a pool of eight lines while a single-bit error, a
       directory double error and a tag double error are injected, each in a
       set of its own. Each gives one record with its class, set, way and line
       (zero after a tag double error). A single-bit error is counted in
       ``SF_SINGLE_COUNT``, is scrubbed (a second lookup logs nothing) and
       needs its enable for the interrupt. A directory double error leaves a
       shared-by-all entry, and the next request on the line sends exactly one
       recover to every agent. A tag double error retires the way
       (``STATUS.RETIRED_WAYS`` + 1), a drop of the lost line is acknowledged
       without a record, misses in the set recover and hits do not. The run
       ends with every line loaded again and every cache drained, and memory
       must hold the last version of each line.
   * - ``recover_pending_writer``
     - A line shared by two agents loses its directory field. A writer (an
       upgrade from S, then a fetch-owned from I) starts the recover while one
       recover snoop is held in the fabric, and two more writers queue behind
       it, one of them a sharer with its own upgrade pending. Nothing completes
       while the recover is out, the first writer gets a fill in M, the last
       writer ends in M and the line is recovered once.
   * - ``recover_dirty_to_memory``
     - A line whose owner holds it in M (then in O with a sharer) loses its
       directory field. A fetch-shared recovers the dirty data and gets a fill
       in E, then drops the line without data. Memory must hold the owner's
       version.
   * - ``recover_crosses_eviction``
     - A line shared by two agents (then owned in O with a sharer) loses its
       directory field. A writer's recover is held in the fabric on its way to
       one holder, which then drops (then flushes) the line. The eviction is
       acknowledged while the recover is out, the line is recovered once, the
       writer ends in M and both holders in I.
   * - ``error_log_overflow``
     - Ten memory read errors into the eight-record log. ``LEVEL`` is 8,
       ``OVERFLOW`` is 2 and ``INT_STATUS.LOG_OVERFLOW`` is set. Records pop in
       order, two more errors fill the room made, ``CLEAR_OVERFLOW`` clears the
       count and nothing else, a pop of an empty log does nothing, and the
       interrupt follows each cause and its enable.
   * - ``axi_error_responses``
     - A read answered SLVERR, a read answered DECERR and a write answered
       SLVERR, each logged as class 4 or 5 with its line. The data arrives
       unchanged and memory keeps the written line. Then random traffic with 8 %
       of reads and writes answered with an error, the log drained every 100
       cycles: every error response is logged once, with its line, or counted
       as lost.
   * - ``protocol_errors``
     - Under random traffic, a drop from an agent that holds nothing, a
       snoop-ack and a done-ack to a tracker that asked the sender for
       neither (while the tracker waits for a held kill), requests with op
       codes 5 to 7, and a resend without a grant. Each is logged as class 3
       with the sender and the line, raises the interrupt, and changes
       nothing else: the tracker still waits for its kill, the resent request
       is served as a new one, and every other request completes.
   * - ``protocol_errors_data_link``
     - Under random traffic, the phantom agent flushes a line that no cache
       holds and a shared line whose entry does not list it, each with the
       data that memory holds. It then sends snoop-data with the home id of a
       recall held in the fabric, and a forward-done with the home id of a
       held forward. Each is logged once as class 3 with the sender and the
       line. The flushes are acknowledged and written to memory, the next
       writer of the shared line kills both listed sharers and not the
       phantom, and the writer and the reader complete once, only after the
       real owner has answered.
   * - ``sf_single_error_directory``
     - The write of a sharer's fetch takes a single-bit error in the owner
       pointer (first round) or in its valid bit (second) of a line with an
       owner. The next writer must snoop exactly the owner and the sharer,
       and the error gives one class 0 record with its set, way and line, one
       more ``SF_SINGLE_COUNT`` and the class 0 interrupt.
   * - ``tag_error_found_by_miss``
     - The way of a line held in O and S takes a tag double error, and the
       first lookup of the set after it is a miss, on the lost line itself in
       the first round and on a line never cached in the second. That miss
       must send recover to every agent, give one class 2 record and retire
       the way, and in the second round the lost line must still be recovered
       once by its next writer. A hit in the set is then served without
       recover.
   * - ``latency_no_spec_read``
     - ``SPEC_READ_EN`` off. A fetch-shared and a fetch-owned of a line that
       no cache holds read memory after the lookup, and the read must still
       leave within 6 cycles of the request. A fetch-shared from an E owner
       and a fetch-owned over two sharers must send their first snoop within
       6 cycles.
   * - ``reset_mid_traffic_apb``
     - Two resets under random traffic and random register accesses (with
       memory read errors filling the log), one landing on the setup phase of
       a transfer and one on its access phase. The transfer is cut off,
       PREADY stays low for a transfer offered during reset, the first-cycle
       read of ``ID`` completes, every register is back at its reset value
       during the sweep, and the first agent access after link-up is served.
   * - ``reset_clears_sf_errors``
     - Under random traffic a way is retired by a tag double error, a line
       loses its directory field and an injection is armed that no write
       takes, and then the slice is reset. After link-up ``STATUS`` shows no
       retired way, ``INJECT_CTRL`` reads zero and the log is empty. Every way
       of the retired and the armed set then takes a new line with no snoop
       and no back-invalidation, the lost line misses without a recover, and
       drops that read both sets again log nothing.
   * - ``stray_answers_unused_hid``
     - At an idle slice agent 5 sends a snoop-ack, a forward-done, a done-ack
       and a stash-accept with each of three home ids past the last done-ack
       entry (``NUM_HOME_IDS``, the highest id of ``HID_W`` bits and one
       between). Each gives exactly one class 3 record with agent 5 and line
       zero, ``LEVEL`` 1, ``INT_STATUS`` bit 3 and the interrupt. The sender
       is served normally afterwards.
   * - ``stray_snoop_data_ended_slot``
     - A miss in a full set of dirty lines takes a slot, which recalls the
       victim, writes it to memory and ends. The victim's old owner then sends
       snoop-data in M and in O, both beats, naming that slot. Each gives
       exactly one class 3 record with line zero, and memory must see no write (the memory
       model fails any) while the victim's memory and its version in the
       model stay as they were. A later load of the victim gets its last
       version.
   * - ``stray_snoop_data_unused_slot``
     - The same packets at an idle slice, naming the last slot before any
       slot has run, with line zero. Each gives one class 3 record with line
       zero and no memory write.
   * - ``stray_snoop_data_free_hids``
     - At an idle slice agent 5 sends snoop-data M naming each done-ack entry
       and each unused home id. Each gives one class 3 record with line zero
       and set zero.
   * - ``stray_snoop_data_done_ack_entry``
     - A fill names a done-ack entry whose done-ack is held in the fabric,
       and another agent sends snoop-data M naming that entry. The record
       gives the entry's line and set.
   * - ``stray_answers_free_hids``
     - At an idle slice agent 5 sends a snoop-ack, a forward-done, a done-ack
       and a stash-accept naming each done-ack entry and each unused home
       id. Each gives exactly one class 3 record with line zero and set
       zero.
   * - ``stray_answers_every_done_ack_entry``
     - Every done-ack entry holds a line, because each fill's done-ack is
       held in the fabric. The last agent sends snoop-data M carrying a line
       of another set, and each kind of answer, naming every entry. Each
       gives exactly one class 3 record with the entry's line and set. After
       the done-acks are in, the same packets (the snoop-data now carrying
       the entry's former line) give line zero.
   * - ``stray_kill_data_slot``
     - Every way of a set holds a line in O by one agent and S by another,
       and a 17th line (9th in the small build) takes a slot, which recalls
       the victim's owner and kills its sharer. The kill target sends
       snoop-data M with other data. Its snoop-ack comes 200, 5, 2 or 1
       cycles after the packet's first beat, with it, or 1 or 3 cycles ahead
       of it. The owner's data comes 2 or 80 cycles ahead of the packet, or
       2 or 40 cycles after it, and always after a snoop-ack that precedes
       the packet. The packet gives exactly one class 3 record with the
       victim's line, the fetch that waits behind the slot completes only
       after the slot's last answer, memory sees exactly one write of the
       victim with the owner's data, and the fetch gets that data.
   * - ``stray_kill_all_data_slot``
     - The same in count mode (large build), with a kill-all target sending
       the packet, at a snoop-ack 5 or 200 cycles after it, with it, or 1
       cycle ahead of it, and with the owner's data 2 cycles after it.
   * - ``stray_kill_data_slot_unheld``
     - As in ``stray_kill_data_slot`` with every fabric delay one cycle and
       only the kill target's snoop-ack held, so the slot's recall and kill
       go out at once and the owner answers at its own pace. The packet
       follows as soon as the snoop-ack is in the fabric, and the snoop-ack
       comes 5 cycles after it or with it.
   * - ``stray_recall_data_slot``
     - As in ``stray_kill_data_slot``, but the owner evicts the victim while
       the slot's recall waits in the fabric and then answers it with
       snoop-ack I. It also sends snoop-data M with an older version of the
       line, 1, 4 or 5 cycles before the snoop-ack or with it, and the
       sharer's snoop-ack comes 300 cycles later. The owner owes no data
       once its flush is absorbed, so the packet gives one class 3 record,
       with the victim's line, and is never written. Memory sees one write,
       of the flushed data, and the fetch that waited behind the slot gets
       it. With ``+SHARER_FIRST=1`` the sharer answers first, so the owner's
       snoop-ack 1 cycle after the packet ends the slot before the packet
       reaches it.
   * - ``stray_recall_data_tracker``
     - An atomic recalls an O owner and kills the sharer. The owner evicts
       while the recall waits in the fabric, so the tracker takes the
       flushed line, and answers with snoop-ack I. It also sends snoop-data
       M with an older version of the line, 5, 4, 3 or 2 cycles before the
       snoop-ack or with it. One class 3 record is logged, the atomic-old
       value must come from the flushed line, and memory must end with the
       model's version.
   * - ``stray_forward_done_targets``
     - A forward-done, ahead of the sender's own snoop-ack, from a kill
       target of a fetch-owned with and without an owner, an upgrade, an
       atomic and a partial I/O write, and in the large build from kill-all
       targets in count mode. Each gives one class 3 record with the home
       id's line, the transaction waits for the sender's snoop-ack, and the
       requester's data and memory are as for a clean run. ``+ROUND`` runs
       one round.
   * - ``stray_data_tracker_targets``, ``stray_data_count_targets``,
       ``stray_data_slot_targets``, ``stray_data_slot_kill_all``,
       ``stray_data_stash_target``, ``stray_data_reused_hid``
     - Snoop-data M from an agent that owes the home id no data, before,
       with and after its own answer: kill targets of a fetch-owned, an
       upgrade, an atomic and a partial I/O write, kill-all targets in count
       mode, a slot's recall and recover targets answering twice, a stash
       target, and data naming a tracker or slot that a later transaction
       holds. Each packet gives one class 3 record with the home id's line,
       the requester's data and memory are unchanged, and the transaction
       still waits for the answers it is owed. ``+ROUND`` runs one round.
   * - ``stray_answers_done_ack_entry``, ``stray_answers_waiting_tracker``
     - Snoop-acks, forward-dones, stash-accepts, done-acks and snoop-data from
       an agent other than the requester, naming a done-ack entry or a
       tracker that waits for its requester's done-ack while another
       request for the line waits. Each gives one class 3 record with the
       line the home id holds, and the line is not handed on before the
       requester's own done-ack.
   * - ``stray_answer_tracker_reused``
     - At an idle slice agent 1 fetches a line from memory, and the last
       agent sends a snoop-ack naming its tracker, then snoop-acks naming
       seven unused home ids in the next seven cycles. In rounds 1 to 4 the
       stray snoop-ack comes 1 to 4 cycles before the fill leaves and agent
       2's fetch of another line follows the fill. In rounds 5 to 10 it
       reaches the tracker in its last busy cycle and agent 2's fetch goes 0
       to 5 cycles after the fill. The log must hold eight records, seven
       with line zero and the tracker's with the first line. At least one
       round must see the tracker taken again before its record is in the
       log, which the test reads from the tracker array.
   * - ``stray_tracker_second_answer``
     - Every fabric delay is one cycle and memory answers after 20 cycles.
       Agent 1 owns a line in M, agent 3 sends fetch-shared, and the forward
       to agent 1 is held in the fabric. Agents 5 and 6, which hold no copy,
       answer the forward's tracker with snoop-ack I or forward-done I, the
       first 3 cycles after the forward left the slice and the second 1, 2
       or 3 cycles after the first. The log must count two class 3 events,
       kept in arrival order with each sender and the line or counted in
       ``OVERFLOW``, and the fetch must complete on agent 1's forward with
       its data.
   * - ``stray_tracker_answer_burst``
     - The same held forward (or, with ``+KILL=1``, the kills of a
       fetch-owned over two sharers), and ``+ANSWERS`` agents without a copy
       answer its tracker in consecutive cycles, snoop-ack I and
       forward-done I by turns, in an order drawn from the seed. The large
       build sends 3, 5, 8 and 12 answers (8 with kills), the small build 3
       and 6 (5 with kills, every agent it has to spare).
       Round 0 leaves the log alone and in round 1 software pops it while
       the answers arrive. Kept records and ``OVERFLOW`` must add up to the
       answers, the kept ones in arrival order with each sender and the
       line, and ``INT_STATUS.LOG_OVERFLOW`` must be set only with a count.
   * - ``stray_tracker_same_cycle``
     - The same held forward, with a snoop-ack I from agent 5 at a fixed
       cycle and, from agents that hold no copy, snoop-data M from agent 6
       and a drop or a flush of the line from agent 7. Because the
       specification does not give the cycle in which the slice takes each,
       the rounds sweep the data's first beat from 0 to 6 cycles ahead of
       the snoop-ack, or the eviction from 2 cycles behind to 8 ahead (with
       the data 4 cycles ahead when both are sent). Each cause must give one
       class 3 event with its sender and the line, in any order, the
       eviction must be acknowledged, and the fetch must complete as without
       them.
   * - ``stray_slot_answers_over_data``
     - Every fabric delay one cycle and memory 20 cycles. Stray snoop-data
       naming a busy slot, and ``ACKS`` stray snoop-acks naming it in
       consecutive cycles, the first ``ACK_OFFSET`` cycles after the
       packet's first beat (from 3 cycles before it to 6 after it). In the
       first form every way of a set is held in O by agent 0 or 1 and in S
       by agent 2 or 3, and a miss takes a slot, which recalls the victim's
       owner and kills its sharer. The slot waits for the owner's held
       recall, or with ``+HOLD_KILL=1`` for the sharer's held snoop-ack. The
       packet (M, other data) comes from an agent that owes the slot
       nothing, or with ``+KILL_TARGET=1`` from the sharer before its held
       snoop-ack, and the acks from agents without a copy. In the second
       form (``+RECOVER=1``) the slot recovers a shared-by-all victim while
       the anchor's recover is held, and ``DATA_PACKETS`` agents without a
       copy send snoop-data S back to back, each ``OWN_LAG`` cycles ahead of
       its own snoop-ack I (behind it when negative), with the acks from
       agents that have answered. Each stray packet must give one class 3
       record with its sender and the victim's line, and ``OVERFLOW`` must
       stay zero. The slot ends on the held answer, memory sees one write of
       the victim with the owner's data, and the fetch that waited behind
       the slot gets that data.
   * - ``stray_slot_burst``
     - Two misses in a full set of M lines take two slots, whose recalls
       wait in the fabric. Agents without a copy send ``K`` snoop-acks
       naming one slot and ``K`` snoop-data packets naming the other (with
       ``+SAME_SLOT=1`` the same one) over 2\ ``K`` consecutive cycles, a
       packet every other cycle on the data link and an ack with each
       packet's first or second beat (``ACK_PHASE``). With ``+RECOVER=1`` a
       single slot recovers a shared-by-all victim, each packet is
       snoop-data S from an agent without a copy whose own snoop-ack comes
       in the other cycle of the packet, and the acks come from agents that
       have answered. ``K`` is 3 to 6. The records kept, those popped during
       the burst (``+POPS=1``) included, plus ``OVERFLOW`` must be
       2\ ``K``, and every record must name its packet's sender and its
       slot's line. Without pops the log must hold the lesser of 2\ ``K``
       and 8, and ``INT_STATUS`` must show class 3 and, when a record was
       lost, the overflow. The slots then end, and memory and the model
       hold the owners' data.
   * - ``stray_slot_free_burst``
     - The same bursts naming the four slots in turn while every slot is
       free, one of them after it has recalled a dirty victim and ended.
       The snoop-data carries lines that no cache holds. Every record must
       give line zero and set zero, and memory must see no write.
   * - ``stray_storm``
     - Random traffic from every agent but the top four (two in the small
       build), which send no requests and hold no line. The other agents
       work in groups of at most four on lines of their own, and every
       group's lines lie in the same two sets, so the sets overflow their
       ways and slots stay busy. No group is large enough for count mode,
       and nothing is injected, so no snoop ever reaches a top agent, which
       the test checks. The top agents send snoop-acks, forward-dones and
       snoop-data naming busy and free trackers and slots, done-ack entries
       and unused home ids, at random gaps and in bursts of up to eight
       packets that leave in one cycle and reach the slice on consecutive
       cycles and on both inbound links at once, mostly naming one home id.
       Each is one class 3 event. The APB model pops the log in phases of
       a fast and a slow pace (``+POP_GAP``). Every few thousand cycles the
       strays pause until every packet has reached the slice, and then the
       records popped, the records in the log and ``OVERFLOW`` must add up
       to exactly the packets sent, ``INT_STATUS`` must show class 3 and the
       overflow as they happened, and ``OVERFLOW`` is mostly cleared and
       read again. Every record is class 3 from a top agent, and each record
       with a nonzero line must be matched to its own packet, whose home id
       held that line at some time from 2 cycles before the packet reached
       the slice to 16 cycles after, or to 8 cycles after the link credit of
       its last flit came back if that is later (a packet can wait in the
       slice's link buffer). For a done-ack entry the window reaches 64
       cycles further, because the slice names an entry as the completion
       leaves the engine, which can be well before it shows on a busy
       outbound link. Records with line zero must each have an earlier
       packet of their agent left over. No memory write may carry the
       strays' data, and the model checks every load. ``+AIMS=n`` keeps the
       kinds of home id whose bits are set in n, from bit 0 (busy trackers)
       to bit 5 (unused ids).

Atomics and the I/O bridge
~~~~~~~~~~~~~~~~~~~~~~~~~~

Line contents in the model
^^^^^^^^^^^^^^^^^^^^^^^^^^

A store writes a whole line in the store pattern (word 0 the version, word 1
the line address, the rest hashed from both), so a version number is enough to
know a line's bytes. Atomics and I/O writes change only some bytes, so the
model also keeps the content of every version that left the pattern, and it
names data it sees (a fill, a forward, an atomic-old line, an I/O read, a
memory write) by comparing the whole content. The current version is tried
first, so a content that two versions share is never mistaken for an old one.
A change that leaves the content as it was (a compare-swap that does not
match, for example) keeps the version.

An atomic is pending in the model from its request until its atomic-old
line reaches the requester. At that point no agent may hold the line, the old
line must be the current version, and the model applies the operation to its
own copy. The next transaction on the line cannot start before the done-ack,
so no agent can see the line in between. Memory often sees the result first,
because the slice writes the line before it sends atomic-old and the fabric
delays the packet. A memory write that matches a pending atomic applied to the
current content is therefore held, and memory takes that version when the
atomic-old line applies it.

An I/O write lands unseen, somewhere between its last W beat and its B
response. The model keeps it pending and applies it when data shows it
(current content merged with up to three pending writes), when its
transaction is matched for certain (see the reference model above), or at the
latest when B arrives. An I/O read must return the bytes of some version the line
held between its AR handshake and its last R beat.

The home plan treats an atomic like a recall of every copy: recall to the
owner, kill to every sharer, the requester included, and kill-all to every
agent but the owner in count mode. Atomic-old must carry state I and come after
every listed holder has answered.

Atomic tests
^^^^^^^^^^^^

Agents send atomics from any state with the arguments in the request flit and
check every atomic-old line through the model. Adds are summed per line and
operand offset over all agents. Stores to a counter line keep bytes 32 to 63,
where the counters live, so that totals can be compared at the end.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``atomic_counter``
     - Every agent adds to two 8-byte and four 4-byte counters on four lines,
       with operands of any size (wrapping) and up to 1000, while it also
       loads, stores and evicts the same lines under a fabric delay of 1 to
       16. Every counter in memory must equal the sum of the adds.
   * - ``atomic_owned_elsewhere``
     - An atomic to a line held M, O (with a sharer) or E by another agent.
       The owner is recalled once, the sharer killed, the old value is the
       owner's, and nobody holds the line afterwards.
   * - ``atomic_by_holder``
     - The requester holds the line in S, E, M or O. It is itself killed or
       recalled, and the old value is its own copy's.
   * - ``atomic_cas``
     - Compare-swap that matches and that does not, swap, and an add that
       wraps, at 4 and 8 bytes and at offsets that cover words 0 and 1.
   * - ``atomic_count_mode``
     - Large build. With six sharers in count mode every agent gets exactly
       one kill-all, the requester included, whether it is a sharer or not.
       With an O owner the owner is recalled and every other agent gets
       kill-all.
   * - ``atomic_on_lost_directory``
     - An atomic to a line whose directory field was lost, shared by two
       agents and then owned in O with a sharer. Every agent gets one recover,
       the old value is the line's last version, and nobody holds the line
       afterwards.

I/O master and tests
^^^^^^^^^^^^^^^^^^^^

The I/O master keeps a queue per AXI channel and issues a write's W beats
after its AW handshake. It draws B and R ready at random or holds them off.
Every response is checked in order per ID: OKAY or SLVERR by the support rule,
RLAST on the last beat, zero data from a refused read. In the first cycle after
a reset it offers a read on a probe line (and a write as well in
``io_reset_mid_traffic``) and holds them until the slice takes them, and it
reports any transfer taken before link-up. The
testbench allows a memory write with partial strobes only when it writes
exactly the bytes of an I/O write to that line.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``io_ordering``
     - One ID writes four data lines and then a flag, 40 rounds, without
       waiting for B, in full-line, 8-byte and 2-byte beat shapes. Two agents
       poll the flag and read the data lines. A data line must never hold a
       smaller round than the flag that was read before it, and the flag never
       goes back.
   * - ``io_read_owned``
     - Whole-line, narrow and one-byte reads of lines held M, O, E and S. The
       owner gets one copy snoop per read and keeps its state, and a line
       with no owner is read without a snoop.
   * - ``io_partial_write``
     - Partial, narrow (1 to 8 bytes, aligned and not) and multi-beat INCR
       writes to lines held by nobody, by sharers, or by an E, M or O owner.
       A partial write recalls the owner, a full one kills it, sharers are
       killed, and nobody holds the line afterwards.
   * - ``io_unsupported``
     - Reads and writes across the line end, with 64- or 128-byte beats, and
       multi-beat FIXED and WRAP bursts, on lines that caches hold. All get
       SLVERR, no snoop goes out, memory and cache states do not change, and a
       single-beat FIXED or WRAP access is served.
   * - ``io_backpressure``
     - 24 accesses with B and R held for 600 cycles, then released in bursts
       with ready at 20 %, then random I/O and agent traffic with both
       channels held at random.
   * - ``io_random_mix``
     - Random I/O reads and writes (8 % refused, six IDs) mixed into random
       agent traffic with atomics on a pool of 8 lines. The I/O accesses that
       end must number at least the transactions served on the least busy
       pool line divided by ``NUM_AGENTS`` + 1.
   * - ``io_hammer_one_line``
     - Every agent and the I/O port on one line. The I/O port counts as one
       more requester, so each request may find at most ``NUM_AGENTS`` others
       served ahead of it, and the port's accesses must number at least the
       transactions served on the line divided by ``NUM_AGENTS`` + 1. For an
       I/O access the count runs from its last handshake to its first
       response beat, as derived below.
   * - ``io_hammer_long_bursts``
     - The same load, with the I/O port writing and reading the whole line in
       64 one-byte beats by turns and agents that do not evict. The count
       between the handshakes must stay within ``NUM_AGENTS``, and the test
       also reports the count from the post to the last beat.
   * - ``io_reset_mid_traffic``
     - Three resets with I/O accesses open. The probe transfers are not taken
       before link-up and complete after it, and the first I/O and agent
       accesses after link-up are served.
   * - ``io_count_mode``
     - Large build. An I/O read of a count-mode line with six sharers and no
       owner sends no snoop, and a write then sends one kill-all to every
       agent. With an O owner and five sharers a read sends one copy to the
       owner, and a partial write recalls the owner and sends kill-all to
       every other agent.
   * - ``io_on_lost_directory``
     - An I/O read of a line whose directory field was lost (two sharers),
       and a partial write of another (an O owner and a sharer). Each sends
       recover to every agent, leaves the line uncached, and memory ends with
       the merged line.
   * - ``io_read_drop_at_decision``
     - A whole-line I/O read waits behind a read whose done-ack is held. Two
       agents share the line, and one of them drops 0 to 23 cycles after the
       done-ack is let go, so over the 24 rounds the drop meets the line
       before, during and after the I/O read's decision. The read is answered
       OKAY, the quiet-point check must find the dropped agent unlisted, and a
       following write must not snoop it.
   * - ``io_reads_held_on_r``
     - Three reads of one line wait with R held behind a read of another line
       with the same ID, so none of their responses shows. In the first round
       the oldest read is served from memory before an agent stores to the
       line, and the two later reads must send one copy each. In the second
       the line is held in M throughout and all three send copy, and the third
       round spreads the reads over two IDs. No response may leave while R is
       held, every read gets OKAY, and the owner stays in M.

Every test ends with every cache evicting everything, after which memory must
hold the model's current content of each line.

The bound for an I/O access follows from the specification's rules. The
bridge starts a read once it has its address and a write once it has its last
beat, and the transaction joins the line's order when it passes the hazard
unit. Requests on a line are served first in first out in that order, an agent
has at most one transaction per line in flight (agent rule 1), and the bridge
holds one transaction per line. When the access joins, the line's active
transaction and its waiters therefore hold at most one request of each agent.
An active transaction whose completion has already gone out is not counted
again, and one whose completion is still to come leaves its agent with no other
request. Either way at most ``NUM_AGENTS`` completions fall between the join
and the access's own service (8 in the small build, 32 in the large), and a
transaction behind the access cannot complete before the access releases the
line.

The testbench cannot see the join or the release, so it counts the
completions on the line from the access's last handshake (AR, or the last W
beat) to its first response beat (the first R beat, or B). Both ends are close
to the slice's own. A transaction completed just after the handshake is
counted, and its agent could queue again ahead of the access. That takes at
least four cycles from the completion (two fabric crossings of at least one
cycle each and two ingress cycles), and with a free tracker, as in these tests,
the bridge offers the access to the request lane two cycles after a write's
last beat and three after a read's address, and there it goes ahead of any
request from the link. At the other end the first response beat leaves a few
cycles after the release, while the next transaction on the line needs a
lookup, its snoops or its fill and a fabric crossing before its completion is
seen.

The test first counted from the cycle the access was posted to the master to
its last beat. That adds a write's W beats at the front and a read's R beats at
the end, up to 64 cycles each. Transactions served while a write's beats come
in are counted, and their agents queue again ahead of the write. Transactions
served while a read's beats go out are behind the read. Either way the count
can pass ``NUM_AGENTS`` with the slice in order. ``io_hammer_long_bursts``
uses 64-beat writes and reads so that both happen often, checks the count
between the handshakes and reports the old count as well.

Stashing
~~~~~~~~

The I/O master sends a stash hint on ``s_axi_awuser_i`` with every write that
asks for one (``post_write`` with ``stash`` and ``target``, or
``post_stash_write``). Random writes of ``post_random`` carry a hint for
``stash_pct`` percent of writes, aimed at the agents in ``stash_targets`` or,
for ``stash_bad_pct`` percent of hints in the small build, at a target of 8 or
more. Both shares are zero by default, so older tests draw exactly as before.
The master follows ``CTRL.STASH_EN`` from the APB writes to ``CTRL``, counts
the hints that the bridge takes and those it ignores, and fails a run when a
stashed partial write whose stash went ahead reaches memory with partial
strobes.

The agents keep agent rule 10. An agent declines a stash snoop while it has
any transaction on the line (a request not yet completed, whether in flight,
parked, waiting or refused and waiting for its grant, or a done-ack not yet
sent). With an eviction pending it holds the snoop until the drop-ack and then
answers it as a fresh one. From its accept until it has sent the fill's
done-ack, it sends no request or eviction for the line. The knob
``pct_stash_decline`` adds declines at will: 0 accepts whenever the rule
allows, and 100 always declines. An agent flags a stash snoop for a line it
holds, a stash fill that is not in E with txn 0, a fill it did not ask for or
accept, and an accepted stash with no fill within its 20,000-cycle timeout.
It counts its accepts, declines and stash fills.

Every stash test compares the moves of ``CNT_STASH_ACCEPTED``,
``CNT_STASH_DECLINED`` and ``CNT_STASH_DROPPED`` with the model's counts, and
with the test's own numbers where it gives them. The tests run on both builds
except ``stash_count_mode`` (large) and ``stash_target_out_of_range``
(small). The last column gives the row of the stash review in
``doc/design_review.rst`` that a test covers. ``stash_latency_idle`` and
``throughput_stash_mix`` print their figures in the run log, and no figures
are given here.

.. list-table:: Stash tests
   :header-rows: 1
   :widths: 26 62 12

   * - Test
     - What it drives and checks
     - Row
   * - ``stash_accept``
     - Six whole-line stashed writes to idle uncached lines, each into
       another agent. The stash snoop must be the write's only snoop, and
       the target accepts, gets both fill beats back to back, sends done-ack
       and holds E with an entry in the snoop filter. Its load and store then
       send no request, and another agent's load finds it as owner.
     - none
   * - ``stash_decline``
     - The same writes, two of them partial, with every agent declining.
       Nothing is cached, the line has no entry, a partial write reaches
       memory with every strobe, and the lines are then fetched in E as
       usual.
     - none
   * - ``stash_target_in_flight``
     - The target's fetch is held in the fabric when the stash snoop
       arrives, so it declines and is filled afterwards. In a second round
       the target's fill is held, so a partial stashed write waits behind
       it, recalls the target and stashes into it after its answer.
     - none
   * - ``stash_target_parked``
     - Trackers are full and the target's fetch is parked behind three
       others. The target declines, nothing is refused, and the fetch ends
       in E.
     - none
   * - ``stash_target_waiting``
     - The stash snoop is held while the target's load (whole-line write) or
       store (partial write) waits in the line's wait list. The request is
       not served during the stash phase, the target declines, and it then
       gets exactly one completion.
     - none
   * - ``stash_target_refused``
     - The park is full, the target's fetch is refused and its resend grant
       is held. The target declines, resends only after its answer and
       exactly once, and ends in E.
     - 51
   * - ``stash_evict_crossing_kill``
     - The target's kill or recall is held and the target drops or flushes
       the line, and in the last round its drop-ack is held as well. No
       stash snoop may leave on the absorbed eviction alone or queue behind
       the held snoop. It follows the target's own answer and is accepted.
     - 47
   * - ``stash_count_mode``
     - Large build. The agents share the line and the slice has four snoop
       credits, so the kill-all is still going out when the target answers. Rounds with the target's
       kill-all held while it evicts, with a target that is no sharer, and
       with a decline. Each agent gets one kill-all, the stash snoop waits
       for the target's answer, and after an accept the next writer snoops
       the target alone. Prints the gap from the last kill-all to the stash
       snoop.
     - 47
   * - ``stash_bresp_before_accept``
     - Every other write-back entry holds a flush with a slow response, and
       the stash snoop is held, so BRESP leaves first. A late flush must not
       get an entry until the stash fill's second beat (or the decline in
       the second round), and the fill must carry the stashed line. Prints
       the cycles of BRESP, the answer and the late flush.
     - 48
   * - ``stash_listed_sharer``
     - The target is a sharer, an E owner, an O owner, or a sharer beside an
       O owner (partial write), with random fabric delays, and declines in a
       fifth round. The target gets one kill, the other holder one kill or
       recall, and the stash snoop follows the target's answer.
     - none
   * - ``stash_owner_partial``
     - Partial stashed writes with the target as M, O or E owner, and with
       another agent as M owner. The owner is recalled once, the stash snoop
       follows the target's recall or goes out with the other owner's, and
       memory gets the merged line with every strobe.
     - none
   * - ``stash_partial_no_owner``
     - Partial stashed writes to uncached and shared lines, and with
       speculative reads off (once declined). Exactly one memory read of the
       line supplies the rest, and memory gets every strobe.
     - none
   * - ``stash_no_way``
     - Whole and partial stashed writes that miss in a full set, and one
       whose only invalid way is held by a fetch. They are dropped and
       counted, take no victim, leave no entry, and a partial one writes
       only its own strobes. A hit in the full set keeps its way and is
       accepted.
     - none
   * - ``stash_target_out_of_range``
     - Small build. Targets 8, 9, 31 and 12 (partial). Each write ends OKAY
       with one class 6 record of its line and no stash snoop. Refused
       writes with a hint log only their own record, and a hint with the
       enable clear logs nothing.
     - none
   * - ``stash_enable_cleared``
     - ``CTRL.STASH_EN`` cleared or set after the AW handshake while the
       line is busy, and clear or set at it. Only the enable at AW counts,
       and a stash that was taken runs to its end.
     - 52
   * - ``stash_snoop_credits``
     - One snoop credit. Stashes to a target among four sharers and beside
       five, a stash snoop waiting while credits are withheld, then random
       traffic with 30 % declines. No stash snoop leaves without a credit,
       credits held plus snoop flits in the fabric never pass one, and more
       than 20 stash snoops must be answered.
     - none
   * - ``stash_reset_mid``
     - Three resets under random stash traffic, with a directed stash held
       at its snoop, its fill or its done-ack. A stashed write offered in
       the first cycle after reset is served after link-up and accepted,
       ``CTRL`` reads its reset value and the counters read 1, 0 and 0.
     - none
   * - ``stash_io_ordering``
     - ``io_ordering`` with every write stashed into one poller, which
       declines a quarter of them, and a second poller that is never named.
       The flag order must hold, with some accepts and some declines.
     - none
   * - ``stash_random_mix``
     - Random agent traffic with atomics, and random I/O reads and writes
       with stash hints to any agent, on pools of 8, 4 (long delay) and 16
       lines. A run with fewer than 10 accepts (1 in the long-delay run) or
       10 declines is topped up at the quiet slice with stashed writes whose
       target must accept or must decline. Prints the I/O and stash counts.
     - none
   * - ``stash_latency_idle``
     - Whole-line and partial stashed writes to idle lines at an idle slice,
       and whole-line writes to a line with an E owner, with memory at a
       fixed 20 cycles. The first snoop must leave within 6 cycles of the
       bridge's offer, and on an uncached line it must be the stash snoop.
       Prints the stash snoop's cycle, and the cycles from AW to the first
       fill beat at the target and to BRESP.
     - 49, 50
   * - ``throughput_stash_mix``
     - The throughput traffic with whole-line stashed writes to random lines
       and targets, about one every 40 cycles. No target. Prints the stashes
       in the window, the outbound data link's idle cycles while a stash
       fill or an agent's fill was owed, and how often stash fills were
       refused the write-back array's read port.
     - 53
   * - ``stash_on_lost_directory``
     - A stashed write to a shared-by-all line (accepted, then declined), and
       misses in a set with a freshly retired way, with room (accepted) and
       full (dropped). Recover goes to every agent, and the stash snoop
       follows the target's recover answer.
     - none

The tracker check holds every stashed write to the tracker bound with the
stash terms (see Tracker under Formal properties) in each of these tests.

Results
-------

CI runs every run of ``make test`` once, with the coverage counters
(``make coverage``, both builds). The table gives the figures of that run
that the targets, the I/O progress floors and the tracker check ask for, on
the revision named in its caption. A tracker check row sums every top-level
run of its build, and the closest segment is the one with the largest share
of its bound.

.. list-table:: Top-level results (``make coverage``, revision 73be461)
   :header-rows: 1
   :widths: 34 66

   * - Run
     - Result
   * - Every run of ``make test``
     - 260 of 260 pass, none listed as a known failure
   * - ``throughput_uniform`` (large, ``drop_backlog_a``)
     - 0.501 requests a cycle against 0.5, 0 retries, trackers in use 62.5
       on average (64 peak of 64), done-ack entries 5.5 (7 peak of 16),
       write-back entries 14.6 (29 peak of 32), AXI read data idle in 0
       cycles while data was due and the outbound data link in 1 while
       fills waited
   * - ``io_hammer_one_line`` (large)
     - 4 I/O accesses among 112 transactions served on the line (floor 4),
       at most 32 served ahead of one
   * - ``io_random_mix`` (large)
     - 18 I/O writes and 18 I/O reads (floor 1, with 62 transactions on the
       least busy line), 2 refused
   * - ``atomic_counter`` (large)
     - 164 atomics on 4 lines, exact totals
   * - ``io_hammer_one_line`` (small)
     - 19 I/O accesses among 169 transactions served on the line (floor
       19), at most 8 served ahead of one
   * - ``io_random_mix`` (small)
     - 47 I/O writes and 54 I/O reads (floor 7, with 65 transactions on the
       least busy line), 9 refused
   * - ``atomic_counter`` (small)
     - 159 atomics on 4 lines, exact totals
   * - Tracker check segments (large, 106 runs)
     - 68,317 segments, 0 over their bounds, closest 165 of 171 cycles
       (``victim_under_load``, ``two_sets_a``)
   * - Tracker check segments (small, 105 runs)
     - 45,246 segments, 0 over their bounds, closest 52 of 57 cycles
       (``victim_under_load``, ``two_sets_a``)
   * - Longest top-level run (large)
     - ``stale_fill_window``, 308 s of the runner's 900 s under the
       coverage counters
   * - Longest top-level run (small)
     - ``stale_fill_window``, 121 s of the runner's 900 s under the
       coverage counters

Soak runs
---------

``make soak`` runs outside CI. It takes every top-level test whose stimulus is
random, on both builds, from that test's first run in ``dv/tests.txt`` (same
plusargs), and runs it on eight more stimulus seeds and eight more
initial-state seeds, so each test and build gets 16 more runs. The tests are
``SOAK_TESTS`` in the Makefile: ``random_mix``, ``hammer_one_line``,
``hammer_fetch_owned``, ``credit_exhaustion_snoop``, ``retry_resend``,
``resend_before_retry``, ``reset_mid_traffic``, ``throughput_uniform`` (large
build only, as in the test list), ``victim_under_load``,
``fills_stalled_on_credits``, ``atomic_counter``, ``io_random_mix``,
``io_hammer_one_line``, ``io_backpressure``, ``io_reset_mid_traffic``,
``sf_error_recovery``, ``axi_error_responses``, ``protocol_errors`` and
``reset_mid_traffic_apb``. Each of them runs random agent or I/O traffic for
most of its length.

A stimulus seed changes ``+SEED`` and is named after the listed seed, for
example ``pool_4_short_delay_stimulus_3`` with seed 3003 for the run whose seed
is 3. An initial-state seed keeps the listed ``+SEED`` and changes only the
simulator's random initial values, which the runner passes as
``+INIT_SEED=n`` (``pool_4_short_delay_initial_3`` uses 3503). The runner goes
round by round, so a soak that is stopped early has run every test about
equally often. The known-failure list names only the listed runs, so every
failed soak run fails the target. On revision 73be461 all 608 soak runs
passed in 418 s on six jobs, and ``throughput_uniform`` reached 0.500
requests a cycle on every one of its 16 seeds.

Traced soak failures
~~~~~~~~~~~~~~~~~~~~

Five soak failures were traced to their causes. Each now has a directed test
or a listed run, in ``dv/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 24 46 16 14

   * - Run
     - Cause
     - Fixed in
     - Directed test
   * - ``axi_error_responses`` (large, ``random_errors_a_stimulus_1``)
     - A fetch-shared listed a fifth sharer at its decision, and a drop that
       reached the slice before the fill was absorbed after the entry was
       written, so the slice stored count mode with a count of four. That is
       the specification's rule. The model expected four pointers, because it
       put an entry in count mode only when more than four sharers were left
       after the completion. A drop absorbed after the decision but before
       the tracker's first write made the RTL store four pointers, which
       breaks the same rule.
     - reference model and RTL
     - ``count_mode_drop_after_decision``
   * - ``io_reset_mid_traffic`` (small, ``three_resets_a_stimulus_8``)
     - A drop met an I/O read in the cycle of its decision. The tracker took
       the agent out of its live entry but did not mark the entry for writing,
       and an I/O read writes only what evictions changed, so the stored entry
       kept the agent and the next fetch-owned killed it.
     - RTL
     - ``io_read_drop_at_decision``
   * - ``io_hammer_one_line`` (small, earlier trees)
     - The test counted from the cycle the access was posted to the master to
       its last beat. A write joins the line's order only after its last W
       beat, and a read's R beats leave after the line is released, so the
       count also held transactions served while the beats moved. The count
       now runs from the last handshake to the first response beat.
     - testbench
     - ``io_hammer_long_bursts``
   * - ``io_backpressure`` (small, ``held_a_stimulus_3``)
     - Three reads of one line were accepted while R was held. The oldest
       found no owner and was served from memory, and the two later ones sent
       copy to owners that came after it. The model gave the first copy to the
       oldest open read and kept it there, so the last read showed its
       response with no copy of its own.
     - reference model
     - ``io_reads_held_on_r``
   * - ``throughput_uniform`` (large, ``uniform_a_stimulus_6``)
     - The rate fell to 0.498 requests a cycle. From about cycle 7,200 the
       request link ran out of credits in 835 cycles while a flit was due,
       because lane E took no drop in the cycle of a flush's second beat, and
       a drop at the head of the slice's request buffer holds back every
       request behind it. The buffer then passed 0.855 flits a cycle against a
       demand of 0.875, the backlog in the fabric grew to 63 flits and the
       park ran dry.
     - RTL
     - the same seed as ``drop_backlog_a``

Each directed test was run on the tree before its fix with
``dv/bin/run_tests`` and failed there. ``count_mode_drop_after_decision``
failed in the large build in its first round (four kills and no kill-all),
``io_read_drop_at_decision`` in both builds at a drop 7 cycles after the
release (the write snooped the dropped agent), and ``io_reads_held_on_r`` in
the small build in its first round, with the error of the soak run. Since
requests park, the first two soak seeds no longer meet their cases and pass
with and without the fixes. The large build's ``random_mix`` run on
``pool_4_short_delay`` meets the count-mode boundary instead, and it failed
before the model's fix. In 64 further small-build runs of
``io_hammer_one_line`` (32 seeds, with and without the coverage counters),
the old count from the post to the last beat reached 9 in five runs, while
the count between the handshakes never passed 8.

Unit testbenches
----------------

The units that carry most of the new logic have their own testbenches, each
with a model written from the specification. They run in ``make test`` on
both builds.

Three counterexamples of the pipeline model (Protocol models,
"Counterexamples") are directed phases of unit testbenches, and each runs in
every seed. In ``race_completion_vs_lookup`` the snoop filter testbench offers
a tracker's completion write and a lookup of another line of its set at
offsets of up to three cycles, and needs at least one write taken in the
cycle of the lookup's read, after which the lookup must not take the written
way. In ``race_claim_fail_release`` it parks a tracker whose victim was
refused in a set whose other ways are held, and the release of the victim
line's tracker, with no write and no other traffic, must wake it. In
``race_claim_vs_request`` the hazard testbench sends a claim and a request
for one idle line in the same cycle and at offsets around it, and exactly one
of the two must wait.

Two more phases of the snoop filter testbench check the room of the bank
queues (Microarchitecture, "Queue room"), each on a reset pipeline. Every way
of one set is held for good, the lookups of further lines of the set park,
and a slot end in every cycle makes them look up again without a break. In
``victim_read_under_relookups`` a slot's victim read in that set is then
offered and must enter its bank queue within 64 cycles, once with every
lookup again on its own port and once with most of them through the lane. In
``lane_ready_under_relookups`` the lane offers a lookup every other cycle, in
turn to another set of the same bank and to a set of another bank, and
``lane_ready_o`` must stay high for all of 1,000 cycles.

Unit testbench structure
~~~~~~~~~~~~~~~~~~~~~~~~

Verilator inlines a module task or function at every place where it is
called, so a testbench whose timed helpers are called from many test steps
grows with every call. We keep the unit testbenches small in two ways. The
per-cycle driver and checker of ``tb_sf`` runs in one process, and a test
sequence asks for a number of cycles by setting ``cycles_left`` and waits
until the driver has counted it down. The driver wakes, works and hands
control back in the same time steps as before, so stimulus and checks are
unchanged. Sequences and helpers called from many places are static methods
of a class declared inside the testbench module (``ErrorCases`` in ``tb_sf``
and ``EngineTests`` in ``tb_engine``), which Verilator compiles once. Note
that Verilator refuses a variable that a class method assigns blocking while
an ``always`` block assigns it non-blocking, so such stimulus is assigned
blocking everywhere.

The top-level tests follow the same rule. Each test file holds one class of
static methods. ``ErrorTests`` and ``CountTests`` extend ``TopTests``, and
``IoTests`` extends ``ErrorTests``, so a test calls the helpers of the files
before it without naming their class, and ``check`` is compiled once. Only
the selection of a test by name, the testbench's own state and the port
counters stay at module level. The APB driver keeps its request count in two
variables, one written by the posting task and one by the bus process,
because the simulator refuses a variable written both blocking and
non-blocking once the task is called from a class.

What remains of the engine testbench is almost all the tracker array, which
is generated once per tracker, and what remains of the top-level testbench is
almost all the slice itself. The runner also compiles every generated file
on its own (Verilator otherwise joins them into one translation unit per
compile job, which needed gigabytes per compiler and defeated the compiler
cache), and it limits parallel builds by memory as well as by cores.

Memory master unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_mem`` runs the memory master, the data buffer and the router against a
reference of memory versions. It also stands in for the I/O bridge: each of
the four transactions holds random bytes, and a transaction that is not in
use changes its bytes every cycle, so a copy that reads the wrong transaction
or reads at the wrong time writes wrong data. The expected atomic results come
from a model in the testbench written from the Atomics table of the interface
specification.

.. list-table:: Checks added for atomics, I/O and dropped reads
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - atomics
     - Add, swap and compare-swap on 4 and 8 bytes at words 0, 7, 8 and 15
       (0, 6, 8 and 14 for 8 bytes), with a compare that misses, one that
       matches, all ones at the offset (add wraps, an 8-byte compare-swap that
       matches only in the low half), and a carry from the low half into the
       high half. Each atomic also sends atomic-old, which must carry the line
       unchanged.
   * - operand reuse
     - Atomic arguments are allocated for every tracker, other allocations
       then hit every row, and the copies start later. Three rounds reuse the
       trackers with new arguments.
   * - error storm
     - Every read and write answered with an error, responses back to back,
       for 12,000 cycles. Every event comes out once, and a last read beat is
       held behind a waiting read event.
   * - I/O merge
     - 64 I/O writes, partial and full, with and without slot data. AXI W
       strobes and data must be ``mw.strobe | bridge strobe`` and the merged
       bytes.
   * - I/O read
     - I/O reads from the slot and cut through from memory reach ``io_rd_*``
       with data-link credits withheld, and no data flit is sent.
   * - drop
     - Adds reads with a short drop pulse, and requires that some speculative
       reads meet the drop flag while they are out.
   * - random, errors, reset
     - The random mix now includes atomics on memory data and on recalled
       data, I/O writes and I/O reads, with AXI error responses in the error
       phase (events of class 4 and 5 with the line, data delivered and
       written unchanged).

For stashes the testbench's reference holds a stashed copy's write-back
entry from its ``mw_done`` until both its B and the end of its stash are in.
An entry that
is allocated or reserved while held, a stash end or stash fill read of an
entry that holds no stash, a stash fill that reads its tracker's slot, and a
stash fill that starts with fewer than two data credits all fail the run.
``test_stash_release`` ends stashes by decline and by the fill's read, each
before and after B, the last with the rest of the buffer full.
``test_stash_port`` puts stash fills beside a backlog of AXI W, and both must
get turns at the read port. ``test_stash_router`` withholds data credits
while a stash fill waits, which must not ask for the port or hold up the
write-backs, and checks its done-ack name at send.
``test_stash_port_after_reset`` lets the first stash fill after reset ask for
the port in the cycle of the first AW, and the fill must win that turn.
A random phase adds stashed copies with 30 % declines, and the run fails
without a stash fill and a decline.

``test_second_packet`` sends a second packet to an entry that holds its data,
as snoop data from an agent that breaks the agent rules would. It does so
once while the entry's write waits for B, once while the entry waits for AW
behind a full AW queue, and once into a copy's entry in the cycles after the
copy takes it. The entry must go to AW once, W must carry the first data (the
copy's), and memory must end with it.

``test_cancel_after_data`` cancels a reservation whose data is in, as a slot
does when snoop data reached its entry just before the same agent's
snoop-ack was counted: once while the write waits for B and once while the
entry waits for AW behind a full AW queue. The entry must be offered to
neither lane E nor the side port until its B, two reservations made meanwhile
must get other entries, and memory must end with the data of all three.

Back-invalidation unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_bi`` drives ``sph_bi_engine`` with models of the hazard unit, the snoop
filter, the write-back buffer and the agents. It also checks each slot's
``slot_data_owed_o`` as the ingress would use it. The vector may name only
recall and recover targets, and every snoop-data answer that the agents send
must find its bit set. In a directed phase killed sharers (and, in the large
build, kill-all targets) send snoop-data M a few cycles before their
snoop-ack, once beside a recalled owner in O and once with no owner. A random
phase then does the same for 20 % of kill and kill-all snoops. The agent's
bit must be clear, so the ingress would drop the packet. The testbench still
passes the packet to the engine, which must log it once as a protocol error
with the slot's line and must not count it. The slot then ends on the
snoop-ack, writes back only the owner's data and cancels its entry when there
is no owner.

Engine unit testbench
~~~~~~~~~~~~~~~~~~~~~

``tb_engine`` drives the tracker array from its ports. Its stash cases
(``tb_engine_stash.svh``) check the decision, the snoops, the fill and the
counter pulses of a stashed write. An accepted stash to an uncached line
sends its stash snoop two cycles after the lookup result (cycle 6), reads no
memory for a whole line, and sends the fill in E with txn 0 from the
write-back entry that ``mw_done`` named, only after that ``mw_done``, named
by a done-ack entry. The entry is written with the target as owner after
``fill_done``. A decline sends one stash end for that entry and releases
the line after it, and a stash with no way is dropped and runs unstashed.
Further cases cover a stash snoop that waits for the target's own kill,
recall, kill-all or recover answer and not for its eviction, partial writes
merged from the speculative read, from a read of the tracker's own or from a
recalled owner, BRESP before the stash snoop has a credit, a full done-ack
table (the fill names its tracker), the target's eviction of its new copy
before the hand-off, two stash ends asked in one cycle (round robin), and
stash-accepts that no stash snoop asked for (to a free tracker, before the
target's kill answer, to an unstashed write), which must be logged as class 3
and not taken as answers.

``test_stray_done_acks`` sends done-acks from agents that owe none to a
done-ack entry, before and after its hand-off, and to a tracker that named
itself because the table was full. Each must be logged once as class 3 with
the sender and the line, and the line must stay busy until the owing agent's
own done-ack.

The testbench takes every record from each of the engine's five error
sources and checks that each is class 3 with way zero and the set of its line.
``test_error_causes_meet`` gives one tracker a stray snoop-ack, stray snoop
data and a drop from an unlisted agent in one cycle, then a stray
forward-done and more stray data in the next, while its forward is out. It
then gives a fetch-owned from the entry's owner a stray snoop-ack, stray
snoop data and such a drop in its deciding cycle, which is also a decision
error. Every cause must give its own record on its own source, the records of
one cycle together, with the tracker's line and the sender, the evicting
agent or the requester. ``test_error_tracker_taken_again`` sends stray
snoop-acks to a tracker in every cycle up to its last busy cycle and
allocates the tracker with another line in the next cycle. Each stray gives
one record with the first line.

Every tracker also carries its own bound assertion, ``frees_in_bound_a`` in
``sph_tracker``, which is not the tracker check's rule of that name. Its bound
is a parameter (50,000 cycles in the slice, 5,000 in this testbench), and it
counts only the cycles in which every wait of the tracker is on the slice
alone: the snoop filter's ports, the victim slot's claim and read, the release
and hand-off ports, and a finished plan on its way to the entry write. Any
other wait can end only when a partner sends a packet, a credit or a ready,
directly or behind other holders of the line or set, and clears the count. A
tracker that is stuck inside the slice, such as one whose victim read never
ends, still fails it. ``test_partner_holds`` holds back in turn the read port,
the read data, a kill's answer, the snoop credits, the completion port, a
done-ack, the memory write port and a write response, each for 5,500 cycles,
and every transaction must then end as usual.

Atomic ALU unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_alu`` drives the ALU with 20,000 random beats, one per cycle for the
first half and with gaps after that, and checks each output beat five
cycles later against its own model of the Atomics table. A quarter of the
beats put all ones at the offset with a small addend, so adds wrap and carry
across the 32-bit halves, and another quarter compare equal. Beats that do
not hold the operand, beats with ``apply`` low and the unused operation code
must come out unchanged, and the side bits must follow their beat.

I/O bridge unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/io`` drives the bridge from an AXI master model and answers it with a
stub of the home. The stub takes requests under random ready, returns read
lines from its own memory after random delays (beats of different transactions
interleaved), and for each write reads the line buffer twice, to merge it into
memory and again before it raises done, so a buffer that changes before done
is caught. The master mixes reads and writes from a small pool of lines and
IDs, with single beats of every size and burst type, narrow and unaligned INCR
bursts, full-line writes and every kind of refused access, and lets W lead AW
at random.

The checks are written from the bridge's rules, with byte positions worked out
byte by byte rather than by the bridge's formula. Every request must match the
oldest accepted access on its line, with no other transaction outstanding on
that line, and a write only after its last W beat, with ``io_full`` exact and
no older same-ID write still without its done. The line buffer must hold the
access's bytes and strobes. R and B must come in order per ID with the right
response, data, beat count and RLAST, a B only after its done, and every refused
access must raise one error event with its line. No ready may be high in reset
or before link-up, and nothing may leave the bridge in reset.

The run goes through these phases: a directed set of every supported and
refused kind on one line, one or two hot lines, a single ID with slow and
uneven home latency, R and B held off most of the time, a fully random phase,
and three resets with home transactions outstanding, each with an access
offered in the first cycle after reset and link-up raised later. The run then
checks that each stimulus class was reached. Seeds ``io_mix_a``, ``io_mix_b``
and ``io_mix_c`` run in both builds.

A last phase sends stash hints, first directed and then on 60 % of random
writes while ``stash_enable_i`` flips at random. A write must reach the home
with ``stash`` set exactly when its hint, the enable at its AW handshake, a
supported access and a target below ``NUM_AGENTS`` all hold, and with the
target it was given. A target out of range must raise one error event with
the line before the write reaches the home. The run fails unless it saw
stashes, hints with the enable low, refused accesses with hints, the enable
cleared and set after an AW handshake, and in the small build a target out of
range.

Register block unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/regs`` runs both builds against a register model written from the
register map. The model takes the inputs of every cycle, applies them one
edge later as the block does, and checks every APB read, ``apb_pslverr_o``,
``apb_pready_o``, ``irq_o``, ``spec_enable_o`` and the injection port in
every cycle. Directed parts cover the reset value of every register, accesses
that span a reset or start in the first cycle after it, every refused access,
byte strobes, W1C, the log order with every source in one cycle, four
sources against a log that holds six, a pop and ``CLEAR_OVERFLOW`` in the
cycle in which every source fires into a full or nearly full log, overflow
and its clear, the interrupt against ``INT_ENABLE``, the counters and their
clear, the injection handshake with writes while armed, and the saturating
and wrapping counts (the 32-bit ones from preloaded values). A random part
then mixes APB traffic, error bursts that overflow the log, counter events,
retire pulses, injection answers and resets for 60,000 cycles, and the run
fails unless every cover point was reached. Seeds ``regs_mix_a`` and
``regs_mix_b`` run in both builds, each at the top's eleven error sources
and at six, and an accounting phase checks that records leave in the order
of their cycle and source and that popped, held and counted records add up
to those offered.

The model also checks ``stash_enable_o`` in every cycle. A directed stash
part sets and clears ``CTRL.STASH_EN`` with and without ``SPEC_READ_EN`` and
with byte 0 unwritten, fires the three stash events in mixed combinations, and
reads each count from its own counter alone, with the release 1.0 counters
still zero. ``COUNTER_CLEAR`` and a reset then clear them, and
``stash_enable_o`` is high again after the reset.

Snoop filter and ingress error cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The snoop filter testbench injects single and double errors through the
injection port under random traffic, and its model predicts every event,
retire pulse and repaired entry. After the random phases it resets the pipe
and runs directed cases port by port. Each checks the stored word against a
code word built from the way-word layout, and the events and lookup results.

===========================  ============================================================
Case                         What it checks
===========================  ============================================================
Armed during init            No flip during the sweep, the first write takes it, unused
                             tag column bits stay zero. The lost tag retires the way,
                             misses recover, hits do not, no way is taken from it again.
Shared-by-all                Directory double with a good tag gives a shared-by-all hit
                             with recover. A drop from an unlisted agent is not logged.
Single and scrub             Corrected hit and class 0 event. A flip armed meanwhile
                             goes into the correction write. The entry ends clean.
Written between read         An error in a held way, and its holder's write at offsets 0
and scrub                    to 5 from another lookup of the set. The write survives,
                             at most one class 0 event.
Victim with double error     Tag and directory double put into an eviction update of a
                             victim. Logged while held, never retired, and the victim
                             read answers shared-by-all.
Done-ack ways                Two lost tags and a lost directory field in ways held by
                             done-ack entries, found by one read: two retire pulses and
                             a shared-by-all entry.
Protocol queue room          Drops from unlisted agents into one bank, one a cycle,
                             while a correcting pass holds an event for every way of a
                             set. Every event comes out once, and the bank's protocol
                             event queue reaches two entries.
===========================  ============================================================

A stash phase runs the random traffic with 60 % of the lookups without
``alloc`` stashing, then on one hot set so that stashes find every way taken,
then with injected errors, and the model predicts ``stash_way`` and the way
of every result. The run fails unless a stash found no way and a stash
reported recover. Directed stash cases (``tb_sf_stash.svh``) then check that
a stash result never parks or asks for a victim: a stash hit holds its way
like any hit, a stash miss takes an invalid way that nobody holds or holds
nothing and leaves the victim pointer alone, a decline writes the way
invalid and a give-back frees it, and an accepted stash's way stays busy
under its done-ack entry until that gives it back. A stash miss from the lane
and one looked up again race for the last invalid way at offsets of up to
three cycles, and the first in the bank's queue must get it. With a retired
way and a shared-by-all entry in the set, stash lookups report recover and
still take an invalid way.

The ingress testbench checks every allocation's op, line and
``alloc_args_o`` against its flit, a speculative read with every lookup of a
fetch, atomic or I/O read when the memory master can take it and none for an
I/O write, the I/O allocations in order, and one ``evict_event_o`` per
eviction. Agents keep up to 8 requests each, more than trackers and park
entries together in both builds, so the park fills and requests are refused.
Link requests must take trackers in the order in which they were sent, and
every request that a later one passes must be refused. After every phase the
park must hold nothing and keep nothing. A phase with heavy I/O and a slow
control stream makes the bridge take turns against a full park. An error
burst sends unused op codes, lone second beats, snoop data for a done-ack entry
and flushes with a foreign second beat back to back, and every one must be
logged with its agent and line. The model's done-ack entries take and give up
lines during the random phases, and snoop data naming an entry or an unused
home id, there and in a directed case, must be logged with the entry's line,
which is zero for a free entry and an unused id. The model's trackers drop an
agent from their owed-data vectors a cycle after its snoop-ack or
forward-done leaves the response buffer, and a packet to a tracker must be
dropped when such an answer of its agent leaves in the packet's start cycle or
reaches the port in it. A directed case sends the snoop-ack 0 to 3 cycles
after the packet's first beat, and forward-done, done-ack, stash-accept,
another agent's snoop-ack and one naming another home id in the window,
where only the first three snoop-acks and the forward-dones drop the packet.
A directed part then fills
the trackers and the park with long holds, sends four more requests, which
are refused, and lets the agents resend only after the park has drained, so
the resends go straight to trackers. At the end as many requests as trackers and park
entries must all be served without a refusal. The run fails unless the park
was full, a resend was parked, a resend went straight on, the bridge took a
turn against the park, and in the large build a write was passed through to
the head. A waiting bridge access may see at most one parked request go ahead
of it.

Last, the trackers and the park are filled again until requests are parked,
grants are owed and an entry is kept, and the front end is reset with its
partners. The park and grant counts must then read zero, no retry or grant
may come out, and a request sent with the first credit after the reset must
reach its allocation in as many cycles as one sent to a quiet front end (two
cycles from the link). The testbench builds the park from the simulation
models of its register-file macros, as synthesis does in the large build, so
the read-ahead and the pass-through run in the form that is taped out.

A stash phase adds stash hints to 60 % of the I/O writes on two hot lines,
so that stashed writes wait and are woken, while the speculative-read enable
toggles. Lane R must set ``stash`` in the lookup of every stashed write, new
or woken, pass the hint and target to the allocation, and issue a
speculative read for a stashed partial write as for an atomic and none for a
stashed whole-line write. A lone stashed partial write must look up and read
in the same cycles as a lone I/O read, and a stashed whole-line write must
look up when an unstashed write does. The run fails unless it saw stash
lookups, woken ones among them, stash speculative reads and whole-line
stashes.

One-line faults
---------------

``dv/mutants.tsv`` holds the one-line RTL faults of ``make mutants``, one row
each with the old and new text of the line and the test that must fail on
it. ``dv/bin/mutants draw`` picks the lines with ``shuf`` over the units and
the fault from a fixed list of operators. A row leaves the table only when
its copy does not build or its line is gone, and a line whose text was
rewritten counts as gone. Its replacement is drawn in the same unit and of
the same kind, control or data, under a new number (for a control row,
``dv/bin/mutants draw 1 SEED_NAME sf control``). Numbers are never reused.

A fault that no test can see is proved equivalent instead, and its row names
the proof in its last column. ``miter sph_bi_engine`` means that the
original and the faulty copy of that module, read from the small build's
file list, are joined into a miter and proved equal at every output by
SymbiYosys (``abc pdr``), from reset and with every input free. Storage
without reset starts at zero in both copies. ``miter sph_engine_arb in
sph_tracker_array`` does the same for every instance of the module under
that top, each with its own parameters. A proof that fails, times out after
600 s or cannot run fails ``make mutants``. A proved row is not a waiver.

.. list-table:: Faults proved equivalent
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Proof
     - Why no test can see it
   * - M24
     - every arbiter under ``sph_tracker_array``
     - ``N > 1`` and ``N >= 1`` differ only at one requester, and every
       instance has two or more.
   * - M26
     - ``sph_tracker``
     - ``forward_shared_q`` is read only while ``owner_snooped_q`` is set,
       and the decision that sets it loads both. The proof uses the
       module's default ``ID``, which only sets constant output fields.
   * - M33
     - ``sph_bi_engine``
     - ``wb_held_q`` is cleared when a slot is reserved and read only while
       the slot is busy. Its port is read only by an assertion.
   * - M41
     - ``sph_tracker``
     - The lookup result sets ``wake_latched_q`` again before any state that
       reads it, so its value at the tracker's release is never seen.

Two faults that survive their test are waived, which is the most the table
allows. A waived row still runs in ``make mutants`` and is reported as waived.

.. list-table:: Faults waived
   :header-rows: 1
   :widths: 8 92

   * - Row
     - Why no test sees it
   * - M43
     - An eviction counts only for an agent whose bit is already set, and the
       bit is read again only for a holder answer from that agent. After its
       own eviction an agent that keeps the rules always answers with no copy.
   * - M49
     - The reset value of ``lane_passed_q`` is read only in the first cycle
       after reset. The init sweep then keeps every bank off the lookup port,
       so the lane has no competitor and both values give the same grant and
       the same next value. No miter is run because ``sph_sf_pipe`` holds the
       directory arrays, which are far too large for the proof.

CI runs every row of the table with ``make mutants``. The table below gives
each row's result on the revision in its caption. Rows M51 to M60 were drawn
over the stash changes after that revision with ``dv/bin/mutants draw 10
stash_draw "front sf engine data bi regs io" any f707310``, and their results
come from one ``make mutants`` run on the working tree that became revision
548378c. M51 and M60 survive and are listed in ``dv/known_failures.txt``,
because both are equivalent by reading and no miter of them finished (see
the known issues). A row is caught when its
test fails a check on the faulty copy (the testbench's cycle watchdog
included). A copy that does not build, or a run stopped by the runner's
900 s wall-clock limit, is not a catch and fails the target. A proof row
counts one miter for each instance that it proves. Rows M34 and M52 left the
table with the lines they named, when the back-invalidation engine and the
engine stopped holding error records.

.. table:: Fault results (``make mutants``, revision 73be461)

   ===  ======  =========================  ============================================  =============================
   Row  Unit    Line                       Test or proof                                 Result
   ===  ======  =========================  ============================================  =============================
   M02  front   sph_ingress.sv:202         ``unit_ingress_small``                        caught
   M03  engine  sph_tracker.sv:527         ``unit_engine_small``                         caught
   M05  engine  sph_tracker_plan.sv:284    ``unit_engine_small``                         caught
   M06  engine  sph_decide.sv:350          ``unit_engine_small``                         caught
   M07  sf      sph_sf_pipe.sv:336         ``unit_sf_small``                             caught
   M10  front   sph_ingress.sv:496         ``unit_ingress_small``                        caught
   M11  front   sph_ingress_lane_e.sv:146  ``unit_ingress_small``                        caught
   M12  sf      sph_sf_pipe.sv:330         ``unit_sf_small``                             caught
   M13  sf      sph_sf_victim.sv:39        ``unit_sf_small``                             caught
   M14  engine  sph_tracker_plan.sv:328    ``unit_engine_small``                         caught
   M15  data    sph_mem_wb.sv:314          ``unit_mem_small``                            caught
   M16  front   sph_ingress.sv:409         ``unit_ingress_small``                        caught
   M18  sf      sph_sf_pipe.sv:314         ``unit_sf_small``                             caught
   M19  front   sph_hazard.sv:438          ``unit_ingress_small``                        caught
   M20  sf      sph_sf_busy.sv:93          ``unit_sf_small``                             caught
   M23  data    sph_mem_rd.sv:183          ``unit_mem_small``                            caught
   M24  engine  sph_engine_arb.sv:5        miter of sph_engine_arb in sph_tracker_array  proved equivalent (11 miters)
   M26  engine  sph_tracker_plan.sv:410    miter of sph_tracker                          proved equivalent
   M29  data    sph_data_buf.sv:116        ``unit_mem_small``                            caught
   M30  sf      sph_sf_bank.sv:331         ``unit_sf_small``                             caught
   M31  bi      sph_bi_slot.sv:349         ``unit_bi_small``                             caught
   M32  bi      sph_bi_engine.sv:349       ``unit_bi_small``                             caught
   M33  bi      sph_bi_slot.sv:261         miter of sph_bi_engine                        proved equivalent
   M35  regs    sph_regs.sv:246            ``unit_regs_small``                           caught
   M36  regs    sph_regs.sv:247            ``unit_regs_small``                           caught
   M37  io      sph_io_bridge_addr.sv:103  ``unit_io_small``                             caught
   M38  io      sph_io_bridge.sv:97        ``unit_io_small``                             caught
   M39  data    sph_mem_wb_issue.sv:222    ``unit_mem_small``                            caught
   M41  engine  sph_tracker.sv:567         miter of sph_tracker                          proved equivalent
   M43  engine  sph_snoop_collect.sv:86    ``unit_engine_small``                         survived, waived
   M44  sf      sph_sf_bank.sv:212         ``unit_sf_small``                             caught
   M46  front   sph_ingress_lane_e.sv:199  ``unit_ingress_small``                        caught
   M47  front   sph_ingress_lane_e.sv:126  ``unit_ingress_small``                        caught
   M48  engine  sph_tracker.sv:322         ``unit_engine_small``                         caught
   M49  sf      sph_sf_pipe.sv:332         ``unit_sf_small``                             survived, waived
   M50  engine  sph_tracker_victim.sv:43   ``top_small.victim_under_load.two_sets_a``    caught
   M51  engine  sph_tracker_stash.sv:130   ``unit_engine_small``                         survived, known
   M53  engine  sph_engine_ports.sv:429    ``top_small.smoke.first``                     caught
   M54  engine  sph_tracker.sv:323         ``unit_engine_small``                         caught
   M55  engine  sph_tracker_stash.sv:121   ``unit_engine_small``                         caught
   M56  sf      sph_sf_lookup.sv:213       ``unit_sf_small``                             caught
   M57  data    sph_mem_wb_issue.sv:275    ``unit_mem_small``                            caught
   M58  data    sph_mem_wb_issue.sv:277    ``unit_mem_small``                            caught
   M59  sf      sph_sf_lookup.sv:201       ``unit_sf_small``                             caught
   M60  sf      sph_sf_pipe.sv:132         ``unit_sf_small``                             survived, known
   ===  ======  =========================  ============================================  =============================

Deliberate test bugs
--------------------

These are deliberate test bugs, applied only to a copy of the tree and never
part of the design.

``dv/test_bugs.tsv`` lists one-line bugs that we plant in a copy of the tree
(``make test-bugs``, or ``BUG=B01 dv/bin/mutants bugs`` for one row) to show
that the testbench checks catch them. The copy is built with the assertion
macros compiled out, because the snoop-filter bank's encoder assertion and the
snoop unit's target assertion otherwise stop the run first. This also removes
the tracker check's rule assertions, but not its segment check, the reference
model or the home check.
A row passes when its test fails and an error line of the run (a simulator
error or a reference model ERROR line) matches its last column. The row fails
when its text is gone or stands on more than one line, when the copy does not
build, when the test passes, and when the run ends without a failed check (a
crash or time-out) or on a check other than the expected one.

The results below are from ``make test-bugs`` on revision 73be461, which
caught all eight rows. It took 20 minutes of wall time with ``JOBS=1``, beside
``make soak`` for its first 7 minutes.

.. list-table:: Test bug results
   :header-rows: 1
   :widths: 8 36 24 32

   * - Row
     - Bug
     - Test (build)
     - Caught by
   * - B01
     - A dropped sharer is not cleared from the directory
     - ``random_mix``, ``pool_4_short_delay`` (small)
     - reference model, completion check (a fetch-owned that kills a sharer
       that had dropped its copy)
   * - B02
     - A count-mode drop does not lower the count
     - ``count_mode_five_readers``, ``two_drops_a`` (large)
     - reference model, quiet-point sweep (a count of 6 stored where the
       caches hold fewer sharers)
   * - B03
     - A dropped owner is not cleared
     - ``random_mix``, ``pool_4_short_delay`` (small)
     - reference model, completion check (a forward to an owner that had
       dropped the line)
   * - B04
     - Count mode entered at four sharers
     - ``count_mode_five_readers``, ``two_drops_a`` (large)
     - reference model, quiet-point sweep (count mode stored with four
       sharers)
   * - B05
     - The pointer decoder reads one pointer more than the entry holds
     - ``hammer_one_line``, ``all_agents_a`` (large)
     - reference model, completion check (a kill to an agent that the entry
       does not list)
   * - B06
     - The decision tests "other owner or alone" where the design tests
       "other owner and alone"
     - ``random_mix``, ``pool_4_short_delay`` (small)
     - home check, done-ack entry hold bound (an entry held 230 cycles
       against its bound of 229)
   * - B07
     - Same bug as B01
     - ``race_unsnooped_sharer_drop``, ``directed_a`` (small)
     - reference model, quiet-point sweep (the entry still lists the sharer
       that dropped)
   * - B08
     - A tracker raises its relook only in a cycle where every snoop-filter
       bank wakes
     - ``victim_under_load``, ``two_sets_a`` (small)
     - tracker check, segment bound (a round of 78 cycles against its bound
       of 20)

The same bug as B01 was missed by the directed tests of an eviction before a
lookup and of a snoop overtaken by its drop-ack, because in those the drop
reaches an idle line, whose read-modify-write in the snoop-filter bank does
not use the package function that B01 changes. B02 and B04 were missed by the
large random mix and by hammering one line, which is why they run against
``count_mode_five_readers``. These misses were not rerun on this revision.

Coverage
--------

We measure code coverage of the design with Verilator's line and branch
counters and check the test plan's corner cases with SVA cover properties.
``make coverage`` builds every testbench of ``make test`` with the counters on,
runs the same list of runs under the same pass rules, and then runs the gate
(``dv/bin/coverage_summary``). CI calls ``make coverage`` in place of
``make test``, so the tests run once.

What is counted
~~~~~~~~~~~~~~~

Every point of a file under ``rtl/`` counts, in both builds, from every run
that passed. Runs that failed, known failures included, add nothing, because a
run that broke a check says little about the lines it reached. Verilator gives
each point a type, and we report the two types separately:

* A branch point is one arm of an ``if`` (the missing ``else`` of an ``if``
  included) or of a ``?:``.
* A line point is a block of statements, a ``case`` item, or an ``else if``
  arm.

A point that is compiled more than once (several instances, both builds, unit
and top-level testbenches) is one point, keyed by file, line, column and arm,
and it is hit when any run hit it. The testbench's own lines are not counted.

Cover points
~~~~~~~~~~~~

Cover properties are compiled with ``--coverage-user``. Every cover property in
the data must be hit at least once, and every name in the tables below must be
in the data, so a cover point cannot drop out unnoticed. The properties sit in
``sph_tb_cover``, which is bound into ``sph_top`` and sees only its ports. Most
points are worked out there from the flits and AXI handshakes. A few need to
know which transaction an answer belongs to or what directory its decision
saw, and those come from the reference model: when a transaction ends, the
model raises an event that the cover module turns into a one-cycle pulse
(marked "model" below). Apart from the park's points, no point looks inside
the design.

The first table has a point for each race and corner case that the
requirements name. The second has one for each row of the design review whose
case can be seen at the slice's ports, and the test that we expect to hit it.
A point is hit when any passing run of either build hits it.

.. list-table:: Cover points for the races and corner cases of the requirements
   :header-rows: 1
   :widths: 34 46 20

   * - Cover point
     - Hit when
     - Test
   * - ``sph_tb_cover.evict_crosses_forward_c``
     - A forward snoop leaves for an agent whose drop or flush of the line has
       not been acknowledged, or the eviction arrives while the forward is
       unanswered.
     - ``race_evict_vs_forward_shared``, ``race_evict_vs_forward_owned``
   * - ``sph_tb_cover.upgrade_lost_becomes_miss_c``
     - An upgrade ends with a fill or a forward in M (model), so it lost its
       copy to another writer and was served as a fetch-owned.
     - ``race_upgrade_loses``
   * - ``sph_tb_cover.flush_crosses_snoop_c``
     - A snoop leaves for an agent whose flush of the line is open, or the
       flush arrives while a snoop of the line to that agent is unanswered.
     - ``race_flush_vs_snoop``
   * - ``sph_tb_cover.snoop_meets_pending_request_c``
     - A snoop leaves for an agent that has its own request for the line open
       at the slice.
     - ``race_snoop_with_pending_request``
   * - ``sph_tb_cover.spec_read_after_dirty_forward_c``
     - The last beat of a memory read arrives after its tracker received a
       forward-done O, so the line was forwarded dirty while the speculative
       read was out.
     - ``race_spec_read_after_forward``
   * - ``sph_tb_cover.atomic_line_modified_elsewhere_c``
     - An atomic ends after an agent other than the requester answered with
       snoop-data M (model).
     - ``atomic_owned_elsewhere``
   * - ``sph_tb_cover.back_invalidation_races_upgrade_c``
     - A back-invalidation slot snoops an agent that has an upgrade of the
       line open, or the upgrade arrives while the slot's snoop to that agent
       is unanswered.
     - ``victim_races_upgrade``
   * - ``sph_tb_cover.recover_with_pending_writer_c``
     - A fetch-owned, upgrade or atomic arrives while recover snoops of the
       line are unanswered, or a recovered line is completed while another
       agent has such a request open.
     - ``recover_pending_writer``
   * - ``sph_tb_cover.snoop_credits_exhausted_c``
     - The snoop link has had no credit for at least 4 cycles, and a snoop
       leaves in the first cycle that the returned credit allows.
     - ``credit_exhaustion_snoop``

.. list-table:: Cover points for the rows of the design review
   :header-rows: 1
   :widths: 30 8 44 18

   * - Cover point
     - Row
     - Hit when
     - Test
   * - ``sph_tb_cover.request_meets_victim_c``
     - 1
     - A request or eviction for a line arrives while a back-invalidation
       slot's snoop of that line is unanswered.
     - ``victim_dirty_waiting_request``
   * - ``sph_tb_cover.flush_after_spec_read_c``
     - 2
     - A flush arrives while a memory read of its line is out and a request
       for the line is open.
     - ``race_flush_during_spec_read``
   * - ``sph_tb_cover.answer_held_until_drop_ack_c``
     - 3
     - A drop-ack leaves for an agent that has a snoop of the same line
       unanswered, so the agent is holding its answer.
     - ``race_snoop_overtaken_by_drop_ack``
   * - ``sph_tb_cover.broadcast_outlives_completion_c``
     - 3
     - A completion leaves while kill-all snoops of its line are unanswered.
     - ``race_late_snoop_next_copy``
   * - ``sph_tb_cover.unsnooped_evict_during_forward_c``
     - 4
     - A drop or flush arrives from an agent with no snoop of the line open
       while another agent's forward of the line is unanswered.
     - ``race_unsnooped_sharer_drop``
   * - ``sph_tb_cover.atomic_by_modified_holder_c``
     - 5
     - An atomic ends after its own requester answered with snoop-data M
       (model).
     - ``atomic_by_holder``
   * - ``sph_tb_cover.lookup_parked_for_slot_c``
     - 6
     - A request that was open while all four slots had snoops out takes a
       victim after one of them ended (model).
     - ``victim_under_load``
   * - ``sph_tb_cover.miss_in_busy_set_c``
     - 6, 35
     - A request arrives while as many other lines of its set as there are
       ways are busy (a request open or a slot working on them), and it ends
       as a miss (model).
     - ``victim_all_ways_busy``, ``done_ack_ways_then_miss``
   * - ``sph_tb_cover.single_error_logged_c``
     - 7
     - An APB read of ``ERR_REC0`` returns a valid record of class 0.
     - ``sf_error_recovery``
   * - ``sph_tb_cover.reset_under_traffic_c``
     - 8
     - Reset is asserted while a request, eviction or snoop is open.
     - ``reset_mid_traffic``
   * - ``sph_tb_cover.request_refused_c``
     - 9
     - A retry leaves, so every tracker was busy.
     - ``retry_resend``
   * - ``sph_tb_cover.spec_read_within_3_c``
     - 10
     - A request reaches an idle slice and ARVALID for its line is high at
       most 3 cycles later.
     - ``latency_idle``
   * - ``sph_tb_cover.first_snoop_within_6_c``
     - 11
     - A request reaches an idle slice and a snoop of its line leaves at most
       6 cycles later.
     - ``latency_idle``
   * - ``sph_tb_cover.memory_writes_loaded_c``
     - 12
     - Eight or more memory writes are outstanding on AXI at once.
     - ``victim_dirty_waiting_request``
   * - ``sph_tb_cover.read_data_interleaved_c``
     - 13
     - A read data beat of one ID arrives between the two beats of another.
     - ``random_mix``
   * - ``sph_tb_cover.data_link_back_to_back_c``
     - 13
     - A data packet starts on the outbound data link in the cycle after the
       last beat of the one before.
     - ``fills_stalled_on_credits``
   * - ``sph_tb_cover.forward_done_after_exclusive_c``
     - 14
     - A forward-done with state S arrives, from an owner that held E.
     - ``random_mix``
   * - ``sph_tb_cover.request_waited_on_busy_line_c``
     - 15
     - A request that arrived while another agent's request for its line was
       open is completed.
     - ``hammer_one_line``
   * - ``sph_tb_cover.recover_in_retired_set_c``
     - 17
     - A recover broadcast is sent for a line in a set with a retired way
       (model).
     - ``sf_error_recovery``
   * - ``sph_tb_cover.eviction_during_recover_c``
     - 18
     - A drop-ack leaves while recover snoops of its line are unanswered.
     - ``recover_crosses_eviction``
   * - ``sph_tb_cover.recover_upgrader_filled_c``
     - 19
     - An upgrade that was recovered ends with a fill in M after its own
       requester answered the recover with a copy (model).
     - ``recover_pending_writer``
   * - ``sph_tb_cover.io_served_while_grants_owed_c``
     - 20, 42
     - An I/O response leaves while resend grants are owed to agents.
     - ``park_io_bridge_loop``
   * - ``sph_tb_cover.error_log_overflow_c``
     - 22
     - An APB read of ``ERR_LOG_STATUS`` returns a nonzero ``OVERFLOW``.
     - ``error_log_overflow``
   * - ``sph_tb_cover.kill_all_to_every_agent_c``
     - 24
     - One home id sends kill-all for one line to ``NUM_AGENTS`` - 1 agents.
     - ``count_mode_overflow``
   * - ``sph_tb_cover.io_accesses_share_line_c``
     - 25
     - Two accepted I/O accesses to one line are open at once.
     - ``io_backpressure``, ``io_random_mix``
   * - ``sph_tb_cover.back_invalidation_races_upgrade_c``
     - 27
     - As in the first table.
     - ``victim_races_upgrade``
   * - ``sph_tb_cover.evict_before_forward_done_c``
     - 28
     - A forward-done arrives from an owner whose drop or flush of the line
       arrived while that forward was unanswered.
     - ``race_flush_overtakes_forward_done``
   * - ``sph_tb_cover.evict_before_lookup_c``
     - 29
     - A drop or flush arrives 1 to 3 cycles after a request for an idle line.
     - ``race_evict_before_lookup``
   * - ``sph_tb_cover.upgrade_from_owner_c``
     - 30
     - An upgrade whose decision found its requester as owner ends with
       upgraded (model).
     - ``upgrade_from_owner``
   * - ``sph_tb_cover.recover_dirty_written_c``
     - 31
     - A recovered fetch-shared ends with a fill in E after another agent
       answered with snoop-data M or O (model).
     - ``recover_dirty_to_memory``
   * - ``sph_tb_cover.grant_soon_after_retry_c``
     - 32
     - A resend grant leaves at most 16 cycles after a retry to the same
       agent, so the fabric can deliver it first.
     - ``resend_before_retry``
   * - ``sph_tb_cover.forward_names_tracker_c``
     - 33
     - A forward snoop names its own tracker for the done-ack.
     - ``forward_done_ack_table_full``
   * - ``sph_tb_cover.forward_names_done_ack_c``
     - 33
     - A forward snoop names a done-ack entry for the done-ack.
     - ``hammer_fetch_owned``
   * - ``sph_tb_cover.done_ack_while_write_open_c``
     - 34
     - A done-ack arrives while a memory write of its line is outstanding.
     - ``writeback_crosses_forward_slow_bresp``
   * - ``sph_tb_cover.fill_after_data_credit_stall_c``
     - 36
     - The outbound data link has had fewer than two credits for at least 4
       cycles, and a data packet starts within 4 cycles of the credit that
       makes two.
     - ``fills_stalled_on_credits``
   * - ``sph_tb_cover.stash_after_target_answer_c``
     - 47
     - A stash snoop leaves for an agent that the same tracker snooped for
       the same line in the first phase.
     - ``stash_listed_sharer``, ``stash_evict_crossing_kill``
   * - ``sph_tb_cover.stash_bresp_before_answer_c``
     - 48
     - A stashed write's B response leaves while a stash snoop of its line is
       unanswered.
     - ``stash_bresp_before_accept``

The park's points below read the ingress occupancy probe
(``park_used_o``, ``park_kept_o``) and two lane R signals, because a parked
request cannot be seen at the ports. They are the only points that look
inside the design.

.. list-table:: Cover points for the park
   :header-rows: 1
   :widths: 30 52 18

   * - Cover point
     - Hit when
     - Test
   * - ``sph_tb_cover.park_full_c``
     - Every park entry holds a request or is kept for an owed grant, so a
       new request would be refused.
     - ``retry_resend``
   * - ``sph_tb_cover.park_entry_kept_c``
     - A park entry is kept for an owed grant.
     - ``retry_resend``
   * - ``sph_tb_cover.park_write_into_head_c``
     - A request is parked into the entry that is read ahead as the next
       head, because the park holds no other request after the cycle's take
       (passed through in the large build).
     - ``retry_resend``
   * - ``sph_tb_cover.bridge_turn_against_park_c``
     - The I/O bridge takes a tracker on its turn while a request is parked.
     - ``io_random_mix``

The remaining rows have no point at the ports. Rows 16, 23 and 26 are not
cases that a run can reach (a documented limit, the macro map and the code
structure). The scrub race of row 7 and the busy-way error of row 21 happen
inside the snoop filter pipeline, and the snoop filter unit testbench checks
them directly. Rows 49 to 53 of the stash review have no point, and the tests
named for them in the stash test table check them directly.

Request covergroup
~~~~~~~~~~~~~~~~~~

``request_outcomes_cg`` in ``sph_tb_cover`` counts every request transaction
that the reference model has checked to its end, by three coverpoints:

* ``kind``: fetch-shared, fetch-owned, upgrade, atomic, ``io_read`` or
  ``io_write``. An I/O access is counted once the model has matched it to its
  transaction, or placed it between two transactions. In the second case
  ``found`` is the directory at the last point where the access needed no
  snoop, and the outcome is ``memory``.
* ``found``: the directory that the decision saw, as the model reconstructs
  it. ``invalid`` is a miss or an empty entry, ``owner_m``, ``owner_o`` and
  ``owner_e`` name the owner's state when the transaction started (an owner
  with sharers counts here too), ``pointers`` and ``presence`` are sharers
  with no owner in the large and the small build, ``count`` is count mode
  (with or without an owner), and ``shared_all`` is a transaction resolved by
  recover, after a lost directory field or in a set with a retired way.
* ``outcome``: ``memory`` for a fill or atomic-old with no snoop-data answer
  (memory data, or the data of an absorbed flush), ``recalled`` for one after
  a snoop-data answer, ``forward`` and ``upgrade``, and two that come on top of
  the first: ``victim`` when a back-invalidation slot started on a victim in
  the request's set while it was open, and ``parked`` when it took a victim
  after waiting through a time when every slot was busy, or missed while
  every way of its set could be held.

The victim of a slot is charged to the youngest open fetch or upgrade of the
victim's set, since the ports do not say which lookup took it. The
covergroup is sampled once for the main outcome and once more for each of
``victim`` and ``parked``.

Two crosses, ``kind_x_found`` and ``kind_x_outcome``, are gated per build.
Verilator reports 0 from ``get_coverage()`` and ignores ``binsof``, so the
gate reads each cross bin's count from the coverage data files instead and
adds them up over the passing runs of each build. Every bin must be hit,
except those in ``dv/coverage_bin_exclusions.txt``, which lists each bin that
the specification rules out with its reason. An excluded bin that is hit
fails the gate as well, because it shows either a design fault or a wrong
exclusion. The exclusions are:

* ``presence`` in the large build, and ``pointers`` and ``count`` in the
  small build, for every kind.
* ``upgrade`` as the outcome of anything but an upgrade, because upgraded
  answers only an upgrade.
* ``forward`` for an atomic or an I/O access, for neither of which the owner
  is asked to forward.
* ``victim`` and ``parked`` for an atomic or an I/O access, which leaves its
  line uncached or its directory as it was, and so never needs a way.

The gate writes every bin with its count per build into
``coverage_bins.txt`` of the output folder.

Stash covergroup
~~~~~~~~~~~~~~~~

``stash_outcomes_cg`` counts every stash that the reference model has seen to
its end, by its ``outcome`` (``accept`` at the fill's done-ack, ``decline``
or ``drop``) and by the kind of its write's ``first_phase``: ``none``,
``pointer`` for kills and recalls of listed holders (pointers or presence
bits), ``count`` for a count-mode kill-all, and ``recover``. The cross
``outcome_x_first_phase`` is gated like the request crosses, with these
exclusions:

* ``accept`` and ``decline`` with ``count`` in the small build, which has no
  count mode.
* ``drop`` with ``count`` or ``pointer``, because a stash is dropped only on a
  miss, and a miss lists no holder while a count-mode line hits its own way.

The gate
~~~~~~~~

``make coverage`` fails when any of these holds:

* a run failed that is not in ``dv/known_failures.txt``, or failed with an
  error other than the one its row there names, or a run has no verdict
* a passing run left no coverage file, or one that cannot be parsed
* line or branch coverage of ``rtl/`` is below 90 %
* a cover property was never hit, or a listed cover point is missing
* a cross bin of the request covergroup was never hit in a build and is not
  excluded, or an excluded bin was hit
* a row of either exclusion file is malformed, has no reason, or names no
  point or bin

The gate prints lines and branches per unit and writes every missed point with
its source line into ``coverage_missed.txt`` of the output folder, every
cross bin with its counts into ``coverage_bins.txt``, and every cover point
with its hits per build into ``coverage_points.txt``.

Exclusions
~~~~~~~~~~

A point that no test can reach goes into ``dv/coverage_waivers.txt``, one row
per point: the file and line, the kind (``line``, ``branch``, ``both`` or
``cover``) and the reason. Excluded points leave both the count and the total.
A row whose point no longer exists fails the gate, so rows follow the code as
it moves. Only the constant functions that fill the SECDED encoder's and
decoder's tables are excluded today (13 lines). Verilator evaluates them while
it elaborates the design, so they never run in simulation.

Results
~~~~~~~

The tables below come from the CI run of ``make coverage`` on the revision in
their captions, with the gate run on its data.

.. list-table:: Coverage of ``rtl/`` by unit (``make coverage``, revision 73be461, both builds)
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - bi
     - 35 of 35 (100.0 %)
     - 74 of 74 (100.0 %)
   * - common
     - 31 of 31 (100.0 %)
     - 42 of 42 (100.0 %)
   * - data
     - 116 of 116 (100.0 %)
     - 306 of 306 (100.0 %)
   * - engine
     - 125 of 125 (100.0 %)
     - 414 of 416 (99.5 %)
   * - front
     - 136 of 136 (100.0 %)
     - 163 of 164 (99.4 %)
   * - io
     - 46 of 46 (100.0 %)
     - 82 of 82 (100.0 %)
   * - regs
     - 63 of 63 (100.0 %)
     - 64 of 64 (100.0 %)
   * - sf
     - 104 of 104 (100.0 %)
     - 161 of 162 (99.4 %)
   * - Total
     - 656 of 656 (100.0 %)
     - 1,306 of 1,310 (99.7 %)

Every cover point was hit, most of them by several tests besides the one
named in the tables above. ``kill_all_to_every_agent_c`` and
``broadcast_outlives_completion_c`` can only be hit in the large build, which
has count mode, and every other point was hit in both builds.

.. table:: Cover point hits (``make coverage``, revision 73be461)

   =====================================  ======  ======
   Cover point                            Large   Small
   =====================================  ======  ======
   ``answer_held_until_drop_ack_c``       1,569   2,841
   ``atomic_by_modified_holder_c``        5       5
   ``atomic_line_modified_elsewhere_c``   62      74
   ``back_invalidation_races_upgrade_c``  11      51
   ``bridge_turn_against_park_c``         118     245
   ``broadcast_outlives_completion_c``    113     0
   ``data_link_back_to_back_c``           32,336  2,684
   ``done_ack_while_write_open_c``        1,221   2,157
   ``error_log_overflow_c``               3       2
   ``evict_before_forward_done_c``        258     277
   ``evict_before_lookup_c``              29      38
   ``evict_crosses_forward_c``            1,344   2,314
   ``eviction_during_recover_c``          2       2
   ``fill_after_data_credit_stall_c``     377     319
   ``first_snoop_within_6_c``             65      69
   ``flush_after_spec_read_c``            916     1,831
   ``flush_crosses_snoop_c``              1,230   2,269
   ``forward_done_after_exclusive_c``     697     729
   ``forward_names_done_ack_c``           18,724  13,156
   ``forward_names_tracker_c``            65      9,002
   ``grant_soon_after_retry_c``           2,711   352
   ``io_accesses_share_line_c``           278     363
   ``io_served_while_grants_owed_c``      24      29
   ``kill_all_to_every_agent_c``          139     0
   ``lookup_parked_for_slot_c``           32      32
   ``memory_writes_loaded_c``             46,907  2,044
   ``miss_in_busy_set_c``                 809     800
   ``park_entry_kept_c``                  37,310  15,179
   ``park_full_c``                        26,687  27,800
   ``park_write_into_head_c``             1,813   827
   ``read_data_interleaved_c``            45,546  8,904
   ``recover_dirty_written_c``            2       2
   ``recover_in_retired_set_c``           5       7
   ``recover_upgrader_filled_c``          1       1
   ``recover_with_pending_writer_c``      6       6
   ``request_meets_victim_c``             180     110
   ``request_refused_c``                  8,593   1,860
   ``request_waited_on_busy_line_c``      9,135   12,527
   ``reset_under_traffic_c``              12      15
   ``single_error_logged_c``              3       4
   ``snoop_credits_exhausted_c``          643     916
   ``snoop_meets_pending_request_c``      35,158  36,345
   ``spec_read_after_dirty_forward_c``    9,081   9,454
   ``spec_read_within_3_c``               1,026   929
   ``unsnooped_evict_during_forward_c``   68      159
   ``upgrade_from_owner_c``               4       231
   ``upgrade_lost_becomes_miss_c``        1,420   3,423
   =====================================  ======  ======

Every cross bin that the exclusions allow was hit in both builds, and no
excluded bin was hit.

.. list-table:: Request kind by directory found, large / small build (x: excluded, ``make coverage``, revision 73be461)
   :header-rows: 1

   * - Kind
     - ``invalid``
     - ``owner_m``
     - ``owner_o``
     - ``owner_e``
     - ``pointers``
     - ``count``
     - ``presence``
     - ``shared_all``
   * - fetch-shared
     - 28,521 / 7,977
     - 6,739 / 8,046
     - 5,323 / 5,277
     - 883 / 965
     - 1,151 / x
     - 515 / x
     - x / 1,730
     - 4 / 5
   * - fetch-owned
     - 12,089 / 5,376
     - 4,841 / 5,571
     - 4,231 / 4,293
     - 284 / 282
     - 384 / x
     - 365 / x
     - x / 925
     - 7 / 9
   * - upgrade
     - 135 / 287
     - 736 / 2,145
     - 431 / 1,302
     - 11 / 39
     - 106 / x
     - 40 / x
     - x / 359
     - 1 / 1
   * - atomic
     - 140 / 136
     - 71 / 87
     - 39 / 48
     - 34 / 28
     - 11 / x
     - 5 / x
     - x / 11
     - 2 / 2
   * - I/O read
     - 48 / 71
     - 991 / 1,030
     - 23 / 46
     - 8 / 12
     - 39 / x
     - 3 / x
     - x / 40
     - 1 / 1
   * - I/O write
     - 287 / 333
     - 31 / 72
     - 25 / 40
     - 56 / 62
     - 126 / x
     - 2 / x
     - x / 139
     - 1 / 1

.. list-table:: Request kind by outcome, large / small build (x: excluded, ``make coverage``, revision 73be461)
   :header-rows: 1

   * - Kind
     - ``memory``
     - ``recalled``
     - ``forward``
     - ``upgrade``
     - ``victim``
     - ``parked``
   * - fetch-shared
     - 29,542 / 9,752
     - 2 / 2
     - 12,426 / 13,040
     - x / x
     - 651 / 727
     - 515 / 479
   * - fetch-owned
     - 12,222 / 6,041
     - 4,224 / 3,937
     - 4,672 / 5,200
     - x / x
     - 762 / 938
     - 321 / 340
   * - upgrade
     - 419 / 929
     - 440 / 679
     - 562 / 1,816
     - 24 / 683
     - 10 / 13
     - 5 / 13
   * - atomic
     - 162 / 161
     - 140 / 151
     - x / x
     - x / x
     - x / x
     - x / x
   * - I/O read
     - 91 / 115
     - 1,022 / 1,085
     - x / x
     - x / x
     - x / x
     - x / x
   * - I/O write
     - 434 / 514
     - 94 / 133
     - x / x
     - x / x
     - x / x
     - x / x

Formal properties
-----------------

We prove six units with SymbiYosys at reduced sizes: the ingress, the hazard
unit, the done-ack table, the release stage, the write-back buffer's stash
hold and one tracker. Each proof top wraps the unit, drives it from free
inputs that only the environment rules below restrict, and keeps a small model
of what its ports have seen. The properties are written twice in the proof
top, as immediate assertions for the proof and as concurrent assertions for
the simulator. For every unit a testbench drives the same proof top with
random legal traffic for 20,000 cycles with a reset halfway, and fails if an
assertion fires or if an event that a property needs never happened.

``make formal`` runs every set and every testbench and prints one line for
each with its result and time. A set is a complete proof unless it is marked
as a cover or a bounded check. Most complete proofs use abc pdr. The resend
and fair sets and both hazard sets use k-induction (smtbmc) with the helper
properties given below, and the credits set uses k-induction at depth 3 with
no helpers. The tracker's bound is a bounded check that the tracker's
invariants make complete, as its section explains.
A cover set passes only if every cover statement is reached, which shows that
the corner a property is about is not shut out by an assumption. The target
fails on anything but a proven result, a reached cover or a passing run: an
undecided proof, a time-out (240 s), a missing tool, a property selection that
matches nothing or a log without a result line all fail. At most three sets
run at once.

Ingress
~~~~~~~

The credits set proves the whole ``sph_ingress`` with 2 agents, 2 trackers
and 2 park entries, so the two agents and the I/O bridge compete for trackers
and refusals come quickly. Payload that no property reads (lines, data,
operands) is tied to zero. Wakes from the hazard unit are tied off, because
they only take lane R cycles ahead of the link head. A resent request carries
txn 1 and a new one txn 0, so a retry flit shows which kind of request it
refuses.

The resend and fair sets prove lane R, the park and the grant logic
(``sph_resend_formal``) at the same sizes, with the request link reduced to
its head flit and the control stream to free pops. The link buffer only delays
flits and lane R reads only its head, so the head shows lane R every order the
buffer can. The resend_ram set is the resend set with the park in its RAM form
(``USE_RAM``), which the large build uses. The whole ingress did not finish in
10 minutes for these sets, because the proof has to count resent requests
over every buffer slot. The same properties also run on the whole ingress in
the simulator.

The park and park_ram sets prove ``sph_ingress_park`` alone at 3 entries, so
its pointers wrap at a depth that is not a power of two, in flops and in RAM
form. The proof top numbers every request it writes in its txn field and
checks each head taken against the number of the next to leave.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Set
     - Property
     - What it checks
   * - credits
     - ``req_credits_kept``, ``rsp_credits_kept``, ``dat_credits_kept``
     - On each inbound link the credits held by the partner, the flits in the
       link buffer and the credits the slice still owes add up to the buffer
       depth of 8 at all times. No credit is lost or duplicated.
   * - resend, resend_ram
     - ``resend_never_refused``
     - No retry flit answers a resent request, so no request is refused
       twice.
   * - resend, resend_ram
     - ``grants_balanced``, ``kept_balanced``
     - Each agent's kept entries equal its resend flits queued (or on the
       control output), plus grants it holds, plus a resent request waiting
       at the head, and the kept and owed totals equal the sums of the
       per-agent counts. No grant is lost or duplicated.
   * - resend, resend_ram
     - ``kept_by_own_resend``
     - A kept entry is spent only by a resent request of its own agent.
   * - resend, resend_ram
     - ``kept_freed_by_resend``
     - Every resent request from an agent that holds a grant frees one kept
       entry of that agent as it leaves the head, whatever its op code.
   * - resend, resend_ram
     - ``grant_while_entry_free``
     - In every cycle in which a grant is owed, an entry is neither parked
       nor kept and the resend queue has room, a grant goes out.
   * - resend, resend_ram
     - ``park_within_entries``, ``no_request_past_park``,
       ``alloc_free_tracker``
     - Parked and kept entries never exceed ``PARK_ENTRIES``, no request
       goes straight to a tracker while one is parked, and lane R never
       allocates a tracker in use.
   * - resend, resend_ram
     - ``refusals_balanced``, ``refusals_in_range``, ``head_as_sent``,
       ``retries_for_new_requests``, ``queues_consistent``,
       ``resend_head_current``, ``park_consistent``
     - Helpers that make the set 2-inductive: each agent's refusals equal
       those the grant logic still counts plus its kept entries, refusals and
       requests that may still be refused stay within 7 per agent, the head
       and the queued retries hold flits as they were sent, and the queues'
       and the park's pointers, counts and heads agree.
   * - fair
     - ``grant_fair``
     - While an agent waits for a grant, at most ``NUM_AGENTS`` - 1 grants go
       to the others.
   * - fair
     - ``grant_mask_filled``, ``grant_wait_bounded``
     - Helpers that make the set 3-inductive: the grant arbiter's mask holds
       the agents above the last one granted, and a waiting agent has seen no
       more grants to others than its round robin distance from that agent.
   * - park, park_ram
     - ``arrival_order``, ``count_matches``
     - Every head taken is the oldest request written, also when a request
       is written into the row read ahead, and the park's count matches the
       writes less the takes.

Together ``grant_fair`` and ``grant_while_entry_free`` give the bound on a
refused agent: its grant is at the latest the ``NUM_AGENTS``-th grant after
its refusal, and a grant goes out in every cycle in which an entry is free and
unkept and the resend queue has room. With ``no_request_past_park`` and
``arrival_order``, requests that are not refused take trackers in the order in
which they left the request link.

The environment rules are these. Partners send only with a credit in hand and
nothing while the link is down, and link-up rises once. An agent resends only
after a resend grant, with any op code but a drop. An agent with 2
refusals not yet answered by a resend sends no new request, which keeps the
refusal counters in range. The I/O bridge holds its request until it is
taken. The engine frees only trackers in use, and a tracker's free flag falls
in the cycle after its allocation, as the tracker array's registered flag
does. The park proof top writes only while the park has room and takes only
a head that is there.

Hazard unit
~~~~~~~~~~~

The hazard unit is proved twice, at 2 and at 4 trackers, each time with the 4
back-invalidation slots and 1 done-ack entry and with lines drawn from 4
addresses. Four trackers let three requests wait on one line behind a slot or
a done-ack entry while a fourth comes and goes on another line. Each set holds
the unit's own invariants over its entry table, labelled ``table`` below, and
a model of the wait lists that the proof top feeds only from the unit's
ports, labelled ``ports``. The model keeps, for every home id, whether it is
free, waiting or holding its line, and for a waiter how many entries are
ahead of it.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Source
     - Property
     - What it checks
   * - table
     - ``one_active_per_line``
     - Never two active entries (trackers, slots or done-ack entries) on one
       line.
   * - table
     - list shape
     - Every waiter is linked from an entry of its line, every line has one
       tail and an active head, slots and done-ack entries never wait, and no
       free entry is still flagged or linked.
   * - table
     - hand-off and claims
     - A done-ack entry becomes active only by a hand-off, and a refused claim
       is taken within 8 refused cycles.
   * - ports
     - ``one_holder_per_line``
     - In the port model no two entries hold one line.
   * - ports
     - ``insert_busy``, ``claim_answer``
     - A new tracker is told the line is busy exactly when an entry holds or
       waits for it, and a claim is refused exactly then.
   * - ports
     - ``evict_absorber``
     - An eviction is absorbed only by the tracker or slot that holds its
       line, and always by one that holds it through the decision cycle.
   * - ports
     - ``wake_in_turn``
     - A wake names a tracker whose turn has come and that was not woken
       before, so wakes follow arrival order per line and none is repeated.
   * - ports
     - ``wake_bound``
     - A wake that is held back goes out within ``NUM_TRACKERS`` cycles, so no
       waiter is lost.
   * - both
     - ``entry_state``, ``link``, ``tail_count``, ``ahead_unique``
     - Helpers. The model and the table agree on which entries are free,
       waiting and active and on each entry's line. Each link leads to a
       waiter one place further down the same line, the tail's place is the
       number of entries on its line less one, and no two waiters of a line
       share a place.
   * - both
     - ``wake_record``, ``claim_count``
     - Helpers. A held wake in the unit is one that the model owes, to a
       tracker that already holds its line, and its age plus the trackers
       that the round robin still puts ahead of it is at most
       ``NUM_TRACKERS``. The unit's count of refused claim cycles equals the
       proof top's, never passes 8, and lane R is stalled exactly when it is
       8.

Both sets are complete proofs by k-induction of depth 3 (smtbmc, bitwuzla).
The helpers tie the long-lived state (the entries with their links and
lines, the port model, the held wakes with their ages and the claim
counters) to what the unit can reach, so an induction trace cannot start from
a table that reset never leads to. The wake age helper holds for any
position of the round-robin pointer, so the pointer needs no helper of its
own. The remaining registers (the cycle 1 compare results, the bypass flags,
and the search, claim and wake of the previous cycle) are set by the two
cycles before the checked one, which is why depth 3 suffices. Depth 2 fails
on them, for example with a claim registered as taken in a cycle in which
the R port saw no search. The base case checks the first 3 cycles from
reset, and the cover sets below show that longer runs are reachable, so no
assumption empties the proof.

With the helpers both sets finish within a few minutes (see Results below),
where abc pdr at 4 trackers had not finished after 15 minutes. Both sets prove the claim bound at its full value
of ``CLAIM_PRIORITY_CYCLES`` + 2 (10) cycles. The claim counters are held by
a helper rather than unrolled, so the induction depth does not grow with the
bound, and no smaller bound is needed at the proof size.

Two trackers are enough to reach the claim bound and the stall of lane R. A
tracker can be inserted and released on alternate cycles, so with two of them
lane R searches in every cycle. The cover sets ``reach`` (2 trackers) and
``reach4`` (4 trackers) reach a claim taken after exactly 8 refused cycles, and
the stall, at step 9.

Trackers free within a bound only if the engine releases them, so the proof
shows the part the hazard unit owns: a waiter gets its line once every entry
ahead of it has released, and hears about it within the bound.

The simulator runs ``sph_hazard_sim_tb`` at 2 and at 4 trackers. It takes its
decisions from the port model (which entries are free, holding or owed a
wake), so it keeps to the same rules the proof assumes, and it adds short
bursts with a search and a release in every cycle. Each run fails if no wait,
wake, held wake, taken or refused claim, hand-off, absorbed eviction or stall
was seen.

Done-ack table
~~~~~~~~~~~~~~

The proof top is ``sph_done_ack`` with 3 entries, so a fill and a forward can
be named in one cycle while an entry waits behind two others at the snoop
filter and at the hazard unit. The top drives the naming ports as the tracker
array does: a message starts on the data, response or snoop link in any cycle,
and takes its link's offer if there is one, with the agent that owes its
done-ack. The port model keeps, for every entry, whether a message has named
it, whether the tracker has handed off and the owing agent has acked, the
give-back write, and the line and owing agent of the naming message.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - What it checks
   * - ``named_once``
     - A message names only an entry that no other message names, also when
       messages start on several links in one cycle.
   * - ``release_once_per_handoff``
     - An entry releases its line only after a hand-off and at most once for
       it.
   * - ``release_after_ack``
     - A line is released only after both the hand-off and the owing agent's
       done-ack, and for an entry with a way, after its give-back write is
       done. An early ack never releases a line whose tracker has not handed
       off.
   * - ``write_after_ack``, ``write_named_line``
     - The give-back write goes out once, only after both the hand-off and
       the done-ack, with the line and way of the message that named the
       entry.
   * - ``release_bound``
     - Once both are in, the line is released within (2\ *E* - 1)(*G* + 1)
       + *D* + 1 cycles, 19 at this size (*E* entries).

The bound uses the environment's latencies: the snoop filter and the hazard
unit refuse for at most *G* = 2 cycles in a row, and a give-back write is done
at most *D* = 3 cycles after it was accepted. An entry waits for a turn behind
every other entry at each of the two ports, for its own turn and its write,
and one cycle to register. The cover set reaches a release after exactly 19
cycles, and the proof fails with a bound of 18, so the bound is tight. With 2
entries the same formula gives 13, which is also tight. The other rules are
that a hand-off comes only for a named entry and once, the owing agent's
done-ack at most once, and a write is done only for a write in flight.
Done-acks from another agent or to an entry that no message named, and
answers other than done-acks, may name any entry and must change nothing.

Release stage
~~~~~~~~~~~~~

The trackers and the done-ack table share the snoop filter write port and the
release port in ``sph_engine_release``. The proof top drives it with 2
trackers and the table and a snoop filter that refuses a write for at most
*G* = 2 cycles in a row. Write requests and the table's releases stay up until
they are taken. A tracker may withdraw its release in any cycle, also while
the port holds its grant, as a tracker does when it absorbs an eviction in its
release state. Line, way and directory payloads are tied to zero, because no
property reads them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - What it checks
   * - ``write_bound``
     - A waiting write of a tracker or of the table is taken within
       (2\ *N* - 1)(*G* + 1) + 2 cycles, 11 at this size (*N* trackers).
       The table and the trackers take turns, so at most 2\ *N* - 1 writes
       are ahead of it, and 2 cycles cover the write pipeline.
   * - ``release_bound``
     - A waiting release is taken within 2\ *N* - 1 cycles, 3 at this size.
       A cycle in which a tracker withdraws its release is not counted,
       because a held grant that is withdrawn leaves the trackers' turn
       unused.
   * - ``release_asked``
     - A tracker's release goes out only after a cycle in which that tracker
       asked for it and absorbed no eviction, and a done-ack entry's only
       after the table asked.

Both bounds are tight: the proof fails with either one cycle lower, and the
simulator run reaches both and withdraws held releases. This is the part of a tracker's hold time that
the release stage owns.

Write-back stash hold
~~~~~~~~~~~~~~~~~~~~~

The ``wb_stash`` set proves ``sph_mem_wb`` with ``sph_mem_wb_issue`` at 2
entries (2 agents and 2 trackers) by abc pdr, from reset. Lines are one bit
wide and data is tied to zero, because no property reads them. The proof top
passes on only the requests that the buffer's neighbours may make: data for
entries that expect it, cancels of reservations in use, B for writes on AXI,
and stash ends and stash fill reads only for an entry whose stashed copy is
done and whose stash is still open. Besides these it sends beats of packets
that no entry asked for, as an agent that breaks the agent rules can, to any
entry in use whose B is not in, also in the cycle of its cancel. A cancel may
come at any time in a reservation's use before its B, also once its data is
in, waiting for AW or on AXI, as a slot's can after the ingress wrote snoop
data that raced the same agent's snoop-ack. The top keeps a reference of each
entry's use, in which an entry frees at its B, a reservation also at a cancel
that comes before its beat 1, and a stashed copy's entry only once its B and
the end of its stash (a stash end, or the end of the stash fill's read) are
both in. A beat 1 that reaches an open flush or reservation entry completes it
in the reference, whichever packet it belongs to.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - What it checks
   * - ``offer_free``
     - No entry in use is offered for an allocation, a copy or a
       reservation.
   * - ``offer_not_open``
     - No entry is offered while its write is open, from the completion of
       its data (``complete_q``) through AW (``issued_q``) to its B.
   * - ``held_as_reference``
     - The entries that the buffer holds, pending or held for a stash, are
       exactly those in use in the reference.
   * - ``done_entry_copied``
     - ``mw_done`` names only an entry whose copy is under way.
   * - ``aw_once``
     - An AW names an entry in use whose B is not in, and no entry goes to
       AW twice in one use.
   * - ``data_taken``
     - Every beat that an entry asked for is written.

The simulator run drives the proof top with random inputs for 20,000 cycles
with a reset halfway, and fails unless it saw a stashed copy, a stash fill, a
stash end, stashes that ended both after and before their B, beats that
reached an entry whose data was in, and cancels of reservations waiting for
AW and on AXI.

Tracker
~~~~~~~

The tracker set proves the tracker bound of the interface specification
(Hold-time bounds) on one ``sph_tracker`` with its plan, answer collection,
data slot, name, victim, absorb and error submodules. The build is cut to 3
agents in pointer mode, 2 trackers and 2 done-ack entries. Three agents are
the fewest with which a plan snoops an owner and a sharer apart from the
requester, and pointer mode lets a count-mode entry and a kill-all plan reach
the tracker. Every input of the tracker is free. What restricts them is the
tracker check (``dv/tb/sph_tb_tracker_check.sv``), a module of rules about
the tracker's neighbours. The proof assumes its rules, and the top-level
testbench binds the same module into every tracker (``sph_tb_tracker_bind.sv``)
and asserts them there, with the slice's values of the terms. So every
top-level test shows that the real neighbours keep the rules the proof
relies on. The check reads the tracker's ports, with two exceptions. The
wake it waits for is the bit of ``wake_i`` for the bank of ``line_o``, and
the cycle in which the line is let go is taken from the tracker's own
``let_go`` decode, because an eviction absorbed in that cycle can cancel the
release and no port shows which one happened.

The proof assumes that agents keep the protocol. ``protocol_errors``,
``protocol_errors_data_link`` and the stray tests break it on purpose with
snoop answers and done-acks that nobody asked for, on the response link and
as snoop-data on the data link. The tracker drops them and logs an error, but
the answer, done-ack and free-tracker rules would fire, so these tests name
the sending agents to the check. Of those agents the check lets through only
what the tracker does not owe: an answer while the agent owes none (at a free
tracker too), an answer of a
kind that its snoop does not ask for in the agent rules' table (snoop-data
to anything but a recall, copy or recover, forward-done to anything but a
forward, stash-accept to anything but a stash), a second answer in the same
cycle, and a done-ack while none is due. An owed answer counts as the
agent's answer, as it would for any other agent. Because an agent owes from
the decision, an answer that arrives before its snoop has left also counts,
and the snoop then owes nothing. The proof does not cover a tracker that
receives them.

.. list-table:: Rules of the tracker check
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Rule
   * - ``free_quiet_a``, ``alloc_a``
     - A free tracker sees nothing but its next allocation, with a valid
       operation, and its speculative read, apart from the answers of a
       named stray agent.
   * - ``spec_read_a``
     - The speculative read is issued at the allocation or before the first
       lookup result, never while a read is in flight.
   * - ``lookup_a``
     - A lookup result comes only while the tracker waits for one, within *L*
       of the allocation or of the relook being taken.
   * - ``legal_plan_a``
     - The plan owes an answer from exactly the agents its jobs snoop, each
       agent in one job. Must and counted answers are owed ones, and a
       snooped owner is owed. A forward goes to the snooped owner alone and
       needs no completion. Each request gets its own kind of completion (a
       fill or a forward for a fetch, an upgrade only for a fetch-owned or
       upgrade, the old value for an atomic, the line for an I/O read, none
       for an I/O write), and a completion with data has memory or a recall as
       its source. A held miss snoops nobody, or every agent with a recover.
       A stash snoop as the first job goes to the stashed write's target
       alone, which no other job snoops, and its answer is not owed.
   * - ``wake_a``
     - After a park or a refusal, the line's bank wakes within *V*, unless it
       woke since the lookup.
   * - ``victim_outcome_a``, ``victim_read_a``
     - The slot claims or refuses once, only for a held miss, within *V*, and
       after a claim the victim read is done once, within *V*.
   * - ``relook_a``, ``job_a``, ``completion_a``, ``read_a``,
       ``memory_write_a``, ``sf_write_a``, ``release_a``, ``handoff_a``
     - A port takes a request only when the tracker asks, and within *A*. The
       snoop unit and the memory master may also take the first job and read
       in the deciding cycle. One read and one snoop-filter write are in
       flight at a time.
   * - ``answer_a``
     - Each snooped agent answers once, after its job was taken and within
       *S*, on the response or the data link but not both.
   * - ``name_a``, ``done_ack_a``, ``fill_a``
     - The first completion or forward that owes a name starts on its link
       within *A*, and a fill's last beat is read within *A* of its start (or
       of its taking, for an I/O read). Cycles with a memory read of the
       tracker in flight do not count. A done-ack comes once, only after a
       start that named the tracker itself, within *D*.
   * - ``read_done_a``, ``memory_write_done_a``, ``sf_write_done_a``
     - Each taken read, memory write and snoop-filter write is done once,
       within *R*, *W* and *A*.
   * - ``eviction_a``
     - Evictions reach the tracker only while it holds its line, at most one
       from each agent, because an agent that dropped its copy cannot get
       another while the line is busy.
   * - ``frees_in_bound_a``
     - The tracker is free by its allocation plus the tracker bound, with
       the number of its parks and refusals so far.
   * - ``frees_answered_a``
     - The tracker frees only once every answer owed to it and a done-ack
       that names it are in. This is a rule of the tracker, not of its
       neighbours, so the proof does not assume it. Its invariant set proves
       the same. Simulation only.
   * - Segment bounds (an error, "tracker check: ... segment")
     - Each segment of the hold is within its own bound, with the latencies
       that the neighbours showed (see below). Simulation only.

The proof cuts a tracker's life into segments, one for each lookup. A
segment starts at the allocation or at a relook being taken. A segment whose
lookup ends in a park or a refusal ends at the next relook taken, and must
take at most the bracketed round term that the bound counts *P* times. The last
segment ends when the tracker is free and must take at most the rest of the
bound. The sum of the segments is the bound, whatever the number of parks.

The proof ties the stash off. It assumes that no allocation carries a stash,
that no decision has ``stash_go`` or ``stash_whole`` and that no agent sends
stash-accept, and its invariants add that the state flags of the tracker's
stash submodule are all clear. The proofs therefore cover unstashed transactions
only. A stashed write is held to the bound in simulation alone, where the
tracker check adds *S* + *D* + 3\ *A* to its last segment and to its whole
hold: the stash snoop's answer, the target's done-ack, and three port waits
for the stash fill.

Two sets make the proof. The ``invariant`` set (abc pdr, complete, from
reset) proves that the state decode is one-hot, so that a relook is asked
for only in the relook state, that a free tracker's control state is its
reset state and the
check owes it nothing, that at every relook nothing is planned, snooped,
named, completed or written, and that the check's request and read agree with
the tracker's. Requests, ways, plan fields, answer counts and the error causes
are left out, because each is loaded before it is used or does not act on the
tracker's progress. The ``bound`` set (smtbmc with yices) then starts from any
state that these invariants allow in the first cycle of a segment, with every
register the invariants leave out free, and checks both segment bounds. At the
proof's terms (*S* = 2, *R* = 2, *W* = 1, *A* = 1, *D* = 2, *L* = 1, *V* = 1,
*N* = 3) the last segment's bound is 47 cycles and the round's is 10. A
last segment that is still busy in its 47th cycle fails ``run_bound_a`` in
step 47, and a round cannot end later than that, so 48 steps hold every
segment whole and the set runs 49. Every segment of every tracker starts in a
state that the bounded run starts from, so the bound holds for every
transaction, not only the first.

The proof is at one set of terms. The formula is the sum of the waits along
the tracker's longest chain, and the proof shows that no path through the
tracker is longer than it at these values. It does not show that the formula
holds for larger terms, where two waits that overlap at these values might
add up. The top-level tests check it at the slice's terms. The ``reach`` set (covers, depth
40) shows that the rules leave the long paths open: a last segment that frees
after 35 cycles, a round of 8 or more cycles, a recover answered by all three
agents, a kill-all that waits for counted holders, and a rewrite of the entry
after an absorbed eviction.

The whole-hold rule ``frees_in_bound_a`` uses the largest terms that the
testbench's partners may take, and these are large because a port may wait
behind every queued snoop. In the large build's runs it is several hundred
thousand cycles at 0 ahead (610,919 in ``stale_fill_window``, ``make coverage``
on revision 73be461), against longest
holds of a few thousand, so a tracker that is slow without hanging would pass
it. The top-level tests therefore also hold every segment to the proof's bound
for its kind, with the slice's own terms: each term is the longest wait of its
kind that the tracker's neighbours showed in the segment (a lookup result, a
port taking a request, a snoop answer, a memory read or write, a done-ack, a
wake or victim step), never less than the proof's value. A wait counts whole
in the segment where it ends, even if it started earlier (a speculative read
can span rounds), and a wait still open counts one cycle more than its age. A
round (a segment that ends at a relook taken) must take at most the round
term, and any segment must end within the last segment's term with *N* at the
build's agent count. The waits are the neighbours' to keep, and their own
rules check them against the testbench's terms, so a segment that passes its
bound here means the tracker itself dawdled. Deliberate test bug B08 is such a
tracker: it raises its relook only in a cycle where every bank wakes at once.
In ``make test-bugs`` on revision 007cc9f, its rounds in ``victim_under_load``
(small build) ran up to 117 cycles against bounds of 12, and 464 of 2,420 segments passed their bounds, while its longest
whole hold was 332 cycles against the whole-hold bound of 28,807 and the test
passed without the segment check.

Each top-level run prints one line with its number of segments, the longest
segment with its bound, the segment that came closest to its bound, and the
number of segments over their bounds, for example (small build,
``random_mix``, pool of 16, long delay)::

  tracker check: 2765 segments, longest 416 cycles against its bound of 497 (...), closest to its bound 416 of 497 cycles (...), 0 over

``dv/bin/run_tests`` collects these lines into ``tracker_segments.txt`` of
its output folder. The segment check is an error in the check's own process
rather than an assertion, so it stays on in the deliberate test bugs, which
compile the assertion macros out.

On a loaded machine the full depth once ran for an hour without finishing,
more than CI allows. ``make formal`` therefore runs the ``invariant`` set and
the ``bounded`` set, which is the same check to depth 30. That depth holds
every round whole, so the round term is proved there, but it follows a last
segment only to its 30th cycle.
``make formal-full`` runs ``invariant``, ``reach`` and the full ``bound``
outside CI, and then prints one line for the tracker, "complete proof", only
if ``invariant`` was proved by abc pdr and ``bound`` passed at 48 steps or
more. The sets stop after 15 minutes, and the full ``bound`` after an hour.
In CI a tracker that hangs is still caught by the simulator run and
by ``frees_in_bound_a`` in every top-level test. The simulator run drives the
proof top with random legal neighbours for 20,000 cycles, with two parks or
refusals at most per transaction, and fails if a rule or a bound assertion
fires or if a park, a refusal, a held miss or a rewrite never happened.

Results
~~~~~~~

The first table is the CI run of ``make formal`` on the revision in its
caption, and the second a run of ``make formal-full``, which CI does not run.
The tracker's last row is the line that ``make formal-full`` prints when both
of its conditions hold. The times are wall times on a shared machine, with
the mutants and the coverage tests running beside the CI proofs. The
``wb_stash`` set and its simulator run came after that revision and are not
in the tables.

.. list-table:: Formal results (``make formal``, revision 73be461)
   :header-rows: 1
   :widths: 30 70

   * - Set
     - Result
   * - ``ingress.credits``
     - Proved, complete (k-induction, depth 3), 2 s.
   * - ``ingress.fair``
     - Proved, complete (k-induction, depth 3), 3 s.
   * - ``ingress.resend``
     - Proved, complete (k-induction, depth 3), 5 s.
   * - ``ingress.resend_ram``
     - Proved, complete (k-induction, depth 3), 5 s.
   * - ``ingress.park``
     - Proved, complete (abc pdr), 12 s.
   * - ``ingress.park_ram``
     - Proved, complete (abc pdr), 9 s.
   * - ``ingress.sim``
     - Passed, 20,000 cycles, 1,416 retries, 1,412 resend grants, 1,411
       kept entries used, 663 bridge turns against the park, 13,289 cycles
       with the park full, 1,135 grants after the longest wait, 4,216
       request credits, 0 s.
   * - ``resend.sim``
     - Passed, 20,000 cycles, 1,514 retries, 1,506 resend grants, 1,504
       kept entries used, 323 resends straight on, 5,586 cycles with the
       park full, 174 resends with an unused op code, 0 s.
   * - ``resend_ram.sim``
     - Passed, 20,000 cycles, 1,514 retries, 1,506 resend grants, 1,504
       kept entries used, 0 s.
   * - ``park.sim``
     - Passed, 20,000 cycles, 6,976 heads taken, 2,209 cycles full, 2,420
       push and pop together, 3,480 writes into the row read ahead, 0 s.
   * - ``park_ram.sim``
     - Passed, 20,000 cycles, 6,976 heads taken, 2,209 cycles full, 2,420
       push and pop together, 0 s.
   * - ``hazard.prove``
     - Proved, complete (k-induction, depth 3), 9 s.
   * - ``hazard.prove4``
     - Proved, complete (k-induction, depth 3), 51 s.
   * - ``hazard.reach4``
     - Every cover reached within depth 12, the last at step 9, 6 s.
   * - ``hazard.reach``
     - Every cover reached within depth 12, the last at step 9, 3 s.
   * - ``hazard.sim``
     - Passed, 20,000 cycles, 1,431 waits, 1,428 wakes (4 held), 1,312
       claims taken, 1,111 refused, 1,322 hand-offs, 2,423 evictions
       absorbed, 56 stalls, 56 claims at the bound, 0 s.
   * - ``hazard4.sim``
     - Passed, 20,000 cycles, 2,897 waits, 2,894 wakes (34 held), 909
       claims taken, 1,569 refused, 1,462 hand-offs, 3,624 evictions
       absorbed, 67 stalls, 67 claims at the bound, 1 s.
   * - ``done_ack.prove``
     - Proved, complete (abc pdr), 9 s.
   * - ``done_ack.reach``
     - Every cover reached within depth 30, the last at step 24, 4 s.
   * - ``done_ack.sim``
     - Passed, 20,000 cycles, 3,800 named, 7,420 sent without a name, 2,102
       early acks, 3,795 releases (0 at the bound), 477 stray answers, 0 s.
   * - ``release.prove``
     - Proved, complete (abc pdr), 1 s.
   * - ``release.sim``
     - Passed, 20,000 cycles, longest write wait 11 of 11, longest release
       wait 3 of 3, 0 s.
   * - ``tracker.invariant``
     - Proved, complete (abc pdr), 8 s.
   * - ``tracker.bounded``
     - No failure to depth 30, 12 s.
   * - ``tracker.sim``
     - Passed, 20,000 cycles, 1,388 transactions, 313 parks, 51 refusals,
       202 held misses, 45 rewrites, longest hold 29 of bound 67, 0 s.

.. list-table:: Formal results outside CI (``make formal-full``, revision 73be461)
   :header-rows: 1
   :widths: 30 70

   * - Set
     - Result
   * - ``tracker.invariant``
     - Proved, complete (abc pdr), 5 s.
   * - ``tracker.reach``
     - Every cover reached within depth 40, the last at step 35, 10 s.
   * - ``tracker.bound``
     - No failure to depth 49, 83 s.
   * - ``tracker``
     - Complete proof (tracker.invariant proved by abc pdr, tracker.bound
       holds every segment whole at depth 49 of the 48 needed).

We checked that the properties can fail. A copy of the hazard proof top with
the wake bound set to zero fails in the simulator with ``wake_bound_a`` and is left unproved by
the induction. Three faults planted in a copy of the hazard unit (a request
inserted active on a busy line, a held wake that is never cleared, and a line
being handed off reported busy to lane E) each leave ``hazard.prove4``
unproved, and a copy of the proof top with a wrong link helper fails
``link_a`` in the simulator. A done-ack table that releases a line without
waiting for the done-ack fails ``release_after_ack`` in the proof and in the simulator, an
ingress property that flags every retry fails ``resend_never_refused_a`` in
the simulator, a copy of the park with its pass-through removed fails
``arrival_order_a`` and the park's own order assertion in ``park_ram.sim``,
and a copy of the tracker that forgets a wake latched before its park fails
``round_bound_a`` in the simulator and in ``tracker.bounded`` at step 11.
Note that the proof tool stops with an internal error while it
writes a trace, so a failing proof gives no waveform, and the result is read
from the log.

CI and run time
---------------

CI (``.ci/run``) runs ``make lint`` and ``make elab``, then ``make mutants``
and ``make coverage``, with ``make formal`` beside those two because the
proofs run at most three sets at once. Each step prints its time. The
coverage target runs every test of ``make test`` once, with the coverage
counters, and then the gate.

``dv/bin/run_tests`` turns its builds and runs into one make schedule. A
build is the simulator's conversion, on one core, and then its C++ compile,
which draws from the schedule's job server, so a build takes every core that
the others leave free. A testbench's runs start as soon as its own simulator
is built. The large top level is converted first, and runs with a longer
watchdog start ahead of the rest, because the longest runs set the end of
the step. The number of job slots is the core count, capped by the available
memory at 1 GB a slot, which is more than any single process of a step takes.
The largest is the conversion of the large top level (in the table below).
The compile of one split file took at most 0.54 GB and its precompiled
header 0.42 GB, and the top-level simulators run in under 60 MB (measured on
revision 007cc9f). ``dv/bin/mutants`` runs its rows from one make schedule
too, and each fault copy's build and runs take their slots from it.

The generated C++ is split near 4,000 statements per function and per file,
because a build can end no sooner than the compile of its largest file. On
revision 007cc9f the large build's coverage conversion made 185 files of up
to 9.3 MB with the simulator's default split, and files of at most 1.9 MB
with ours. The table below gives the file counts of the split builds.

The tracker check and the home check grow with the tracker count, so the
large build's 64 trackers cost four times what the small build's 16 do. To
keep the long runs inside the runner's 900 s, the tracker check skips a
tracker that waits for, asks and hears nothing and keeps coverage counters
out of its own lines (the gate counts only the design's), and the home check
works its terms out only when a knob moves or a tracker is allocated.

The table gives the step times of one CI run from a fresh clone, as
``.ci/run`` prints them, with the top-level builds of its coverage step. The
machine may be shared with other work, so wall times vary with its load.
CI aims at half an hour.

.. list-table:: CI steps (``.ci/run``, revision 73be461)
   :header-rows: 1
   :widths: 45 55

   * - Step
     - Wall time
   * - ``make lint``
     - 22 s
   * - ``make elab``
     - 1 s
   * - ``make mutants``
     - 269 s
   * - ``make coverage``
     - 758 s
   * - ``make formal``
     - 95 s, beside the mutants and the coverage tests
   * - Whole run, from the clone to the end of ``.ci/run``
     - 1,050 s
   * - ``top_large`` build in ``make coverage``
     - conversion 57 s (0.74 GB), 560 C++ files of 146 MB, compile 283 s
       (user 664 s)
   * - ``top_small`` build in ``make coverage``
     - conversion 17 s (0.28 GB), 246 C++ files of 46 MB, compile 170 s
       (user 245 s)
