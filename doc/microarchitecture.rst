Microarchitecture
=================

The slice is built from the units below. Every unit runs on ``clk_i`` and the
synchronized active-low reset, and every struct named here is declared in
``sph_pkg``. A cycle number refers to the request pipeline, where cycle 0 is the
cycle in which a request flit is on the request link.

.. code-block:: text

   request link ──► sph_ingress ──► sph_hazard ──► sph_sf_pipe ──► sph_tracker_array ──► sph_snoop ──► snoop link
   data link in ──►     │  lane E       │ wake ▲ claim  │ lookup rsp  ▲     │   │    │  (done-ack table inside)
   response in  ──►     │               │      │        │ victim read │     │   │    └─► sph_rsp_router ──► response / data out
                        │               └── sph_bi_engine ◄───────────┴─ slot jobs  │              ▲
                        ├── write-backs, spec reads ──► sph_mem_axi ◄───────────────┘              │
                        └── snoop and flush data ─────► sph_data_buf ◄─────────────────────────────┘
   AXI slave    ──► sph_io_bridge ──► sph_ingress lane R     (written bytes ──► sph_mem_axi, read lines ◄── sph_rsp_router)
   APB          ──► sph_regs ◄── error events and counter events of every unit, injection ──► sph_sf_pipe

Units
-----

===============  ============================================================================================
Unit             Modules
===============  ============================================================================================
Front end        ``sph_ingress``, ``sph_hazard`` and their submodules
Snoop filter     ``sph_sf_pipe``, ``sph_sf_bank``, ``sph_secded_enc``, ``sph_secded_dec``, ``sph_ram_sp``
Back-inval.      ``sph_bi_engine``, ``sph_bi_slot``
Protocol engine  ``sph_tracker_array``, ``sph_tracker`` and its ``sph_tracker_*`` submodules,
                 ``sph_engine_decide``, ``sph_engine_ports``, ``sph_engine_arb``, ``sph_engine_release``,
                 ``sph_done_ack``, ``sph_decide``, ``sph_snoop``, ``sph_snoop_collect``
Data path        ``sph_mem_axi``, ``sph_mem_modify``, ``sph_atomic_alu``, ``sph_data_buf``, ``sph_rsp_router``,
                 ``sph_ram_1r1w``
I/O bridge       ``sph_io_bridge``
Registers        ``sph_regs``, ``sph_err_log``, ``sph_regs_pkg``
Shared           ``sph_fifo``, ``sph_rr_arb``, ``sph_rst_sync``, ``sph_top``
===============  ============================================================================================

``sph_snoop`` and the done-ack table sit inside ``sph_tracker_array``, and
each tracker and back-invalidation slot has its own ``sph_snoop_collect`` for
the answers it is owed, so the snoop link passes through the array's ports.

Handshakes
----------

A port pair named ``*_valid`` and ``*_ready`` transfers when both are high, and
the payload holds while valid waits. A port with only ``*_valid`` is always
accepted, and its receiver is sized so that it never has to refuse. ``link_up``
is the snoop filter's init-done flag, registered, and every unit clears its link
credit counters while it is low.

Front end and snoop filter
--------------------------

The request lane (lane R) carries new requests, resends, parked requests,
woken requests and I/O bridge requests. The eviction lane (lane E) carries drops from the request link
and flushes from the data link. Each lane presents at most one operation to the
snoop filter per cycle, in cycle 2, in the order in which it passed the hazard
unit, the eviction lane first when both pass in one cycle. Drops and flushes
take lane E by turns. The cycle after a flush, in which its second beat is
read, is open to a drop but not to another flush. We let the drop in because a
drop waiting at the head of the request link holds back every request behind
it, and at 0.5 requests a cycle the link has little spare room.

=====================================  ============================================================  ==================================================================
Signal (at ``sph_sf_pipe``) Direction  Meaning
=====================================  ============================================================  ==================================================================
``lane_ready_o``                       out                                                           Registered. High when every bank queue has room for two more
                                                                                                     lane operations besides those granted and the places claimed
                                                                                                     (see `Queue room`_), so both lanes may start an operation in
                                                                                                     cycle 1.
``lane_lk_valid_i``                    in                                                            Cycle 2 lookup from lane R, ``sf_lookup_t``. Always accepted
``lane_lk_i``                          when ``lane_ready_o`` was high in cycle 1.
``lane_rmw_valid_i``                   in                                                            Cycle 2 eviction read-modify-write for an idle line, ``sf_rmw_t``.
``lane_rmw_i``                         Same guarantee.
``relk_valid_i/ready_o``               in                                                            Lookup again from a parked tracker or a back-invalidation slot,
``relk_i``                             ``sf_lookup_t``.
``wr_valid_i/ready_o``                 in                                                            Completion write or way release, ``sf_write_t``. Completion
``wr_i``                               writes go ahead of lookups in their bank.
``lk_rsp_valid_o``                     out                                                           Lookup result, ``sf_lookup_rsp_t``, one cycle after the tag
``lk_rsp_o``                           compare (cycle 4 for a cycle 2 lookup). Only raised on
                                       syndrome-free data. A set with any nonzero syndrome is
                                       replayed with corrected data.
``wake_o[SF_BANKS]``                   out                                                           Pulse one cycle after a busy record of the bank is released, an eviction is written, or a slot ends.
``init_done_o``                        out                                                           All entries written invalid after reset; this is ``link_up``.
``err_valid_o``, ``err_o``             out                                                           Error event, ``err_event_t``.
=====================================  ============================================================  ==================================================================

The snoop filter keeps the busy-way records itself. A lookup with ``alloc`` set
that misses reserves an invalid way for its home id, and a hit reserves the hit
way. The record is cleared by that home id's ``wr_i`` (with ``write`` set or
not). A lookup whose set has no invalid way and no way free of records returns
``park``. A miss with ``alloc`` set whose set is full of unreserved valid ways
returns ``need_victim`` with the chosen victim entry, and the way is reserved.
``wake_seen`` reports a wake of the lookup's bank between its RAM read and its
result, so a parked tracker that sees it looks up again at once.

====================================  ==========================================================  ==========================================================
Signal (at ``sph_ingress``)           Direction                                                   Meaning
====================================  ==========================================================  ==========================================================
``trk_free_i[NUM_TRACKERS]``          in                                                          Registered free flags from the engine. Ingress masks the
                                      trackers it allocated in the last two cycles.
``alloc_valid_o``                     out                                                         Cycle 2: tracker ``alloc_tracker_o`` takes ``alloc_req_o``
``alloc_tracker_o``                   (``trk_req_t``). ``alloc_active_o`` is set when the line
``alloc_req_o``                       was idle and its lookup is issued in this cycle, and clear
``alloc_active_o``                    when the tracker waits behind another entry.
``spec_issued_valid_o``               out                                                         Cycle 2: a speculative read for this tracker was accepted
``spec_issued_tracker_o``             by the memory master (new or woken read).
``absorb_valid_o``, ``absorb_o`` out  Cycle 2: an eviction for a busy line, ``absorb_t``. It is
                                      acknowledged at once. A flush's data was also written to
                                      write-back entry ``wb_entry`` and, for a tracker, is
                                      written to its data slot in cycles 3 and 4.
``rsp_in_valid_o``, ``rsp_in_o`` out  Response link flits (snoop-ack, forward-done, done-ack).
``snoop_data_valid_o``                out                                                         Both beats of snoop data are in the data slot of the
``snoop_data_o``                      home id (``snoop_data_t``).
``io_valid_i/ready_o``, ``io_i`` in   I/O bridge request (``trk_req_t``), held until ready.
``ctl_valid_o/ready_i``               out                                                         Retry, resend and drop-ack flits to the response router.
``ctl_o``
====================================  ==========================================================  ==========================================================

Hazard unit
-----------

The hazard unit holds one CAM entry per home id, so it has ``NUM_HOME_IDS``
entries (84 in the large build, 24 in the small one): trackers first, then the
four back-invalidation slots, then the done-ack entries. The entries of one
line form a wait list in arrival order. The head of the list is the active
entry and the rest wait. Only trackers ever wait, because a slot claims only an
idle line and a done-ack entry only ever takes the place of an active tracker.

Lane R and lane E search in cycle 1 and the match vectors are registered. In
cycle 2 lane R inserts a new tracker (active on an idle line, appended behind
the tail otherwise) and lane E learns which entry, if any, absorbs its
eviction. A bypass compare against the entry inserted in the previous cycle
keeps back-to-back operations on one line in order. Every table access goes
through a one-hot select decoded from the home id, so no array is read past its
last entry even though the entry count is not a power of two.

Releases and wakes
~~~~~~~~~~~~~~~~~~

There are two release ports. ``release_*`` takes trackers and done-ack entries
from the engine and ``slot_release_*`` takes slots from the back-invalidation
engine. Both may fire in the same cycle, always for different lines, since only
an active entry releases. When a released entry has a waiter, that waiter
becomes the active entry in the same cycle, so a new request can never get in
between.

Lane R takes one wake a cycle, but two releases can wake two waiters. The
second wake is held in a pending vector over the trackers and delivered later.
Held wakes go out first, round robin, so a held wake waits at most
``NUM_TRACKERS`` cycles. A delayed wake only delays the waiter's lookup. Its
line is already held by it, and an eviction that meets the line in the meantime
is absorbed by it as by any tracker that has not looked up yet.

Hand-off to a done-ack entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``handoff_valid_i`` moves the line of the active tracker ``handoff_hid_i`` to
the free done-ack entry ``handoff_to_i``. The done-ack entry takes over the
line, the position at the head of the wait list, the tail flag and the link to
the next waiter, and the tracker entry is freed. Nobody is woken. A request for
the line keeps waiting behind the done-ack entry, and the done-ack entry's
release later wakes it exactly as a tracker release would. A search or an
append that meets the hand-off in the same cycle is moved over to the done-ack
entry.

For lane E a line whose active entry is a done-ack entry is idle, and so is a
line whose tracker hands off in the cycle of the eviction's decision. The
eviction then becomes a read-modify-write in the snoop filter, queued behind
the tracker's own completion write, and no eviction is ever absorbed by a
tracker in its hand-off cycle. The engine relies on this and does not look for
absorbs in that cycle.

Claims
~~~~~~

A back-invalidation slot claims its victim's line through the R port in a
cycle in which lane R does not search, and learns in cycle 2 whether the line
was busy. Under a steady stream of requests that could go on for a long time,
so a claim has a bounded wait. After ``CLAIM_PRIORITY_CYCLES`` (8) refused
cycles in a row the hazard unit raises ``r_stall_o`` for one cycle. It comes
from a register, and lane R takes no operation that searches the hazard unit in
that cycle, so the claim is taken then. A woken waiter's lookup does not search
and still goes ahead during a stall. For example, with lane R searching in
every cycle from cycle 0, a claim raised in cycle 0 is refused in cycles 0 to 7,
taken in cycle 8 and done in cycle 9.

==========================  =========  =====================================================
Signal (at ``sph_hazard``)  Direction  Meaning
==========================  =========  =====================================================
``claim_valid_i/ready_o``   in         Slot claim of ``claim_line_i`` for ``claim_hid_i``.
``claim_hid_i``                        Ready when lane R does not search. Valid and payload
``claim_line_i``                       hold until ready.
``claim_done_valid_o``      out        Cycle 2 of a claim. With ``claim_done_busy_o`` low
``claim_done_busy_o``                  the slot is the line's active entry.
``claim_done_hid_o``
``r_stall_o``               out        Registered. Lane R must not search in this cycle.
``release_valid_i``         in         Tracker or done-ack entry gives up its line.
``release_hid_i``
``slot_release_valid_i``    in         Slot gives up its line.
``slot_release_hid_i``
``handoff_valid_i``         in         Active tracker ``handoff_hid_i`` passes its line to
``handoff_hid_i``                      free done-ack entry ``handoff_to_i``.
``handoff_trackers_i``                 ``handoff_trackers_i`` is the same tracker one-hot,
``handoff_to_i``                       zero without a hand-off.
``wake_valid_o``            out        A waiting tracker became active. At most one a cycle.
``wake_hid_o``
``e_busy_o``                out        Cycle 2 of an eviction: the line has an active tracker
``e_active_hid_o``                     or slot, which absorbs it. ``e_active_trackers_o``
``e_active_trackers_o``                is that home id decoded to the trackers, taken from
                                       the match vectors.
==========================  =========  =====================================================

Ingress additions
-----------------

Snoop data is routed by its home id when beat 0 reaches the head of the data
link buffer. A tracker takes the packet only if its bit for the agent is set in
``trk_data_owed_i``, and its data then goes to the tracker's data slot through
the link write port. The tracker sets the bits of the agents it sent a recall,
copy or recover (every agent for a recover) and clears a bit at any answer of
that agent. A slot takes the packet only if its bit for the agent is set in
``slot_data_owed_i``. The slot sets the bits of its recall targets and of
every target of a recover once it holds its write-back entry, and clears a bit
when the answer is counted. Both clear an agent's bit when they absorb its
eviction (and never set it when the eviction came before the plan), except
that a tracker keeps the bit of a copy target, whose flush may overtake its
copy data. Likewise a forward-done counts only from an agent in the tracker's
vector of forward targets. Kill and kill-all are answered with snoop-ack
alone, so snoop data from their targets is refused. Data in M or O is then
written to the write-back entry that the slot reserved (``slot_wb_entry_i``)
through the ``wb_data_*`` port, and data in any other state is dropped.
``snoop_data_valid_o`` is raised for taken tracker and slot answers alike,
with the state, once both beats are written.

A bit falls only in the fourth cycle after the packet that clears it started,
so the ingress also refuses a packet of the same agent and home id as the
packet in its last two pipeline stages. A refused answer is dropped whole,
never reaches the engine, and is logged by the ingress with the line of its
tracker or slot (``trk_line_i``, ``slot_line_i``), which is zero while that is
free. We check at the ingress rather than in the engine because the beats must
never be written. Link data wins over memory data in a tracker's data slot, so
an unasked packet could reach a fill or a memory write, and a free or ended
slot's entry number is stale and may already belong to another write-back.
Flushes from lane E use the same ``wb_data_*`` port, but both take their beats from the head of the
one data link buffer, which serves a single packet at a time, so the two never
meet. Snoop data naming a done-ack entry or an unused home id is dropped and
logged as a protocol error, with the entry's line from the done-ack table
(``done_ack_line_i``), which is zero while the entry is free and for an unused
id. The line is picked from a table of every home id's line and registered in
the held record, so the pick adds no logic in front of the error output. A
lone or wrong second beat is logged with the line of the flit at the head. An
absorbed flush for a slot goes to memory through its own write-back entry and
is not written to the data buffer.

A tracker counts a snoop-ack or forward-done in the cycle in which it leaves
the response link buffer, and the agent's bit falls in the next cycle. A
packet reaches the tracker three cycles after its start, when both beats are
already in the data slot. The ingress therefore also refuses a packet to a
tracker when a snoop-ack or forward-done of the same agent and home id leaves
the response buffer in the packet's start cycle, or reaches the response port
in that cycle and leaves in the next. The compare with the port feeds only
flops. For example, at an idle data link a packet whose first beat arrives in
cycle c starts in c+2, and it is refused when the agent's snoop-ack arrived in
c+2 or earlier. A snoop-ack that arrives in c+3 or c+4 leaves while the packet
is on its way, so the tracker counts the snoop-ack and logs the packet,
although the packet's beats are in the data slot (a known issue). Slots do not
look at the response link and keep such a packet (see Back-invalidation
engine).

==========================================  =========  ==============================================
Signal (at ``sph_ingress``)                 Direction  Meaning
==========================================  =========  ==============================================
``trk_data_owed_i[NUM_TRACKERS]``           in         Agents whose snoop data each tracker takes.
``trk_line_i[NUM_TRACKERS]``                in         Line of each busy tracker, zero while free.
``slot_wb_entry_i[NUM_BI_SLOTS]``           in         Write-back entry reserved by each slot.
``slot_data_owed_i[NUM_BI_SLOTS]``          in         Agents whose snoop data each slot takes.
``slot_line_i[NUM_BI_SLOTS]``               in         Line of each active slot, zero while free.
``done_ack_line_i[NUM_DONE_ACKS]``          in         Line of each done-ack entry, zero while free.
``r_stall_i``                               in         From ``r_stall_o``. No hazard search by lane R.
``snoop_data_valid_o``, ``snoop_data_o``    out        Both beats of snoop data are in the tracker's
                                                       data slot or the slot's write-back entry, or
                                                       were dropped (taken slot data not in M or O).
                                                       Refused answers are not passed on.
``snoop_slot_line_o``                       out        With ``snoop_data_valid_o``, the line of the
                                                       packet's slot when the packet started.
==========================================  =========  ==============================================

Lane R picks a woken waiter first, then the park head or the I/O bridge, then
the request link head while nothing is parked (see `Park`_ below). The
bridge's request is held on ``io_i`` until ``io_ready_o``. A speculative read
goes out for a fetch, an atomic, an I/O read and a stashed I/O write that does
not cover its whole line (``io_full`` low), under the same conditions for all of
them, and never for an upgrade or another I/O write. The stashed partial write
needs the rest of the line for its merge, as an atomic does.

A stashed write is an ``HOP_IO_WRITE`` with ``stash`` set. It looks up with
``lane_lk_o.stash`` set and ``alloc`` low, when it is new and when it is woken
alike, and ``alloc_req_o`` passes ``stash`` and ``stash_target`` to the tracker
unchanged. Requests from the link and the park carry both low. Note that a
woken waiter has no ``trk_req_t`` in lane R, only the wait record written at
its allocation, so the record keeps ``io_full`` and ``stash`` next to the op
and the line. Nothing else in lane R looks at the stash, so the lane's cycles
are those of any other request.

Lane R keeps one registered wake head, and wakes that find the head busy queue
behind it in arrival order. The queue is a ring of ``NUM_TRACKERS`` tracker
numbers with one-hot read and write pointers, so the next head is an AND-OR
select from flops. A wake that finds nothing queued goes straight to the head.
A woken waiter still looks up in the cycle after its wake, and the select of
its wait record starts at the head's flop. A tracker is queued at most once, so
the ring never overflows and a queued wake waits behind at most
``NUM_TRACKERS`` - 1 others. We used to pick the next head by round robin over
a vector of pending wakes, but its 64-way arbiter and encoder missed the clock
in front of the head. The hazard unit's own wake queue branches on a
registered flag that is set while any wake is held.

The atomic fields of a request flit are registered once, in cycle 1, and leave
on ``alloc_args_o`` with the allocation. They live nowhere else in the front
end. ``evict_event_o`` pulses in cycle 2 of every drop and flush, whether it
is absorbed or becomes a read-modify-write.

The ingress has three error sources: lane R (unused op codes, a resend without
a grant, both checked as the request is admitted), lane E (a flush whose second beat does not follow) and the snoop data
path (an answer for a done-ack entry, an unused home id or a slot that does
not owe it, a lone or wrong second beat). Each holds one event until the
error output takes it. Lane E cannot wait but logs at most every other cycle, so it goes first. Lane R and
the snoop data path hold back their next erroring flit while an event of
theirs is still held, and a snoop data packet logs at most one error. No event
is overwritten, which an assertion checks.

=====================  =========  ===================================================
Signal                 Direction  Meaning
=====================  =========  ===================================================
``retire_o``           out        ``sph_sf_pipe``. A way was retired, with its class 2
                                  event.
``alloc_args_o``       out        ``sph_ingress``. ``atomic_args_t`` of the request,
                                  valid with ``alloc_valid_o``.
``evict_event_o``      out        ``sph_ingress``. One pulse per drop or flush.
=====================  =========  ===================================================

Park
~~~~

A request that cannot take a tracker in its cycle waits in the park
(``sph_ingress_park``), a queue of ``PARK_ENTRIES`` requests (96 in the large
build, 24 in the small one) in arrival order. We decide the link head's fate
in cycle 1 from registered state, and the head can be parked in the same cycle
in which another operation takes lane R:

* straight on, when a tracker pick is ready, lane R is free, the bridge is not
  waiting and nothing is parked
* into the park's tail, when it is a resend holding a grant, or when more
  entries are free than grants are owed
* refused with retry, otherwise (a resend holding a grant is never refused)

The park head and the bridge take turns for the tracker pick. A take by either
passes the turn to the other, so a waiting bridge access has at most one
parked request ahead of it. When only one of them waits it goes in every
cycle in which a tracker pick is ready, no woken waiter is due and every bank
queue has room for the lane (see `Queue room`_), so the park adds no idle
cycle of its own. For example, with trackers 3 and 5 freeing in cycles 10 and
11 and requests A and B parked, A goes in cycle 11 and B in cycle 12, and a
request C arriving in cycle 11 joins the tail behind B.

A parked entry is ``park_req_t``: two op bits (agents send only the four home
ops below ``HOP_IO_READ``), the agent, txn, line and atomic arguments, 192 bits
in the large build. The large build's park is an ``sph_ram_1r1w`` of 96 rows,
three ``fakeregfile_128x64`` macros wide. We read the head every cycle from the
pointer it will have in the next cycle (``head_d``, which is the head or the
entry behind it when the head is taken), so a head taken in one cycle has its
successor ready in the next. The macro's read of a row written in the same
cycle is undefined, so a tail write into the row being read is passed through
a register and selected in place of the read data. This happens whenever the
park holds no entry after the cycle's take. The small build's park is in flops
and reads its head through a 24-way select.

Grants keep park entries, never trackers. ``sph_ingress_grant`` counts each
agent's refusals whose retry has left (owed grants) and its grants not yet
used by a resend (kept entries), with totals of both. A grant goes out in
every cycle in which one is owed, an entry is neither parked nor kept, and the
resend queue has room, round robin over the agents. The round robin asks from
a flag per agent that is kept in a register beside its count, and whether a
grant goes out is read from the owed total, which is non-zero exactly when
the round robin has a request. Both neighbours of every count are formed from
its flops, so the grant only picks the count's next value. The tracker pick
for lane R is formed both with and without the tracker that lane R takes in
the cycle, and the take chooses between them. A resend holding a grant
spends one kept entry whether it parks or goes straight on, and in the second
case the entry is free at once for the next owed grant. A resend holding a
grant but carrying an unused op code is dropped and logged like any other
unused op code, and lane R still reports it on ``kept_use_valid_o``, so its
entry is free at once as well. The I/O bridge never takes part in refusals or
grants.

=====================  =========  ====================================================
Signal                 Direction  Meaning
=====================  =========  ====================================================
``park_used_o``        out        ``sph_ingress``. Park entries holding a request,
                                  ``$clog2(PARK_ENTRIES + 1)`` bits.
``park_kept_o``        out        ``sph_ingress``. Park entries kept for owed grants,
                                  same width. Both are left open at the top and
                                  read by the testbench.
=====================  =========  ====================================================

Snoop filter
------------

``sph_sf_pipe`` steers every operation to its bank by the low index bits. Each
bank has one single-port RAM per way, an operation queue in arrival order
(lane eviction, lane lookup, lookup again, victim read, in that order within a
cycle) and a queue of completion writes, which go ahead of the operations. A
bank reads one set per cycle. A lookup result leaves on ``lk_rsp_o`` two cycles
after its read, and all banks share that port, so at most one lookup read
starts per cycle. An operation never reads a set while an earlier operation on
the same set is still queued ahead of it or in the bank's pipeline.

A lookup with ``alloc`` set that misses takes a way. We take an invalid way if
there is one, the lowest-numbered first, otherwise a valid way with no owner,
otherwise any valid way. A way that is busy is never taken. Among the valid
ways allowed, the bank takes the first one above the last victim it chose,
wrapping around to the lowest, so with eight ways and way 5 taken last, the
next victim among ways 2, 5 and 7 is way 7 and the one after that is way 2. A
lookup that finds no way it may take returns ``park``. The lowest way of a
mask (the hit, the free way and the victim) is found by a prefix fill, not by
the carry chain of ``x & (~x + 1)``.

A stashed I/O write looks up with ``stash`` set and ``alloc`` low. Its hit
holds the hit way as every hit does. Its miss takes an invalid way that is not
busy, chosen by the same priority as for an allocating miss, and otherwise
takes nothing. It never returns ``park`` or ``need_victim`` and never moves
the victim pointer, so a stash never waits for a way and never evicts a line.
``stash_way`` is set whenever the stash holds a way, which is then the one in
``way``, and the home id gives it back with its ``wr_i`` like any other
reservation. A stash reads its set only after every earlier operation on the
set has left the bank's pipeline, like any lookup, so a stash and an
allocating miss never take the same invalid way. With one invalid way left,
whichever of the two enters the bank queue first takes it, and the other gets
a victim or nothing.

.. list-table:: Way held by a lookup result
   :header-rows: 1
   :widths: 16 24 30 30

   * - Lookup
     - Hit
     - Miss with an invalid way free
     - Miss with no invalid way free
   * - ``alloc``
     - Hit way
     - Invalid way
     - Victim way with ``need_victim``, or none with ``park`` when every
       valid way is busy too
   * - ``stash``
     - Hit way, ``stash_way`` set
     - Invalid way, ``stash_way`` set
     - None
   * - Neither
     - Hit way
     - None
     - None

The kind of lookup does not change ``recover``, which is set on a hit of a
shared-by-all entry and on every miss in a set with a retired way. A stash
that reports ``recover`` still holds its way when it found one.

A way is busy while a home id holds a record of it. A lookup result that hits
or reserves a way sets the record of its home id. A completion write or a
release (``write`` low) clears it. A completion write with ``handoff`` set
writes the RAM as usual, but its record moves to the done-ack entry named in
``next_hid``, which gives it back later with ``write`` low. Scrub and error
repair treat a way held by a done-ack entry as not busy, because its entry is
final.

A back-invalidation slot reads its victim through ``vic_*``. The read is
queued like an eviction and reads the whole set. If the named way still holds
the victim's tag, the answer carries its corrected directory field with
``valid`` set, and the way is written invalid with good check bits. If an
eviction that was queued first has emptied the way, the answer has ``valid``
clear and nothing is written. The answer comes in the cycle after the write,
so a completion write that the requester sends after the answer lands behind
it. The record of the way stays with the requester throughout. A tag that has
a double-bit error in the named way can only have been the victim's, so the
answer then reports the line as shared by all (unless the directory field
shows an invalid entry) and the slot recovers it by broadcast.

Only the two lane operations can pass an empty bank queue and be read in the
cycle they arrive. A lookup again or a victim read is first held for a cycle
in an input register of ``sph_sf_pipe`` and then spends one cycle in the
queue. Both come from arbiters late in the cycle, and the register keeps those
arbiters out of the queue room checks, while the queue cycle keeps them out of
the RAM enables. The input register takes a new operation in the cycle its
old one enters a queue, so each port still moves one operation per cycle. For
example, a parked tracker whose lookup again is accepted in cycle N enters its
bank queue in cycle N+1 at the earliest, has its bank read in cycle N+2 and
its result on ``lk_rsp_o`` in cycle N+4. The busy masks of a bank
are sampled for its read candidate in every cycle in which the bank can start
a read, so the result-slot grant is not in the enables of the match registers.

Queue room
~~~~~~~~~~

Each bank queue holds ``OP_QUEUE_DEPTH`` (8) operations. The lane does not
know the bank of its next operation when it is granted, so every bank keeps
room for the lane operations granted in the last two cycles, four places in
all. The other places are shared by victim reads and lookups again in this
order of priority:

#. A victim read claims its place as soon as it waits in the input register.
   ``lane_ready_o`` then stays low until the bank has room for the read as
   well, and lookups again leave the place free, so the read enters no later
   than the cycle after its bank pops an operation.
#. A lookup again that has waited 16 cycles (``RELOOK_PATIENCE``) claims its
   place in the same way, behind any victim read of its bank.
#. Any other lookup again enters only if two places are still left for the
   next lane grant.

For example, with the lane granted in both of the last two cycles and no
victim read waiting, a lookup again enters a bank queue holding at most one
operation. The parked lookups of a hot set therefore cannot fill their bank
and hold the lane off, and a victim read is never shut out by them or by the
lane. The lane is held off only by its own operations, by a waiting victim
read and by a lookup again that has waited its 16 cycles.

An eviction for an idle line is a read-modify-write. The bank removes the
agent from the stored field directly. A pointer list is compacted in place,
which keeps the ascending order that ``dir_encode`` writes, so the stored
field is the same as the package encoder's for the same agents and no
decode and re-encode is needed.

Wakes
~~~~~

``wake_o[b]`` pulses one cycle after a busy record of bank ``b`` is released
(a completion write without ``handoff``, or a release), after an eviction
write in bank ``b``, and in every bank one cycle after ``slot_end_i``. A
hand-off releases nothing and wakes nothing. A lookup result has
``wake_seen`` set when its bank woke between its RAM read and the result,
which is the two cycles before the result, or three when the lookup was
replayed for an error.

Error records
~~~~~~~~~~~~~

An error record of the snoop filter classes names the faulty way's own line,
built from its corrected tag, the set and ``slice_id_i``, and its agent field
is zero. After a tag double-bit error the line reads zero and only the set and
way are given. A protocol error record of an eviction carries the eviction's
line and agent, and its way field is zero.

.. list-table:: Snoop filter ports added for back-invalidation
   :header-rows: 1
   :widths: 26 10 64

   * - Signal
     - Direction
     - Meaning
   * - ``slice_id_i``
     - in
     - Slice number (``slice_t``), stable while out of reset. It rebuilds the
       line address of error records.
   * - ``vic_valid_i``, ``vic_ready_o``, ``vic_i``
     - in
     - Victim read (``sf_victim_t``: slot home id, victim line, way). At most
       one open read per slot.
   * - ``vic_rsp_valid_o``, ``vic_rsp_o``
     - out
     - Victim answer (``sf_victim_rsp_t``), always accepted. It comes in the
       cycle after the invalidating write is in the RAM.
   * - ``slot_end_i``
     - in
     - One-cycle pulse when a slot ends. Wakes every bank.
   * - ``wr_i.handoff``, ``wr_i.next_hid``
     - in
     - The completion write passes its busy record to a done-ack entry.

A completion write that reaches a way before its victim read has written it
invalid is a design error and fires an assertion in simulation.

Snoop filter errors
~~~~~~~~~~~~~~~~~~~

Every bank read computes the syndromes of all ways of the set on raw data. A
read with any nonzero syndrome gives no result and goes into the bank's replay
queue. The replay waits until the completion writes queued ahead of it are in
the RAM, reads the set again (the capture pass), registers the syndromes and
then evaluates the held RAM output corrected (the correcting pass). The RAM
port is frozen between the capture read and the correcting pass, so the
repair writes of that pass go into the RAM in the same cycle and carry exactly
what the capture read saw.

This is how we keep the scrub rules. A way that a tracker or slot holds at the
capture read is never repaired, because its holder rewrites it whole. A write
that entered the bank before the capture read is already in the RAM when the
set is read again, and one that enters later lands after the repair. A scrub
can therefore never put back an entry older than the last write. When a
completion write cleans a way between the first read and the capture read, the
error is gone and is not logged. Ways held by done-ack entries count as not
held, since their entries are final.

The correcting pass classifies each faulty way, worst first, and repairs the
ways that are not held.

=====================================  =====  ===========================================
Fault                                  Class  Repair of a way that is not held
=====================================  =====  ===========================================
Tag double, any directory fault        2      Written as retired (tag zero, good checks)
Directory double, tag good or single   1      Written as shared-by-all with the tag
Single in tag, directory or both       0      Written back corrected
=====================================  =====  ===========================================

A held way is logged with its class and left alone. In the lookup result a
held way with a lost tag matches nothing and is not counted as retired, and a
held way with a lost directory field reads as shared-by-all. Each faulty way
gives one event, one way per cycle through the pipe's error port. The event
carries the set, the way and the way's own line rebuilt from the corrected tag,
the set and ``slice_id_i``. After a tag double error the line is zero.
``retire_o`` pulses together with the class 2 event of every way that the pass
retired, so the register block counts retired ways from it. A held way with a
lost tag gives the class 2 event without the pulse.

A victim read that finds a double error in its named way answers
shared-by-all, and the slot recovers the line by broadcast. A lost tag can
only have been the victim's, because the requester holds the way. The way is
then written invalid as usual.

Injection
~~~~~~~~~

``inj_valid_i`` stays high until the flip is applied, and ``inj_ready_o``
pulses in the cycle of the RAM write that takes it. Any write to the chosen set
and way qualifies: a completion write, an eviction update, a victim
invalidation or a repair write of the correcting pass. The init sweep is
excluded. The flip is masked to the code word bits (``TAG_CODE_W`` bits of the
tag column, all 39 of the directory column), so the unused top bits of the tag
column stay zero.

Back-invalidation engine
------------------------

When a miss finds every way of its set valid and not busy, the snoop filter
picks a victim way and reserves it for the requesting tracker. Before that way
can take the new line, every cached copy of the old line must be gone and any
dirty data must be on its way to memory. ``sph_bi_engine`` does this work in
four slots (``NUM_BI_SLOTS`` in both builds), one ``sph_bi_slot`` each, so the
requester can carry on with its own miss while the victim is recalled.

A slot goes through these steps:

#. **Reserve.** A lookup result with ``need_victim`` for a tracker takes the
   lowest free slot in the cycle of the result, provided ``slot_free_o`` was
   high in that cycle. The slot records the tracker, the victim way and the
   victim line, which is rebuilt as {victim tag, set, ``slice_id_i``}.
#. **Claim.** The slot claims the victim line at the hazard unit, just as a
   request would. If the line is busy, the requester hears ``go_refused``, gives
   the way back and parks, and the slot is free again. Otherwise the requester
   hears ``go`` and runs its miss, and the slot now owns the line.
#. **Read.** The slot issues a victim read to the snoop filter, which queues it
   behind every earlier operation on the set, returns the entry's directory
   field and writes the way invalid. At the same time the slot reserves a
   write-back entry for the line at the memory master. When the read answers,
   the requester hears ``done`` and may send its completion write to the way.
#. **Snoop.** From the directory field the slot plans at most two snoop jobs.
   They go out only once the write-back entry is held, so recalled data always
   has a place to land.
#. **Collect.** Every target answers exactly once. Only recall and recover
   targets answer with data, and their snoop data in M or O is written by the
   ingress into the slot's write-back entry (``slot_wb_entry_o``). Any other
   answer carries nothing for memory. The slot counts snoop data only from a
   recall or recover target, so a packet from a kill or kill-all target that
   reaches it is reported as unexpected and the agent still owes its
   snoop-ack. The ingress checks the slot's owed vector when a packet starts
   and passes the packet on three cycles later, so a packet can reach the
   slot after the same agent's snoop-ack was counted. The slot then reports
   it as unexpected, but its M or O data is already in the entry, and the
   slot treats the entry as written all the same.
#. **End.** Once every answer is in, the slot releases the line at the hazard
   unit, pulses ``slot_end_o`` (which wakes lookups parked in every bank) and
   cancels the write-back entry if no M or O data reached it. Ends are taken
   one per cycle because the release and cancel ports are single.

.. list-table:: Snoops planned from the victim entry
   :header-rows: 1
   :widths: 30 70

   * - Directory field
     - Snoop jobs
   * - Exact (pointers or presence vector)
     - recall to the owner, kill to the listed sharers
   * - Count mode (large build)
     - recall to the owner, kill-all to every other agent
   * - Shared-by-all
     - recover to every agent
   * - Invalid, or ``valid`` clear in the answer
     - none, the slot ends once its entry is reserved and cancels it

Evictions of the victim line that the slot absorbed before the victim read
answered are applied to the entry it read, in the same way a tracker applies
them to its lookup result before its decision. An absorbed eviction from the
owner clears the owner, and one from a listed sharer of an exact entry removes
that sharer. Kill-all and recover are not trimmed, because an agent owes its
answer from the decision that makes it a target, and the one that dropped
answers snoop-ack with I once it has its drop-ack. An owner whose flush was
absorbed in count mode therefore gets kill-all instead of recall.

.. list-table:: Slot snoops after absorbed evictions
   :header-rows: 1
   :widths: 25 40 35

   * - Entry read
     - Recall
     - Second job
   * - Exact (pointer or presence)
     - owner, unless its eviction was absorbed
     - kill to every listed sharer whose eviction was not absorbed
   * - Count mode
     - owner, unless its eviction was absorbed
     - kill-all to every agent but the recalled owner
   * - Shared-by-all
     - none
     - recover to every agent

For example, with agent 1 owning a count-mode line, a drop from agent 4
absorbed before the victim read still leaves agent 4 among the 31 kill-all
targets, and the slot ends only when all 32 answers are in. An eviction
absorbed after the victim read needs no action from the slot. Its agent's
answer still follows, and a flush's data reaches memory through the flush's
own write-back entry.

A snoop-ack, forward-done, done-ack or snoop-data naming a slot that does not
expect it is dropped and reported as a protocol error (class 3) with the
slot's line, way and the agent. A response's record reads the slot's line in
the cycle the response leaves the ingress. Snoop data reaches the slot three
cycles after the ingress started it, and by then the slot may have ended and
even been taken again, so the ingress registers the slot's line at the
packet's start and passes it along with the packet (``snoop_slot_line_o``),
and the record takes that line with ``way`` zero.

The engine offers these records to the log on two sources of its own, one for
responses and one for snoop data. The response link and the snoop data path
each bring at most one answer a cycle, so each source has at most one record a
cycle. Each record is registered and leaves the engine in the cycle after its
answer, and nothing is held. For example, a forward-done for a slot in every
cycle from N to N+7 and snoop data for a free slot in cycle N+3 give eight
response records in cycles N+1 to N+8 and the data record in cycle N+4, which
the log ranks after that cycle's response record.

Timing
~~~~~~

``go_valid_o`` follows ``claim_done_valid_i`` by one cycle, and
``done_valid_o`` follows the victim read's answer by one cycle. An eviction
absorbed in the cycle of the victim read's answer comes late, from the hazard
unit's search behind a line release of the same cycle. The slot therefore
forms the answers it owes as the entry's holders less the evictions absorbed
before (every agent for count mode and shared-by-all), and that eviction
clears its agent's bit last. Whether a recall or other snoop is still to go
is formed both with and without that eviction, and the absorb picks one. The claim,
victim read, write-back reservation and snoop job ports each serve one slot at
a time through an ``sph_engine_arb``, the same round robin the trackers use. A
refused request keeps the port, so its payload stays stable, and while it is
held that slot alone is granted. A slot keeps each of these requests
up until it is taken. The reservation port has a
register between its arbiter and the memory master, so the buffer's entry
offers never see a slot's state. A slot waits there for its entry and is left
out of the choice meanwhile, which costs a reservation one cycle. The hazard unit grants a claim after at most
``CLAIM_PRIORITY_CYCLES`` + 2 refused cycles, and an assertion checks that
bound at the claim port. With a free claim port, a victim result in cycle N
puts its claim on the port in cycle N+1 and the requester hears the outcome in
cycle N+3.

.. list-table:: Ports of ``sph_bi_engine``
   :header-rows: 1
   :widths: 34 10 56

   * - Signal
     - Direction
     - Meaning
   * - ``slice_id_i``
     - in
     - Slice number, stable while out of reset, low bits of every victim line
   * - ``lk_rsp_valid_i``, ``lk_rsp_i``
     - in
     - Lookup results (``sf_lookup_rsp_t``), the same bus the trackers see
   * - ``slot_free_o``
     - out
     - Registered. At least one slot is free in this cycle
   * - ``go_valid_o``, ``go_tracker_o``, ``go_refused_o``
     - out
     - Registered claim outcome for the requesting tracker
   * - ``done_valid_o``, ``done_tracker_o``
     - out
     - Registered. The victim way is invalid, the requester's completion write
       may go
   * - ``claim_valid_o/ready_i``, ``claim_hid_o``, ``claim_line_o``
     - out
     - Claim of the victim line at the hazard unit
   * - ``claim_done_valid_i``, ``claim_done_busy_i``, ``claim_done_hid_i``
     - in
     - Claim outcome, the cycle after the claim was accepted
   * - ``slot_release_valid_o``, ``slot_release_hid_o``
     - out
     - Registered. The slot gives its line back to the hazard unit
   * - ``vic_valid_o/ready_i``, ``vic_o``
     - out
     - Victim read (``sf_victim_t``)
   * - ``vic_rsp_valid_i``, ``vic_rsp_i``
     - in
     - Victim read answer (``sf_victim_rsp_t``), raised once the invalidating
       write is in the RAM
   * - ``slot_end_o``
     - out
     - Registered pulse when a slot ends or its claim is refused
   * - ``wb_rsv_valid_o/ready_i``, ``wb_rsv_line_o``, ``wb_rsv_entry_i``
     - out
     - Write-back entry reservation. The entry number is valid with ready
   * - ``wb_cancel_valid_o``, ``wb_cancel_entry_o``
     - out
     - Registered. The entry is freed without a write
   * - ``slot_wb_entry_o[NUM_BI_SLOTS]``
     - out
     - Packed array of ``wb_t``, the entry that each slot's dirty snoop data
       goes to
   * - ``slot_data_owed_o[NUM_BI_SLOTS]``
     - out
     - Packed array of ``agent_vec_t``, the recall and recover targets that
       still owe each slot an answer, zero until the slot holds its write-back
       entry
   * - ``slot_line_o[NUM_BI_SLOTS]``
     - out
     - Line of each slot that is not free, zero for a free slot
   * - ``snp_job_valid_o/ready_i``, ``snp_job_o``
     - out
     - Snoop job (``snp_job_t``) with the slot's home id, requester 0
   * - ``rsp_in_valid_i``, ``rsp_in_i``
     - in
     - Response link answers. Home ids that are not slots are ignored
   * - ``snoop_data_valid_i``, ``snoop_data_i``
     - in
     - Both beats of snoop data are in, with the state they carried
   * - ``absorb_valid_i``, ``absorb_i``
     - in
     - Eviction absorbed by the line's active entry
   * - ``err_valid_o[BI_ERR_SOURCES]``, ``err_o[BI_ERR_SOURCES]``
     - out
     - Registered protocol error events (``err_event_t``), index 0 for
       responses and 1 for snoop data, one cycle after the answer

The unit testbench (``dv/unit/bi``) surrounds the engine with models of the
hazard unit, the snoop filter, the memory master and the agents, and works out
the expected snoops from the entry it returns. It checks the snoop jobs, the
write-back reservation and cancel, go and done, the end of every slot, the
payload of every refused handshake and the error reports. Besides a random
phase with back-pressure on every port, it runs each directory form alone,
refused claims, evictions absorbed before and after the victim read, four busy
slots, unexpected answers and a reset in mid-traffic followed by a victim in
the first cycle after it. In a burst of 24 cycles it sends response errors
back to back over data errors and both in the same cycles, and every record of
each source must arrive in order with its agent, line, set and way.

.. list-table:: Unit testbench results
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Large build
     - Small build
   * - Seeds ``bi_mix_a``, ``bi_mix_b``, ``bi_mix_c``
     - 3 of 3 pass
     - 3 of 3 pass
   * - Slots ended (claims refused) per seed
     - about 2,300 (400)
     - about 4,150 (720)

The six runs together cover every line of ``rtl/bi``.

Memory master and data buffer
-----------------------------

The data path has three parts. The memory master (``sph_mem_axi``) holds the
read side (``sph_mem_rd``) and the write-back buffer (``sph_mem_wb``), which has
32 entries in the large build and 16 in the small one.
The data buffer (``sph_data_buf``) keeps one line slot per tracker. The
response router (``sph_rsp_router``) sends completions on the response and
data links. All line storage is in one-read one-write arrays behind
``sph_ram_1r1w``, so the data link can read a slot in the same cycle in which
AXI R writes one.

.. list-table:: Ports of ``sph_mem_axi``
   :header-rows: 1
   :widths: 32 10 58

   * - Signal
     - Direction
     - Meaning
   * - ``spec_valid_i/ready_o``, ``spec_i``
     - in
     - Cycle 2 speculative read (``mem_rd_t``). ARVALID follows in cycle 3.
       ``spec_ready_o`` depends only on registered state.
   * - ``rd_valid_i/ready_o``, ``rd_i``
     - in
     - Normal read from a tracker, always taken once out of reset.
   * - ``rd_done_valid_o``, ``rd_done_tracker_o``, ``rd_done_error_o``
     - out
     - Both beats of the tracker's read arrived, written to its slot or dropped.
   * - ``rd_drop_i[NUM_TRACKERS]``
     - in
     - Registered. Memory beats for a tracker whose flag is set in the cycle
       of the write are discarded.
   * - ``slot_wait_o[NUM_TRACKERS]``
     - out
     - Memory data is still due in the tracker's slot: a read was accepted,
       its last beat is not yet written, and ``rd_drop_i`` is low.
   * - ``rd_last_valid_o``, ``rd_last_tracker_o``
     - out
     - The last beat of a tracker's read leaves the R queue in this cycle.
       It is written into the slot unless the tracker's ``rd_drop_i`` is set,
       and then ``slot_wait_o`` of the tracker is low.
   * - ``wb_free_valid_o``, ``wb_free_entry_o``
     - out
     - Registered. An entry is offered to lane E.
   * - ``wb_alloc_valid_i``, ``wb_alloc_line_i``
     - in
     - Lane E takes the offered entry for a flush.
   * - ``wb_rsv_valid_i/ready_o``, ``wb_rsv_line_i``, ``wb_rsv_entry_o``
     - in
     - A back-invalidation slot reserves an entry for its victim line. The
       entry number is valid with ready.
   * - ``wb_cancel_valid_i``, ``wb_cancel_entry_i``
     - in
     - The reserved entry frees without a write, and leaves the read compare
       in the same cycle.
   * - ``wb_data_valid_i``, ``wb_data_entry_i``, ``wb_data_beat_i``, ``wb_data_i``
     - in
     - Beat of a flush or of snoop data for an allocated or reserved entry.
       The write is issued once beat 1 is in.
   * - ``mw_valid_i/ready_o``, ``mw_i``
     - in
     - Memory write of a tracker's data slot (``mem_wr_t``).
   * - ``mw_done_valid_o``, ``mw_done_tracker_o``, ``mw_done_entry_o``
     - out
     - The copy is in its write-back entry, which ``mw_done_entry_o`` names.
   * - ``stash_end_valid_i``, ``stash_end_entry_i``
     - in
     - The stash of the entry was declined. The entry frees once its B is in.
   * - ``wb_rd_valid_i/ready_o``, ``wb_rd_entry_i``
     - in
     - Stash fill read of a write-back entry. The grant covers both beats,
       which are read in the granted cycle and the next. ``wb_rd_ready_o``
       depends only on registered state.
   * - ``wb_rd_data_valid_o``, ``wb_rd_data_beat_o``, ``wb_rd_data_o``
     - out
     - Beat of a stash fill read, beat 0 one cycle after the grant and beat 1
       two cycles after it.
   * - ``err_valid_o``, ``err_o``
     - out
     - AXI error response, class 4 (read) or 5 (write).

.. list-table:: Ports of ``sph_rsp_router``
   :header-rows: 1
   :widths: 32 10 58

   * - Signal
     - Direction
     - Meaning
   * - ``comp_valid_i/ready_o``, ``comp_i``
     - in
     - Completion (``comp_req_t``). ``comp_ready_o`` is low before link-up,
       for an upgraded completion while its two-entry queue is full, and for
       a stash fill (``from_wb`` set) while its four-entry queue is full. Any
       other fill or atomic-old is always taken, whether or not its data is
       in the slot.
   * - ``slot_wait_i[NUM_TRACKERS]``, ``rd_last_valid_i``, ``rd_last_tracker_i``
     - in
     - From the memory master's outputs of the same names.
   * - ``fill_done_valid_o``, ``fill_done_tracker_o``
     - out
     - Registered pulse in the cycle in which beat 0 of a fill or atomic-old
       leaves on the data link. The beat-1 row of the slot was read one cycle
       earlier, so the slot may be written from this cycle on.
   * - ``wb_rd_valid_o/ready_i``, ``wb_rd_entry_o``
     - out
     - Read of a stash fill's write-back entry, to the memory master's port
       of the same name. The packet starts in the granted cycle.
   * - ``wb_rd_data_valid_i``, ``wb_rd_data_beat_i``, ``wb_rd_data_i``
     - in
     - The stash fill's beats from the write-back buffer.
   * - ``ctl_valid_i/ready_o``, ``ctl_i``
     - in
     - Retry, resend and drop-ack flits from the ingress.

Reads
~~~~~

Every tracker has at most one read, and the read uses the tracker number as
ARID. A read goes into a two-entry AR queue together with the write-back
entries of its line that are pending when it is accepted (allocated, reserved
or copied, and without their B response or cancel). A read that found none is
on AR in the next cycle if the queue was empty. A read that found some is
blocked. It stays off AR in its first cycle in the queue and leaves the queue
in that cycle for a per-tracker table, where it is parked until those entries
are done. It then passes a round-robin release stage, which puts it into the
AR queue again with a new compare. R beats of different IDs may interleave.
They are written into the tracker's slot through a two-entry R queue, one beat
per cycle, and ``rd_done`` follows the last beat.

The compare result only goes into registers, and no decision at acceptance
waits for it. This keeps the tracker arbiter in front of the normal read port
followed by little more than the compare and the AR queue's data muxes. A
normal read that cannot go into the queue in its cycle (the queue is full, or
a speculative or released read has it) is held in a register and parked in
the next cycle with its compare result. The table takes a normal read's line
from that register too. A blocked read holds up the entry behind it, and
fills the queue for the speculative port, for that one cycle.

A read compares its line with the entries that are pending when it is
accepted, and those were taken in earlier cycles. For the same-cycle case of a
flush and a request of one line, the flush takes its entry in the cycle in
which it passes the hazard unit, and the request's speculative read is offered
in the next cycle, so the read sees the entry and is blocked. In the cycle
after its take, a write-back entry looks for reads of its line among the AR
queue entries that were pushed in earlier cycles and are not blocked, because
those were compared before the entry was pending. If it finds one, it waits on AW for as many AR
handshakes as those entries leave in the queue at the end of that cycle, so
the read is on AR first. Reads accepted from that cycle on see the entry in
their own compare, and parked reads see it when they are released.

B responses are decoded into a one-hot vector before their register. A cancel
is decoded in its own cycle from the engine's registered port. The done vector
that the read side sees is the OR of the two, and it takes the entry out of
every read compare in that cycle. A parked read asks the release arbiter two
cycles after its last done event. The event clears its wait bits, and the
next cycle registers that none are left. The line of the granted read is
selected by the one-hot grant, so neither the done vector nor the wait bits
are in front of the arbiter and no index decode follows it.

Write-back buffer
~~~~~~~~~~~~~~~~~

An entry is taken in one of three ways: by lane E for a flush, by a tracker for
a copy of its data slot (``mw``), or by a back-invalidation slot as a
reservation. From the cycle after it is taken, the entry's line holds every
later read of that line, and a later entry of the same line waits for it. So
the write-backs of a line reach memory in the order in which their entries were
taken. Within one cycle a flush counts as taken before a copy or reservation.

A flush compares its line with the pending entries as it is taken. A copy or
reservation is compared in the next cycle, from the line it stored, because
the tracker arbiter in front of the side port leaves no time for the compare
in the take cycle. Its entry cannot be ready in that cycle, since its data
takes several cycles to arrive, and a flush taken in the same cycle still
counts as the older one.

The buffer is built from two modules. ``sph_mem_wb`` holds the entry table,
the entry offers, the copy engine and the buffer RAM. ``sph_mem_wb_issue`` is
the AXI write side. An entry is ready once both its beats are in, every older
entry of its line is done, and the reads of the line that were already past
their check are on AR. Readiness is taken from registers only, so an entry
behind a write of its line becomes ready in the cycle after the done event
that clears it, and the B and cancel vectors stay out of the issue pick. The
issue side picks the ready entry whose data was
complete first, from an age matrix that is written as entries fill (two fills
in one cycle go by entry number). A write that waits for an older write of its
line is not ready, so it never holds up the entries behind it. The issue side
queues the AW, reads the entry's two rows out of the RAM in AW order into a
four-beat W queue, registers each B as a one-hot done vector and turns an
error response into a write error event. It counts the writes between AW and
B and issues nothing while 16 are out, which only ever binds in the large
build.

For example, with entry 3 of line A on AXI, a second write-back of A fills
entry 7, and then write-backs of lines B and C fill entries 5 and 9. Entry 7
is not ready until the B response of entry 3, so entries 5 and 9 go to AW in
that order and entry 7 follows once entry 3 is done.

A reserved entry gets its data through ``wb_data_*`` like a flush, and its
write is issued once beat 1 is in. If the slot's victim had no dirty data, the
slot cancels the entry in the cycle in which it releases the victim line. The
cancel takes the entry out of the read compare at once and frees it in the
next cycle, and the reads and later write-backs waiting on it go on.

A slot can end on a snoop-ack while snoop data of the same agent, which the
ingress took before the snoop-ack was counted, is still on its way to the
slot. Its beats are in the entry by then, so the slot cancels an entry whose
write is complete or already on AXI. The buffer ignores a cancel of an entry
whose data is in. The write goes on and the entry frees at its B like any
other, so it is never offered while its write is open. A read of the victim
line that arrives after the slot's end waits for that write.

A flush or reservation entry takes exactly one packet from ``wb_data_*``.
Beats that name an entry whose data is already in, that is on AXI, or that
holds a copy or a stash are dropped, and so is a beat 1 for an entry that is
not in use. Such beats only come from snoop data that an agent sent against
the agent rules, for example a second agent answering a slot's recover with M
data. A second beat 1 must not mark the entry complete again, because the
entry would then go to AW twice with its ID still open, and a second packet
must not change rows that W or a stash fill may still read. The first
packet's data goes to memory, once. A cancel that takes effect also clears
the entry's complete flag, and the issue side stops counting the entry as
waiting, so a cancelled entry never reaches AW, even when a beat 1 arrives
with the cancel.

Entries are offered from registered state every cycle. Lane E is offered the
lowest free entry, and the side port the highest, where the side port serves
copies and reservations in turn when both wait. The priority encoders look
only at the entries that are free and not on offer, and an offer that is not
taken stays where it is, so the takes of the cycle only steer the last muxes
in front of the offer registers. An offered entry takes its port's line in
every cycle of the offer, taken or not, so the handshakes are off the wide
enables of the line registers. Only a pending entry's line is ever read, and
an offer is never pending. With two or more entries free, lane E can
take one entry per cycle and the side port one more. When only one entry is
free, it goes to lane E and the side port by turns: the turn passes once the
offer is taken, or once it goes unused while the other side asks for an entry.
Neither side can therefore starve the other. For example, with the buffer full
and both lane E and a slot waiting, the next two entries that free go one to
each.

A copy with ``mw_i.stash`` set marks its entry as stashed when it is taken, and
``mw_done_entry_o`` tells the tracker which entry that is. The entry is written
to memory as usual and leaves the read and write-after-write compares at its B
like any other. It is freed only once its B is in and its stash has ended,
because the stash fill reads the line from the entry. The stash ends either
with a decline, which the tracker reports on ``stash_end_valid_i``, or in the
cycle in which the fill reads the entry's beat-1 row, and either end may come
before or after the B. A marked entry is never offered. The tracker issues the
fill only after ``mw_done``, so both beats are in the entry when the fill
reads it.

The buffer RAM has one read port, which the W engine and stash fills share one
whole line at a time. The W engine reads an entry's two rows in consecutive
cycles and starts an entry only when the W queue has room for both beats, so a
fill never splits a W packet. A fill is granted both rows at once, reads them
in the granted cycle and the next, and its beats reach the router one and two
cycles after the grant. When both wait they take turns by packet, so the fill
goes first after a W packet and W goes first after a fill. After reset the
fill has the turn. For example, when the first entry after reset offers its
AW in cycle N, W waits for the port from cycle N, and a fill that asks in
cycle N as well is granted first. The router asks for
the port only in cycles in which it could start the packet, and those cycles
may keep falling on the second row of a W packet. To avoid starving the fill,
W holds off its next entry for one cycle when the router's request was refused
on the fill's turn. For example, a request refused while W reads the second
row of entry 5 is followed by a cycle in which W starts nothing. The fill is
granted in that cycle if the router asks again, and W starts its next entry
two cycles later.

The proof in ``formal/wb_stash`` checks the stash hold on a two-entry buffer.
Its top drives ``sph_mem_wb`` and ``sph_mem_wb_issue`` from free inputs and
keeps a reference of each entry's use, in which a stashed copy's entry is held
until both its B and the end of its stash are in, a reservation until its B or
a cancel that comes before its data, and every other entry until its B. It
also sends beats that no entry asked for to any entry whose B is not in, and
cancels of reservations whose data is in or on AXI. The proof is complete and
shows that every entry is held exactly as long as the reference says, that no
entry in use or with its write open is offered, that ``mw_done_entry_o`` names
the entry of the copy that just finished, that every entry goes to AW at most
once per use, and that the beats an entry asked for are always taken.

Data buffer
~~~~~~~~~~~

Each tracker owns two rows of the buffer, one per beat. Link writes (flush and
snoop data) and memory beats each write their own one-read one-write array,
and one flag per row records which of the two wrote it last, with link data
winning a tie. A read reads both arrays and takes the row from the last
writer. Memory beats are therefore never refused (``mem_wr_ready_o`` is
always high), and AXI RREADY never drops for lack of space in the buffer. The
second array costs one more line per tracker, which we accept because at 0.5
requests a cycle every R beat must be taken as it comes. A link packet for a
slot that the router has locked (``slot_locked_i``) is dropped whole. The read
port serves the router and the memory master's slot copies, alternating when
both wait, and a line read takes two cycles with beat 0 first.

Response router
~~~~~~~~~~~~~~~

Control flits and upgraded completions share the response link in turn. A
fill or atomic-old is stored by tracker in a header table and waits until its
slot holds its data. A packet reads the slot and sends the two beats on
consecutive cycles, and it starts only with two data-link credits in hand.
Packets of different trackers may leave in any order, and the two beats of one
packet are never split.

This is how memory data cuts through to the data link. A tracker issues a fill
whose data comes from memory once its read has been accepted, without waiting
for the data. The link needs the two beats back to back, but AXI may deliver
them apart, so the packet starts in the cycle in which the last memory beat is
written into the slot. The beat-0 row is read in that cycle and the beat-1 row
in the next, after its write. When the beats arrive together this means the
fill starts as soon as beat 0 is in the slot. When they arrive apart, beat 0
waits in the slot. For example, with credits in hand and an idle link, beat 1
written in cycle N gives beat 0 and ``fill_done`` in cycle N+2, and beat 1 on
the data link in cycle N+3.

That direct start is taken only while no other fill is picked and the read
port and credits are there. Otherwise the fill joins a round-robin pick among
the waiting fills whose ``slot_wait_i`` is low. A picked fill starts in the
cycle after the last beat of the packet before it was read, so the data link
sees no idle cycle while fills wait and credits are there.

The pick arbiter never sees the head of the R queue, because the head's
decode in front of a 64-way arbiter and the header RAM address is too deep
for the clock. A fill whose last beat is being written and that cannot start
directly is therefore picked in that same cycle only when the arbiter has no
other fill ready. Its first read comes a cycle later, after the write, and
from the next cycle on it is one of the arbiter's requests like any other
fill. For example, when a packet starts in cycle N and the last beat of
another fill is written in cycle N+1, the read port is busy with beat 1 in
N+1. That fill is picked in N+1 and starts in N+2, so the link stays full. If
another fill was ready in N+1, that one is picked instead and the link stays
full as well.

The header RAM goes to the direct start whenever one could start, judged
before the beat's drop flag is known, so the head of the R queue drives only
the RAM address and not its select. A pick that loads in such a cycle reads
its header in the next one. When the arbiter has nothing, the RAM address is
the head's tracker, which is the header of a pick of the fill being written.

The tracker side must keep three rules, because the router trusts
``slot_wait``:

* A fill from memory is issued no earlier than the cycle in which its read is
  accepted.
* ``rd_drop`` stays low from then until ``fill_done``. Raising it lets the fill
  go with the slot as it stands.
* A fill from link data, while a read of the tracker is still out, is issued
  with ``rd_drop`` high, so it does not wait for that read.

The router locks a slot from the cycle after it takes the fill until
``fill_done``. While it is locked, the data buffer drops every link packet for
the slot, and the tracker leaves ``rd_drop`` where it was when the fill was
taken.

At most one fill or atomic-old per tracker waits in the router, and the
tracker issues its next one only after ``fill_done``.

A stash fill (``COMP_FILL`` with ``from_wb`` set) takes its line from write-back
entry ``wb_entry`` and has no data in the slot. It goes into a four-entry queue
of its own, in the order taken, with its header and entry, and never uses the
header table, the slot lock or ``slot_wait``. Like every data packet without a
name, it takes the data link's offer of a done-ack name as it starts, and it
raises ``fill_done`` when its beat 0 leaves, as any fill does.

The head of the queue asks for the write-back buffer's read port only in a
cycle in which it could start at once. Two data-link credits must be in hand,
and no packet may have started in the cycle before, because that packet's
beat 1 comes back in the cycle in which the fill's beat 0 would. The packet
starts in the granted cycle, and its beats come back one and two cycles later
and then leave on the data link as a slot's beats do. For example, a grant in
cycle N puts beat 0 and ``fill_done`` on the link in cycle N+2 and beat 1 in
N+3. No other packet starts in the granted cycle or the next.

Stash fills and fills from slots take turns by packet. After a fill from a
slot has started while a stash fill waited, the stash fill has the turn and
asks in every cycle in which it could start. Otherwise it asks only while no
pick is held. A refused request costs the link nothing, because a pick or a
direct start can go in that cycle instead, so a waiting stash fill never keeps
another packet off the data link.

Reset
~~~~~

In reset and in the first cycle after it, the data path offers and accepts
nothing: ``spec_ready_o``, ``rd_ready_o``, ``mw_ready_o``, ``wb_rsv_ready_o``,
``wb_rd_ready_o``, ``wb_free_valid_o``, ``comp_ready_o``, ``ctl_ready_o``,
every AXI valid and ready output and every other valid output are low. Reads, flushes and
reservations offered in that first cycle are refused.

.. list-table:: New ports of ``sph_mem_axi``
   :header-rows: 1
   :widths: 32 10 58

   * - Signal
     - Direction
     - Meaning
   * - ``alloc_valid_i``, ``alloc_tracker_i``, ``alloc_op_i``, ``alloc_args_i``
     - in
     - Tracker allocation from the ingress. The arguments (``atomic_args_t``)
       are written into the tracker's row of the operand array when
       ``alloc_op_i`` is ``HOP_ATOMIC``.
   * - ``io_line_txn_o``, ``io_line_i``
     - out, in
     - Read of the bridge's written bytes (``io_line_t``) of one transaction.
       ``io_line_i`` may come straight from the bridge's storage. The index is
       registered and holds for the whole copy.

.. list-table:: New ports of ``sph_rsp_router``
   :header-rows: 1
   :widths: 32 10 58

   * - Signal
     - Direction
     - Meaning
   * - ``io_rd_valid_o``, ``io_rd_txn_o``, ``io_rd_beat_o``, ``io_rd_data_o``
     - out
     - Line of an I/O read (``COMP_IO_READ``) for bridge transaction
       ``io_rd_txn_o``, beat 0 and then beat 1 in the next cycle. There is no
       flow control, because the bridge always has room.

Modify stage
~~~~~~~~~~~~

A tracker-sourced memory write (``mem_wr_t``) copies the tracker's data slot
into a write-back entry. The copy passes through the modify stage
(``sph_mem_modify``), which sits between the write-back buffer and the data
buffer's memory-master read port. The buffer still starts one copy at a time
and raises ``mw_done`` once both beats are in its RAM. Only the contents and
the byte strobes of the beats change on the way.

* ``MODIFY_NONE`` passes the line through with ``mw.strobe``.
* ``MODIFY_ATOMIC`` applies the atomic ALU to the beat that holds the operand,
  with the arguments from the tracker's row of the operand array.
* ``MODIFY_IO`` takes the bridge's bytes of transaction ``mw.txn`` wherever
  the bridge's strobe is set and the slot's bytes elsewhere. The strobes
  written with the line are ``mw.strobe | io_line_i.strobe``.

For example, an I/O write of bytes 8 to 15 of a line that no cache owned
comes with ``mw.strobe`` all zero. The slot holds no data for it, and the
memory write carries strobes for bytes 8 to 15 only. The same write to a line
with a dirty owner comes with the recalled line in the slot and ``mw.strobe``
all ones, so memory gets the whole merged line. A write with strobes that are
not all ones therefore reaches AXI W only for I/O writes.

The stage adds five cycles to every copy, whatever its kind, so beats never
overtake each other. The bridge must keep a transaction's bytes unchanged
until its response, which comes after ``mw_done``.

Operand array
~~~~~~~~~~~~~

Atomic arguments are kept in a one-read one-write array of ``NUM_TRACKERS``
rows of ``atomic_args_t`` (135 bits) behind ``sph_ram_1r1w``. That is three
64x64 register-file macros in the large build and flops in the small one. A
row is written at allocation and read when the tracker's atomic copy starts.
The read data stays on the array output for both beats, since the next read
waits for the next copy. A row is never read and written in the same cycle,
because a tracker with a copy in progress cannot be allocated.

Atomic ALU
~~~~~~~~~~

``sph_atomic_alu`` works on one 256-bit beat. Beat ``atomic_word[3]`` holds
the operand, at 32-bit word ``atomic_word[2:0]`` of the beat. For 8 bytes the
low bit of ``atomic_word`` is ignored, so the operand never crosses a beat.
The ALU has five register stages, and every beat leaves exactly five cycles
after it enters.

=====  ============================================================
Stage  Work
=====  ============================================================
1      Input register (beat, arguments, strobes)
2      Old value selected from the beat (both 32-bit halves)
3      Four 16-bit adds, each with and without a carry in, and both
       32-bit compares
4      Pieces chained by their carries into the low and high sums
5      Result chosen and inserted
=====  ============================================================

An add wraps at the operand size, so a 4-byte add never carries into the
next word. A 4-byte compare-swap compares only the low half of ``compare``.
The unused operation code (3) writes the old value back. The old-value
select (an 8-to-1 choice of 32-bit words) has a stage of its own, and no
stage adds more than 16 bits, because synthesis at the slow corner
(``make synth``) found a 32-bit add from registers short of 2083 ps.

I/O reads in the router
~~~~~~~~~~~~~~~~~~~~~~~

A completion with ``COMP_IO_READ`` waits in the fill table and starts like a
fill, by pick or by the direct start in the cycle of its last memory beat. It
needs no data-link credits. A per-tracker flag, set when the completion is
taken, tells a start whether it needs credits, because the header is read
from its RAM only in the start cycle. The two beats go to ``io_rd_*``
instead of the data link, and ``fill_done`` is raised with beat 0 as for a
fill.

Dropped speculative reads
~~~~~~~~~~~~~~~~~~~~~~~~~

``CNT_SPEC_DROPPED`` counts in the engine, not here. Each tracker's data slot
notes whether the tracker issued a speculative read and whether that read's
data was used. It was used when a completion that carries data (fill, I/O
read data or atomic-old) is accepted while the slot holds no link data and
the slot's last read is the speculative one. Any other outcome leaves it
unused, for example a forward, a flush, recalled or recovered owner data, an
upgrade grant, or a read that met the drop flag and was read again. The
tracker reports an unused read when it lets its line go, and the array adds
the reports of the release and hand-off ports into a registered 2-bit count,
because both ports can grant in one cycle. For example, a fetch-owned that
finds the line owned elsewhere issues its speculative read in cycle 3, the
owner forwards, and the count moves by one when the tracker lets the line go,
even though the read returns later.

Protocol engine
---------------
=================================  =========================================================  =========================================================
Signal (at ``sph_tracker_array``)  Direction                                                  Meaning
=================================  =========================================================  =========================================================
``trk_free_o[NUM_TRACKERS]``       out                                                        Registered. A tracker is busy from ``alloc_valid_i``
                                   until its line is released, its answers are in and
                                   its memory read has returned.
``lk_rsp_valid_i``, ``lk_rsp_i``   in                                                         Lookup results for trackers.
``relk_*``, ``wr_*``               out                                                        To the snoop filter.
``release_valid_o``                out                                                        To the hazard unit.
``release_hid_o``
``rd_*``, ``rd_drop_o``            out                                                        To the memory master.
``comp_valid_o/ready_i``           out                                                        Completion to the requester, ``comp_req_t``. The router
``comp_o``                         reads the tracker's slot for a fill.
``snp_job_valid/ready``            internal                                                   Snoop job to ``sph_snoop``, ``snp_job_t``. A job accepted
                                   in cycle N from an idle snoop unit with a credit puts its
                                   first flit on the link in cycle N+1.
``err_valid_o[5]``, ``err_o[5]``   out                                                        Registered. Protocol error records, one source per
                                   cause (`Errors`_).
=================================  =========================================================  =========================================================


The engine holds one tracker per transaction, the shared decision logic, the
done-ack table and the snoop unit. A tracker is allocated in cycle 2 and
loads its decision at the end of cycle 5. It then runs its plan: snoop jobs,
a memory read if it still needs one, and the completion. It collects the
answers, applies absorbed evictions to its live copy of the directory entry,
and writes that entry back to the snoop filter once the outcome is final.
What happens after that write depends on the name that the requester will
acknowledge.

Note that a forwarding owner's eviction can be absorbed in the same cycle as
its forward-done. The tracker treats it as absorbed before the answer, so the
owner ends unlisted whatever state its forward-done reports.

The copy answer to an I/O read needs the same care. The owner's flush takes
the eviction lane and can be absorbed while its copy data, which came first on
the data link, is still on the way to the tracker. The flush is then set aside
as one from an agent that owes an answer, and when the copy arrives the
tracker clears the owner and writes the entry.

Done-ack entries and the hand-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The completion-ack round trip is about 2F + 4 cycles, and we do not want a
tracker to sit through it. So the message that the requester acknowledges
(the completion, or the forward snoop whose owner sends the data) names a
done-ack entry instead of the tracker whenever one is free. The name is chosen
in the cycle the message starts on its link, not when its port takes it. A
fill from memory is taken by the router as soon as its read is out, and
naming it then held an entry for the whole memory latency, so most fills found
the table empty. Now an entry is held for about 2F + 4 cycles from the send.

The table offers one entry to each link in every cycle, from the entries that
will be free in that cycle: the data link gets the lowest free entry, the
snoop link the highest when at least two are free, and the response link the
lowest of the rest when at least three are free. The offers are registered,
so a start never waits on the search. The data link's start comes late in the
cycle and can only take its own offer, so the search runs once with that entry
free and once without it, and the start picks the result. A message that has no name yet takes
its link's offer as it starts (``dat_name_send``, ``rsp_name_send`` and the
snoop unit's own send), and the tracker learns the name in that cycle. With no
offer, the message names the tracker, which keeps the line until its own
done-ack arrives. Such a tracker asks for its snoop filter write in the cycle
after that done-ack, which keeps the response decode off the write arbiter. The router keeps the name of a data packet in a register for
both beats, and a forward has a single target, so its one flit carries it.

Every later message of the transaction carries the same name. For example, a
forward whose owner turns out to have dropped its copy is followed by a fill
from the slice, and that fill carries the entry that the forward named. The
tracker issues that fill only after the owner's no-copy answer. An eviction
from the owner absorbed while the forward is unanswered never triggers a fill
on its own, because the owner may have forwarded before it evicted.

A tracker with an entry writes its snoop filter entry as soon as every snoop
answer is in, the data source is settled, any memory write it owes has its
response and the message carrying its name has started on its link. Until
that start the tracker does not know which name the requester will use, so it
waits as a tracker that names itself does. This holds for every kind of
completion, including an upgraded one, which has no fill beat to wait for. The
write carries
``handoff`` and ``next_hid``, so the way's busy record moves to the entry. Once
that write has entered its bank queue and the router has read the last beat of
the fill out of the tracker's slot (``fill_done``), the tracker requests the
hand-off. The hand-off port is registered like the release port, and the
tracker is freed right after it, or once its memory read has returned.

An eviction absorbed after the write and before the hand-off is applied by
writing the entry again with the same hand-off fields. A hand-off granted in the cycle in which the tracker absorbs an eviction is
dropped, and the tracker writes again and asks again. From the cycle of
``handoff_valid_o`` on, the hazard unit treats the line as idle for evictions,
so every eviction is applied by exactly one side.

In the large build the tracker's live entry is a presence vector while it
lists up to four sharers. Once it lists a fifth (the requester of a shared
fill at the decision, or an old owner that answers forward-done S), the entry
has entered count mode, and from the next cycle on the tracker keeps only the
count. A drop absorbed after that lowers the count, and the entry stays in
count mode until an exclusive owner is installed or the count reaches zero.
We used to switch to the count only at the first snoop filter write. A drop
absorbed between the decision and that write then left four sharers, and the
entry was written with four pointers where the specification has count mode
with a count of four, so the next writer sent kills instead of kill-all.

An entry releases the line once it has both the hand-off and the done-ack,
in either order. A done-ack that arrives early (a forward-done overtaken by
the done-ack, or a memory write still waiting for its response) is recorded
in the entry. The release takes two steps, in this order:

#. The entry gives its way back to the snoop filter (``write`` low, ``hid`` of
   the entry). This is a wake event in that bank.
#. Once that write has been accepted, the entry releases its line at the
   hazard unit (``release_valid_o``), which wakes the line's next waiter.

We give the way back first so that the next waiter's lookup never finds its
own line's way recorded busy by the entry, and so that the wake for a full
set comes no later than the line's release. Tracker writes and entry
give-backs share the write stage, and tracker and entry releases share the
release port. In both cases the two sides take turns when both are waiting.

Only the agent that owes the done-ack can end the wait. Each tracker keeps
that agent in a register loaded at allocation (the requester, or the stash
target of an I/O write), and the table copies it into the entry together with
the line when a message takes the entry's name. A done-ack from any other
agent, a done-ack to an entry that is not bound, a second done-ack, or any
other answer naming an entry is logged as a protocol error and changes
nothing. A tracker that named itself treats a done-ack from another agent the
same way. The record gives the entry's or the tracker's line, or zero while
the entry is free. For example, when agent 1's fill named a done-ack entry
and agent 1's done-ack is still on its way, a done-ack from agent 7 naming
that entry is logged with the line, and the line stays busy until agent 1's
done-ack arrives.

The table also drives each entry's line, zero while free, to the ingress
(``done_ack_line_o``), which logs snoop data naming an entry the same way.
Snoop answers, snoop data and absorbed evictions that name a back-invalidation
slot are ignored by the trackers.

Fills from memory
~~~~~~~~~~~~~~~~~

A fill whose source is memory goes to the router as soon as memory is settled
as the source (the decision is made and every answer that could change it is
in) and a read that will land in the slot is outstanding or has returned.
The router waits in the slot for the beats. A read that met ``rd_drop_o`` at
any time may have lost a beat, so the tracker waits for it to return and
issues a new read before the fill. From such a fill until its ``fill_done``,
``rd_drop_o`` of the tracker stays low.

The data source is settled in the cycle the router takes the fill, and
nothing changes it afterwards. We learned this from a failing run. An I/O read
of a line owned in M sent a copy snoop, the owner's data reached the slot and
the fill was taken while the speculative read was still out, and then the
owner wrote the line again and flushed it. The flush was absorbed by the
tracker and written into the slot in the cycle the router read beat 0, so the
bridge could get beat 0 of one version and beat 1 of the other. The same flush
behind a fill from memory would have raised ``rd_drop_o`` and let the fill go
with neither the memory beats nor the flush in the slot. A flush or snoop data
that arrives after the fill was taken is therefore dropped at the data buffer
(the flush still reaches memory through its write-back entry), and the tracker
ignores it for ``rd_drop_o``. Such a flush is always newer than the data that
the requester was promised, because the owner's copy or no-copy answer came
first.

Victim hold
~~~~~~~~~~~

A lookup result with ``need_victim`` in a cycle in which ``bi_slot_free_i``
is high takes a back-invalidation slot. The array then hands the decision
logic a plain miss, and the tracker loads that plan but holds every action
(snoop, memory read, completion, write) until the slot reports the outcome of
its claim. With go, the tracker runs the miss, and its completion write to the
reserved way waits for ``bi_done`` (the victim's way has been written
invalid). With a refusal, the tracker gives the way back and parks exactly as
a lookup with ``need_victim`` and no free slot does. Evictions absorbed while
the tracker holds count as absorbed before the decision, so a lookup after a
refusal sees them. A held miss has no snoops, or a recover broadcast when its
set has a retired way, and that broadcast also waits for go.

Ports
~~~~~

Ports added to ``sph_tracker_array`` for the done-ack table, the hand-off and
the back-invalidation engine:

=============================  =========  ===============================================================
Signal                         Direction  Meaning
=============================  =========  ===============================================================
``handoff_valid_o``            out        Registered. Tracker ``handoff_hid_o`` passes its line to done-ack
``handoff_hid_o``                         entry ``handoff_to_o`` at the hazard unit.
``handoff_to_o``
``fill_done_valid_i``          in         The router has read the last beat of tracker
``fill_done_tracker_i``                   ``fill_done_tracker_i``'s fill or atomic-old out of its slot.
``bi_job_valid_i/ready_o``     in         Snoop job of a back-invalidation slot (``snp_job_t``, ``hid`` of
``bi_job_i``                              the slot), into the snoop unit beside the tracker jobs.
``bi_slot_free_i``             in         Registered in the back-invalidation engine. A slot is free, so a
                                          lookup result with ``need_victim`` in this cycle takes it.
``bi_go_valid_i``              in         Outcome of the slot's claim for tracker ``bi_go_tracker_i``:
``bi_go_tracker_i``                       go, or with ``bi_go_refused_i`` a refusal.
``bi_go_refused_i``
``bi_done_valid_i``            in         The victim's way has been written invalid. The completion write
``bi_done_tracker_i``                     of tracker ``bi_done_tracker_i`` may go.
=============================  =========  ===============================================================

``release_valid_o`` now also carries releases of done-ack entries, ``wr_o``
carries ``handoff`` and ``next_hid``, and done-acks on ``rsp_in_i`` that name
a done-ack entry go to the table. The table module ``sph_done_ack`` has an
output ``busy_o`` (one bit per entry, named or holding a line) that the
testbench reads to report occupancy.

==============================  =========  ===============================================================
Signal                          Direction  Meaning
==============================  =========  ===============================================================
``comp_named_o``                out        With ``comp_valid_o``. The completion already carries its name
                                           (a forward named it, or an I/O read needs none).
``dat_name_valid_o``            out        Registered. Entry ``dat_name_o`` is offered to a data packet
``dat_name_o``                             that starts in this cycle.
``dat_name_send_i``             in         A data packet without a name starts now for tracker
``dat_name_tracker_i``                     ``dat_name_tracker_i``, and takes the offer if there is one.
``rsp_name_valid_o``            out        The same for an upgraded completion on the response link.
``rsp_name_o``
``rsp_name_send_i``             in
``rsp_name_tracker_i``
==============================  =========  ===============================================================

Atomics and I/O accesses in the engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Atomics and the bridge's reads and writes run in ordinary trackers. They go
through the same lookup, decision, snoop and answer collection as the fetches,
and differ only in the plan that ``sph_decide`` picks and in how the tracker
ends. An I/O request has no requesting agent. Its ``agent`` field is zero and
the decision treats it as nobody. Agent 0 is snooped like any other holder.

.. list-table:: Plans for atomics and I/O accesses
   :header-rows: 1
   :widths: 16 34 22 28

   * - Request
     - Snoops
     - Data and completion
     - Memory and snoop filter
   * - atomic
     - recall to the owner, the requester included. Kill to every sharer, the
       requester included, or kill-all to every agent but the owner in count
       mode.
     - owner's snoop data or memory, then atomic-old (``COMP_ATOMIC_OLD``,
       state I) from the slot
     - memory write with ``MODIFY_ATOMIC`` and all strobes, then the entry
       is written invalid. Done-ack as for a fill.
   * - I/O read
     - copy to the owner, if there is one
     - owner's snoop data or memory, then ``COMP_IO_READ`` with ``txn`` set to
       the bridge's index
     - the way is given back unchanged (``write`` low), or written if an
       eviction changed the entry. No done-ack.
   * - I/O write
     - kill to every sharer (kill-all in count mode). The owner gets recall
       when ``io_full`` is low and kill when it is high.
     - no completion
     - memory write with ``MODIFY_IO`` and ``txn``, then ``io_done``, then the
       entry is written invalid. No done-ack.
   * - stashed I/O write
     - as an I/O write, and a stash snoop (``SNP_STASH``) to the target alone
     - for a partial write, the owner's snoop data or memory. After an
       accept, a fill in E to the target from the write-back entry.
     - memory write as for an I/O write, with ``stash`` set and all strobes
       for a partial write, then ``io_done``, then the stash phase. The
       entry is written with the target as owner in E after an accept and
       invalid after a decline. Done-ack after an accept.

An I/O read writes its entry only when an eviction changed it. A drop that
the tracker absorbs in its deciding cycle is taken out of the loaded entry one
cycle later, so that drop also sets the write as it is absorbed. Without this,
a drop that met an I/O read's decision left the dropped agent in the stored
entry, and the next fetch-owned on the line killed an agent that held no copy.

When there is no sharer to kill, the owner's snoop becomes the first job. It
then takes the direct path and leaves in cycle 6 like the first snoop of a fetch.

The strobe of an I/O write's memory write is all ones when the slot holds the
owner's recalled data (or an absorbed flush), and zero otherwise. The data path
then writes the bridge's bytes on top of what it copies from the slot. The
choice is latched when the tracker asks for the write, and the request stays
stable while it waits for the port.

The memory write copies the tracker's slot, so a tracker whose data comes
from memory waits until its read has landed before it asks for the write. The
atomic-old may leave earlier, cut through from memory as a fill does, and both
only read the slot.

A stashed write is an I/O write with ``stash`` set in its request, and
``sph_decide`` gives it a stash phase only when its lookup holds a way for the
stash. The decision then sets ``stash_go`` (``stash`` and the result's
``stash_way``) and keeps the way (``way_valid``) even on a miss, because the
reserved invalid way is written at the end. Without a way it sets
``stash_dropped`` instead, which the array counts, and the tracker runs an
ordinary I/O write. A speculative read issued for it is then left unused.

``stash_whole`` is set when a stashed write does not cover its line
(``io_full`` low). Such a write needs the whole line for the stash fill, as an
atomic does. The owner is recalled as for any partial I/O write, and with no
owner the data source is memory, either the speculative read that lane R
issued or a read of the tracker's own, which goes on the direct path in cycle
5 like the first read of a fetch. The memory write then has every strobe set.
In this case the memory write, not a completion, takes the slot's line, so it
settles the slot and marks a speculative read as used. A stashed write of the
whole line kills the owner and reads nothing, as an unstashed one does.

``stash_with_first`` is set when the target owes no answer to the first
phase, that is, when it is neither the owner nor a listed sharer and the first
phase is not a kill-all or recover broadcast, which every agent answers. The
stash snoop then goes with the first phase. When the first phase has no job,
the decision makes the stash snoop job A, so that it takes the direct path and
leaves in cycle 6 as the owner's snoop does above. When there are other jobs,
the tracker offers it as soon as they have all been taken. Without
``stash_with_first`` the stash snoop waits until the target's first-phase
answer is in. An eviction from the target absorbed meanwhile is not enough,
because the first-phase snoop may still be on its way to the target and would
then remove the stashed copy.

Ending without a way
^^^^^^^^^^^^^^^^^^^^

Atomics and I/O accesses look up without allocation, because nothing is cached
after them. A miss then reserves no way, and the tracker skips its snoop filter
write and goes straight to the hand-off or the release. A done-ack entry that
takes such a line records that it has no way and releases the line at the
hazard unit without the give-back write. A miss in a set with a retired way is
recovered by broadcast as before, and it also ends without a write. A stashed
write is the exception, because its miss may hold an invalid way, which the
tracker always writes at the end.

Order of the last steps
^^^^^^^^^^^^^^^^^^^^^^^

A line whose data goes to memory is kept busy until it is in the write-back
buffer. So an atomic, an I/O write and a recover with dirty data run in this
order once every answer is in and the completion (if any) is accepted:

#. memory write request, and ``mw_done`` once the line is in the buffer,
#. for an I/O write, ``io_done_valid_o`` one cycle after ``mw_done``,
#. for a stashed write, the stash phase (see `Stash phase`_), which starts in
   the cycle of ``io_done_valid_o`` and never holds it back,
#. the snoop filter write, then the hand-off or the release.

For example, a partial I/O write to a line that agent 4 holds in M and agents
0 and 5 hold in S sends kill to 0 and 5 and recall to 4. Once the three
answers are in and agent 4's data is in the slot, the tracker asks for a
memory write with ``MODIFY_IO`` and all strobes. One cycle after ``mw_done``
the bridge may send BRESP, and the tracker writes the way invalid and releases
the line.

An I/O read gets no done-ack, so nothing outside the tracker tells us when the
bridge has its line. The tracker therefore keeps the line until the router
reports the fill done, and only then writes the entry and releases the line.
Were the line released when the completion is accepted, the next waiter could
start at once, and with both lines coming from memory at random latency an
agent's later fill could reach its requester before the bridge answers. The
home order would still be right, but the I/O port would see more than
``NUM_AGENTS`` requests served between its address handshake and its
response, which breaks the hammering bound.

.. list-table:: New and changed ports of ``sph_tracker_array``
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Direction
     - Meaning
   * - ``io_done_valid_o``, ``io_done_txn_o``
     - out
     - Registered. The I/O write of bridge transaction ``io_done_txn_o`` has
       no copy left and its line in the write-back buffer, so its response may
       go.
   * - ``mw_o``
     - out
     - Now carries ``modify``, ``txn`` and ``strobe`` as above.

Stash phase
^^^^^^^^^^^

The stash phase is kept in ``sph_tracker_stash``, which sits inside
``sph_tracker_plan``. It sends the stash snoop, takes the target's answer and,
once the merged line is in the write-back buffer, either sends the fill or
ends the stash.

The target's answer is taken out before ``sph_snoop_collect`` sees it. An
answer is the stash answer when it is a stash-accept or a snoop-ack from the
target, the stash snoop has been handed to the snoop unit, no stash answer
has been taken yet and the target owes no first-phase answer. Every other
answer goes to the collector as before. The last condition tells a decline
from the target's answer to a first-phase kill, which is also a snoop-ack I,
and it is exact because the stash snoop never goes before that answer is in.
A stash-accept that is not taken is logged as a protocol error.

We take the answer only after the stash snoop has been handed to the snoop
unit. The snoop reaches the link one cycle later at the earliest, so a real
answer cannot come sooner, and a stray snoop-ack from the target before then
is logged by the collector as an unexpected answer instead of ending the
stash. A snoop-ack from the target in a state other than I is still taken as
the decline, and it is also logged as a protocol error. The target answers a
stash snoop only once, so the tracker would otherwise hold the line for good.

The tracker goes from ``TRK_MEM_WRITE_WAIT`` to ``TRK_STASH`` in the cycle
after ``mw_done`` and keeps the write-back entry that ``mw_done_entry`` names.
Every first-phase answer is in by then, because the memory write waits for
them. The stash answer may come before or after ``mw_done``, and the tracker
waits in ``TRK_STASH`` until it has one.

After an accept the tracker requests the stash fill on the completion port.
It is the plan's completion with ``COMP_FILL``, state E, ``dst`` the target,
``txn`` zero, ``from_wb`` set and ``wb_entry`` the entry, and the router reads
its line from that entry, not from the tracker's slot. While the fill is
requested the live entry is loaded with the target as its exact owner, so an
eviction of the target absorbed after the fill is taken out of the entry as
any owner's is. An I/O write owes no done-ack, but after an accept
``sph_tracker_name`` expects one for the fill, which therefore takes the data
link's offer of a done-ack entry as it starts, or names the tracker, like
every fill. The stash phase ends at the fill's ``fill_done`` and, when the
fill named the tracker, once the target's done-ack is in as well. The tracker
then writes the entry (the target as owner in E) and hands the line off or
releases it as after any fill.

After a decline the tracker asks the memory master to end the stash of its
entry. The trackers' requests share one ``sph_engine_arb`` whose port is
always ready, and its grant ends the stash phase and is registered onto
``stash_end_valid_o`` and ``stash_end_entry_o``. The arbiter has no priority
requester, so ends asked for in the same cycle leave one a cycle in
round-robin order. For example, after tracker 0's own end, tracker 0 and
tracker 5 asking together end tracker 5's stash first. The live entry still
holds the outcome of the first phase, which lists nobody, so the way is then
written invalid, the hit way and a reserved miss way alike, and the line is
released.

For example, a stashed write of a whole line for agent 3 finds the line
shared by agents 3 and 5. The decision plans kill to both as job A, and
``stash_with_first`` is low because agent 3 owes an answer. Agent 3's
snoop-ack I goes to the collector as its kill answer, and only then does the
tracker offer the stash snoop. With both kills answered the tracker asks for
the memory write, and BRESP may go one cycle after ``mw_done``. Agent 3
accepts, and the tracker, by then in ``TRK_STASH``, sends the fill. After
``fill_done``, and agent 3's done-ack if the fill named the tracker, the entry
is written with agent 3 as owner in E and the line passes to the done-ack
entry or is released.

The register block counts the stash outcomes from one-cycle pulses on
``stash_accepted_o``, ``stash_declined_o`` and ``stash_dropped_o``. The first
two are the OR of the trackers' taken answers and the third comes from the
decision, each registered. Stash answers come on the one response link and
decisions one a cycle, so each pulse stands for exactly one event.

.. list-table:: Stash ports of ``sph_tracker_array``
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Direction
     - Meaning
   * - ``mw_done_entry_i``
     - in
     - With ``mw_done_valid_i``. The write-back entry that holds the copy.
   * - ``mw_o``
     - out
     - Also carries ``stash``, set for a write with ``stash_go``, so that
       its write-back entry is held until the stash ends.
   * - ``comp_o``
     - out
     - ``from_wb`` and ``wb_entry`` are set for a stash fill only.
   * - ``stash_end_valid_o``, ``stash_end_entry_o``
     - out
     - Registered. The stash of the write-back entry was declined.
   * - ``stash_accepted_o``, ``stash_declined_o``, ``stash_dropped_o``
     - out
     - Registered. One pulse per stash accepted, declined or dropped.

Errors
^^^^^^

Protocol errors from the trackers and the done-ack table carry the agent and
the line, with ``way`` zero. An answer to a free tracker or to a done-ack entry
that is not bound has no line, and its record gives line and set zero. The
done-ack table also takes every answer whose home id lies past its last entry
(``NUM_HOME_IDS`` and up), which names nothing, and logs it in the same way.
A drop or flush absorbed from an unlisted agent after the plan is logged,
including one during an atomic or I/O write, whose entry lists nobody. A
release or hand-off that meets such an eviction is asked for again.

The engine offers the log one record per cause in every cycle, on five
sources of its own, so that no record waits and none is lost. Nothing in a
tracker waits on the error path.

.. list-table:: Error sources of the engine, in the log's order
   :header-rows: 1
   :widths: 10 30 60

   * - Source
     - Cause
     - Agent
   * - 0
     - Answer that the done-ack table logs
     - Sender
   * - 1
     - Response-lane answer that a tracker logs, its stash phase included
     - Sender
   * - 2
     - Snoop data that a tracker did not expect
     - Sender
   * - 3
     - Eviction absorbed by a tracker from an unlisted agent
     - Evicting agent
   * - 4
     - Decision error
     - Requester

Each cycle brings at most one answer, one snoop-data packet, one absorbed
eviction and one decision to the trackers, so each of sources 1 to 4 has at
most one tracker with a cause. Every tracker registers its cause bits
(``trk_err_t``) together with a flag that it held a line. In the next cycle
``sph_engine_err`` ORs the bits of each cause over the trackers, picks the
line of the tracker with the cause by an AND-OR of the one-hot bits, takes
the agent from the lane, which it registered alongside, and registers the
record on its way out. A tracker that did not hold a line gives line zero. For
example, if a stray snoop-ack from agent 5 and snoop data from agent 6 both
reach tracker 3 in cycle *c*, sources 1 and 2 each give a record with tracker
3's line in cycle *c* + 2, and a second stray snoop-ack in cycle *c* + 1 gives
another record on source 1 in cycle *c* + 3.

The line is read one cycle after the cause, and it is still the cause's line.
A tracker that held a line at the cause cannot have taken another by then,
because its request register is loaded only by an allocation of a free
tracker, which shows a cycle later (``err_line_kept_a``). Snoop data reaches a
tracker three cycles after its start, and the tracker owed the agent's data at
the start, so it cannot have freed in between. The done-ack table builds its
record in the cycle the answer leaves the ingress and registers it, and that
record goes to source 0 as it is, one cycle ahead of a tracker's record for an
answer of the same cycle.

Hold time
^^^^^^^^^

An atomic whose data comes from memory does three memory steps in a row: its
read, which may wait behind a write-back of its line, and its copy into the
write-back buffer, which may wait for a free entry. Its hold on the line is
therefore up to *H* + *M*, one *M* more than the *H* of the specification's
Hold-time bounds. The specification's tracker bound covers it with its read
behind a read in flight (2\ *M*) and its write-back copy (*W*). I/O reads and
unstashed writes stay within *H*. A stashed write keeps its line through the
stash phase as well, and the specification's tracker bound has terms of its
own for that phase.

Structure
^^^^^^^^^

A tracker is built from the modules below. ``sph_tracker`` itself keeps the
lifecycle state, the request, the completion handshake and the order of the
memory write, the stash phase, the snoop filter write and the release.

========================  ==========================================================================
Module                    Contents
========================  ==========================================================================
``sph_tracker_plan``      The plan loaded from the decision (snoop jobs, completion kind and grant,
                          data source, the snooped owner, memory write) and the live copy of the
                          directory entry. Snoop answers change both here, and the answers owed
                          are counted by its ``sph_snoop_collect``. It also holds
                          ``sph_tracker_absorb`` (``u_absorb``) and ``sph_tracker_stash``
                          (``u_stash``).
``sph_tracker_absorb``    Evictions absorbed before the plan, which the decision takes out of the
                          entry it reads, and those from agents that still owe an answer. Any other
                          absorbed eviction is taken out of the live entry in its own cycle.
``sph_tracker_stash``     The stash phase: the stash snoop, the target's answer taken ahead of the
                          collector, the write-back entry named by ``mw_done``, the stash fill and
                          the end of a declined stash.
``sph_tracker_victim``    Go or refusal of the victim claim for a held miss, and the end of the
                          victim read.
``sph_tracker_slot``      Data slot and memory read state (flush seen, link data, read outstanding
                          or tainted, memory data valid, the read request and the drop flag).
``sph_tracker_name``      The done-ack name that the tracker's messages carry.
========================  ==========================================================================

Within one cycle the live entry is changed in a fixed order: the decision or
the stash fill loads it, the answers change it, and an absorbed eviction is
taken out last.
``sph_engine_release`` holds the array's snoop filter write stage, with its
arbiter and encoder, and the line release port. ``sph_engine_decide``
(``u_decide_stage``) holds the decision stage, which is ``sph_decide`` behind
the filter of the lookup results for trackers. ``sph_engine_ports`` (``u_ports``) holds the
arbiters of the other outbound ports (lookup again, hand-off, memory read and
write, snoop job, completion, stash end), the mux of each granted
tracker's request, the direct path of the decision's first job and read, and
the registers behind the hand-off, I/O-done, stash-end and stash count
outputs. ``sph_engine_err`` (``u_err``) builds the protocol error records.

Timing and arbitration
----------------------

Every unit is pipelined for one clock of 2083 ps at the ASAP7 slow corner. The
points below are the ones where the structure of the logic was chosen for
timing, and the arbitration rules that the verification relies on.

Decision in cycles 4 and 5
~~~~~~~~~~~~~~~~~~~~~~~~~~

The select of the named tracker's inputs, the directory decode, the decision
and the fan-out to every tracker do not fit in one cycle, so ``sph_decide``
splits them over cycles 4 and 5. In cycle 4 it selects the named tracker's
inputs, decodes the directory field, takes out the evictions that tracker
absorbed, works out the terms the plan is built from (the live entry, the
requester and owner bits, the other sharers, count mode and whether the
requester is alone or upgrades in place) and the plan, and registers the plan.
The inputs are picked by a one-hot vector of trackers that the snoop filter
registers beside the result. In cycle 5 the plan is only fanned out to the
trackers and loaded by the named one at the end of the cycle.

Two things can reach the tracker in cycle 4, after its inputs were selected and
before it sees the decision. An eviction absorbed in that cycle is folded into
the selected inputs exactly as the tracker counts it, and a wake of the
lookup's bank in that cycle is folded into ``wake_seen``. The absorb's match
comes late, so the terms, the plan and the first job and read flags are worked
out both with and without the eviction, and the match picks one set.

The first snoop job and the memory read of the decision do not wait for the
tracker. They are offered straight to the snoop unit and the memory master in
cycle 5 whenever the port is ready and holds no stalled grant. The job is the
priority requester of the job arbiter, and the read goes ahead of the read
port's held register. Whether there is such a job or read is registered in
cycle 4 beside the plan, so the offer leaves cycle 5 straight from flops. If
the port is busy, the tracker loads the job or read as pending and requests it
through the round robin like any other.

Every other memory read goes through one register. The read arbiter picks a
requesting tracker a cycle ahead and registers its tracker, line and one-hot
grant, so the read port's valid and payload leave from flops or from the select
of the direct read, and the memory master's write-back compares no longer sit
behind the arbiter and the 64-way (16-way) line mux. The tracker is accepted
when its read leaves the register, which may wait while the port stalls or a
direct read takes it. The held tracker and the decided one are kept out of the
next pick. Such a read leaves a cycle after its tracker asked, while the first
read of a lookup leaves in cycle 5.

=====  =====================================================================
Cycle  Step
=====  =====================================================================
0      Request flit on the link, captured in the ingress buffer
1      Lane arbitration, hazard compare, match vectors registered
2      Match reduce and insert, tracker allocation, speculative read, lookup
       into the bank
3      ARVALID of the speculative read. RAM data out, tag compare, result
       registered
4      Tracker inputs selected, directory decoded, absorbed evictions taken
       out, plan worked out and registered
5      Plan loaded into the tracker. First snoop job or memory read accepted
       on the direct path
6      First snoop flit, or ARVALID of a normal read
=====  =====================================================================

For example, a read-shared that finds another agent as owner has its lookup
result in cycle 4, its forward job accepted by the snoop unit in cycle 5 and
the forward on the snoop link in cycle 6.

Tracker paths
~~~~~~~~~~~~~

A tracker's state register feeds long logic into its live entry, its error
causes and every flag that is cleared at free. We keep these paths short in
these ways:

- Free and let-go (leaving ``TRK_RELEASE``, ``TRK_HANDOFF`` or ``TRK_DRAIN``)
  are decoded from the current state and the accepts, not from the next state.
  Assertions check that both decodes agree with the next state.
- A one-hot copy of the state (``in_state_q``) is registered with it, and the
  decodes on late paths read that copy.
- Snoop answers change the live entry only when they come from a snooped owner,
  and a tracker has none in its deciding cycle or at its victim's go, because a
  held miss plans no owner snoop. The answers therefore change only the entry
  already held, and the owner's answer is checked against the held owed vector.
  Assertions check that no tracker has a snooped owner in either cycle.
- The decision's entry goes straight into the live register. An eviction
  absorbed in the deciding cycle is taken out of it one cycle later, and every
  reader (the snoop filter write, the absorb checks and the answers) sees the
  entry with that removal applied. The entry with the eviction taken out is
  formed from the decision in the deciding cycle and registered beside the
  loaded one (its owner flag, sharers and count), so the next cycle only
  selects it, and the agent decode and removal are off the paths into
  ``live_q``. The count-mode check counts the sharers of the loaded register,
  because that removal clears at most one of them, and allows for it after the
  count, so the select is not in front of the population count.
- The victim's go comes late, from the back-invalidation engine's tracker
  index through a compare per tracker, so it is applied last. The state's next
  value and its one-hot copy are formed as if no go came, and a go in
  ``TRK_VICTIM`` then replaces them with ``TRK_RUN``. ``sph_snoop_collect``
  forms the plan a go loads (all agents or none owed, nothing counted) apart
  from the decision's load, and the go selects it just before the registers,
  so the holder count's add is not behind the go.
- ``sph_snoop_collect`` picks each owed bit from the decision and from its
  register before the load select, instead of indexing the selected vector.
  It also gives the snoop data's expectation as it is without a load, which is
  what the live entry's owner clear uses, and forms the holder count of a load
  and of the held plan apart, so the load picks last.
- The vector of agents whose snoop data a tracker takes (``trk_data_owed_o``)
  is a register of its own in ``sph_tracker_plan``, so the ingress's select of
  one tracker's vector and one agent's bit starts at flops.
- ``sph_tracker_stash`` keeps the stash target also as a one-hot vector, so
  whether the target still owes a first-phase answer is an AND and an OR of
  flops in front of the stash snoop's request. The tracker offers the stash
  snoop as its job once the plan's jobs are out, whether or not the target
  still owes, and only the request waits for that answer.
- The answers, snoop data and absorbed evictions reach the trackers with their
  home id decoded to a one-hot vector of trackers. The ingress queues each
  answer with its vector and registers one beside the snoop data, and the
  hazard unit gives the absorb's vector from its match vectors, so no tracker
  compares a home id.
- An absorbed eviction is judged by the held owed vector wherever the decision
  cannot load in the same cycle: in the answered live entry, which is only
  kept when no plan loads, and in the flags that the state machine reads past
  the decision. The decision's owed vector then reaches only the deferred
  removal and the write flag.
- A memory read is still outstanding in the cycle of its ``rd_done``, so the
  slot's readiness for a completion does not look at ``rd_done``, and the
  memory master's done reaches only the slot's own flags.

The absorb error cause is written out in the same way, so that the late answer
flags pass through only a few gates to it.

Arbiters
~~~~~~~~

``sph_rr_arb`` keeps a mask of the requesters above the last winner and grants
the lowest masked request, or the lowest request when none is masked. The
lowest set bit and the new mask both come from a prefix fill of the request
vector (``x | x << 1``, ``x | x << 2`` and so on), which takes log2(N) gate
levels where ``x & (~x + 1)`` would build a carry chain through all N bits. The
grant is the lowest set bit of the 2N-bit vector that places the masked
requests below all requests, so no select by the masked requests' OR follows
the fill. The grant is one-hot, and the index output is an OR of the set
positions. The mask
moves only in a cycle with ``update_i`` set, so its user decides which grants
count as served.

``sph_engine_arb`` shares one engine port between the 64 trackers (16 in the
small build). It has its own round robin with the same prefix fill as
``sph_rr_arb``, always over the live requests. Its grant stays one-hot up to
``accept_o``. A grant that the port does not take in its cycle is held in a
register, and while it is held the grant is that register ANDed with its
tracker's request, chosen by the last select beside the round robin's pick.
So the hold adds no logic in front of the pick. A held tracker may stop
asking, as a tracker in its release state does when it absorbs an eviction and
goes back to write its entry. The port then gets no grant in that cycle, and
the hold ends without moving the pointer. No port ever offers a grant for a
tracker that is not asking.

The pointer moves past a round-robin grant that the port takes, held or not,
and never for a priority grant, which leaves it where it was. The mask past a
held grant is formed from the held grant's flops, and the mask past a fresh
grant from the round robin's fill. The port's ``ready_i``, which is late on
most ports, only picks the mask register's next value, besides feeding the
hold and ``accept_o``.

The priority requester is the direct path described above. It asks through
``priority_valid_i`` alone and need not be among the requests, and
``index_o`` names the round robin's or the held grant only. ``pick_o`` is that
grant one-hot, and every port picks its payload with it by an AND-OR select
rather than by the index, so the encode and the decode are off the paths from
the arbiters. The ports pass the completion's vector on to the response router,
which marks the fill's tracker with it. The snoop job port
selects the direct job by its own valid, so the port's ready reaches neither
the round robin nor the index of the payload mux. The read port's arbiter has
no priority requester. Its ``ready_i`` is the load of the held read register,
so a pick waits in the arbiter while that register is full.

Both arbiters are fair in the same sense. While a requester stays asserted,
every other requester is granted at most once by the round robin, so it waits
at most N-1 round-robin grants, that is 63 for a tracker port of the large
build and 15 in the small build. Priority grants are not counted. There is at
most one per tracker decision. ``sph_engine_arb`` also checks that the
round robin always picks what a pointer moved only by its own accepted grants
would pick, so a priority grant never makes it skip a waiting tracker.

The snoop unit takes jobs from the trackers and from the back-invalidation
slots. A slot job that finds its port busy waits one cycle for its turn and then
goes ahead of the trackers, so neither source waits for more than one job of
the other while the queue has space. Both readies depend only on registers. A slot job is
held until it is taken, so on its turn it is still offered, and the turn flop
alone holds the trackers off. The slot arbiter therefore stays out of the
tracker job path, which runs from the snoop unit's ready through the decision's
direct job to the head register.

=====================  =========================  ====================================
Arbiter                Requesters                 Longest wait of an asserted request
=====================  =========================  ====================================
``sph_rr_arb``         N                          N-1 grants
``sph_engine_arb``     trackers (64 or 16)        63 or 15 round-robin grants
``sph_snoop``          trackers, slots            one job of the other source
=====================  =========================  ====================================

Shared blocks
~~~~~~~~~~~~~

``sph_fifo`` keeps its head entry in an output register, so ``data_o`` leaves
from a flop and the consumer's path has no read mux in it. The head is refilled
from the entry behind it, or from the pushed data when that entry arrives in the
same cycle. An empty FIFO's head takes the input in every cycle, pushed or not,
so the push, which is often a late handshake, does not select the head's input.
``data_o`` has no meaning while the FIFO is empty.

A FIFO pointer wraps at ``DEPTH - 1``, and a FIFO or RAM whose depth is not a
power of two reads its array through a compare of the address with each index.
No address can then read past the end of the array.

``dir_encode`` places sharer *a* in pointer slot *p* when exactly *p* sharers
lie below *a*. Those ranks come from saturating prefix counts of the sharer
vector (three bits are enough, since at most four pointers are written), so no
pointer is carried from agent to agent. The loop form it replaced is kept as
``dir_encode_serial`` for simulation, and the engine checks that both agree on
every snoop filter write it makes.

``sph_secded_enc`` and ``sph_secded_dec`` build their check-bit masks and the
table of single-error syndromes as constants at elaboration. Each check bit is
the XOR of the data bits its mask selects, and the correction compares the
syndrome with the constant position of each data bit. A SAT comparison showed
the logic equal to the loops it replaced for every data width from 4 to 32
bits, and Verilator no longer unrolls the loops once per decoder.

Synthesis results
~~~~~~~~~~~~~~~~~

``make synth`` synthesizes both builds at the slow corner, and ``make elab``
reads the same sources and finds no latch, combinational loop, undriven or
multiply driven net in either build. The slack before and after repair, the
worst paths and the revision they were measured on are kept with the
synthesis and layout settings (Synthesis and layout, "Worst paths before
repair"), so that one table is kept up to date.

The register block and the I/O bridge had positive slack before repair in
both builds when they were added (register block +32.8 ps large and
+166.8 ps small, bridge +452.7 ps and +330.1 ps), and neither was among the
worst paths. To get there we took logic out of the paths that start late:

* The register block registers error events as they arrive and decodes them
  afterwards. Before, the field masking and the corrected-error count sat in
  front of the input flops.
* The error log picks the record of each entry by the entry's distance from
  the write pointer and by the free entries, both from flops, and writes every
  free entry (Register block, "Error log"). Before, every rank was added to the
  write pointer first, and the write enables that fan out to all 67 bits of a
  record waited for those adders.
* ``SF_SINGLE_COUNT`` and ``OVERFLOW`` keep the carry out of their low bits
  (four bits with eleven error sources) in a flop and add it to the high bits
  one cycle later, so the saturating adds are no longer behind the class
  decode and the log's counts. Software sees the same values in the same
  cycles as before.
* The bridge decides whether an access is supported when it accepts the
  address, so the span adder is no longer on the path from the entry states
  through allocation into the error record.

Note that the figures before repair depend on more than the RTL of the path
itself. A second run of the same sources gives the same figures, but any change
in any unit reshuffles its area recovery, and unrelated paths then move by up
to about 150 ps. An estimate of a few tens of picoseconds is therefore no
margin, and a path that misses before repair needs an RTL change in its unit
before the layout can be expected to close.

I/O bridge
----------

``sph_io_bridge`` is the AXI4 slave for I/O masters. It turns every supported
access into one home transaction on the access's line (``HOP_IO_READ`` or
``HOP_IO_WRITE``) and offers it to lane R of the ingress, where it takes a
free tracker on its turn against the park head (see `Park`_). It is never
refused or granted. An access that is
not supported never reaches the home. It gets SLVERR and an error event.

Accesses live in ``IO_TXNS`` (4) transaction entries, and the entry number is
the ``txn`` of the home request. Refused accesses take an entry too, because
their responses must keep their place in the ID order. AW and AR each have one
holding register in front of the entries. An address is accepted into its
holding register whenever that register is empty or is being emptied, and it
moves into the lowest free entry from there. When both registers hold an
address, the older one goes first, and an AW goes ahead of an AR accepted in
the same cycle. The entries are therefore allocated in acceptance order. The
holding registers, the support check and this choice sit in
``sph_io_bridge_addr``, which hands the bridge one address a cycle whenever
an entry is free.

Entries
~~~~~~~

=================  ===========================================================================
State              Meaning
=================  ===========================================================================
``TXN_FREE``       Unused.
``TXN_GATHER``     A write taking its W beats. W beats go to the oldest write in this state,
                   so they follow AW order. ``s_axi_wready_o`` is high while one exists.
``TXN_QUEUED``     Waiting to be offered to the home, until its issue wait vector is clear.
``TXN_HOME``       Offered or accepted by the ingress. A read leaves with beat 1 of its line on
                   ``rd_*``, a write with ``done_valid_i``.
``TXN_RESPOND``    Waiting for its turn on R or B. A refused read enters here at allocation,
                   and a refused write after its last W beat.
=================  ===========================================================================

An entry frees in the cycle its last R beat or its B moves into the output
register, so the entry can be reused while that response still waits for
ready.

Each entry keeps two wait vectors over the other entries, computed once at
allocation from the entries that are older by construction:

- The issue wait holds every entry that still has a home transaction pending on
  the same line, and for a write also every write of the same ID whose done has
  not arrived. A bit clears when that entry's read data (beat 1) or done
  arrives. Refused entries neither wait nor are waited for.
- The order wait holds every live entry of the same kind (read or write) and
  the same ID. A bit clears when that entry frees.

An entry is offered to the home only with a clear issue wait, and responds only
with a clear order wait. This gives the bridge's three ordering rules: one home
transaction per line, same-ID writes issued one after the other (each after the
previous one's done), and R and B in order per ID. There is no order between
IDs, and the issue and response arbiters are round robin. For example, with
writes A (ID 2, line L) and B (ID 2, line M) and a read C (ID 5, line L)
accepted in that order, B is not offered until A's done has arrived, C is not
offered until A's done either, and C can return its data before B's response
goes out.

Data and responses
~~~~~~~~~~~~~~~~~~

Each entry has a 64-byte line buffer with a strobe bit per byte. The buffers
are flops rather than a RAM, because the data path reads a whole line
combinationally through ``line_txn_i`` and ``line_o`` during its merge. A W
beat writes the bytes whose strobe is set and whose lane lies inside the beat
(a narrow beat uses only the lanes of its own address), and sets their strobe
bits. The strobes are cleared when the write's entry is allocated. A write is
offered only after its last W beat, with ``io_full`` set when all 64 strobe bits
are set, and its buffer does not change until the entry frees.

Read data arrives on ``rd_*`` as two beats (beat 0 first) into the entry's
buffer, and is always accepted. R returns one access at a time, so the beats of
two accesses never interleave. Each R beat carries the 32-byte half of the line
that holds the beat's address, so a narrow beat is on its own byte lanes.
Refused reads return all ``ARLEN`` + 1 beats with zero data and SLVERR, and
refused writes take all ``AWLEN`` + 1 W beats before their SLVERR.

An access is supported when its size is at most 32 bytes, its burst is INCR or
it is a single beat, and every byte from the start address to the end of its
last beat lies in the start address's line. With beats of *B* bytes
(2 to the power ``AxSIZE``) and the start address taken within the line, that
is the start rounded down to a multiple of *B*, plus (``AxLEN`` + 1) times *B*,
at most 64. For example, four 8-byte beats from offset 36 cover bytes 36 to 63
and are supported, and the same burst from offset 40 is refused. A refused access raises ``err_valid_o`` for one cycle at allocation
with class ``ERR_IO_UNSUPPORTED``, the line of its start address and that line's
set, and way and agent zero.

A write can carry a stash hint on ``s_axi_awuser_i``. ``sph_io_bridge_addr``
takes the hint together with ``stash_enable_i`` (``CTRL.STASH_EN``) at the AW
handshake, and the enable is never looked at again, so clearing it later does
not touch a write whose address is already in. The support check and the
target's range check are made in the same cycle, and two flops hand the
result to the allocation:

* a supported write whose hint names an agent below ``NUM_AGENTS`` keeps
  ``stash`` and the target in its entry, and they leave on ``req_o.stash`` and
  ``req_o.stash_target``
* a supported write whose target is outside the build (8 to 31 in the small
  build) raises one class 6 event at allocation, exactly as a refused access
  does, and then runs without its stash and gets OKAY
* a refused write drops its hint and raises only its own class 6 event

Reads carry no hint. The stash changes none of the bridge's order rules, and a
stashed write leaves its entry on its done like any other write.

.. list-table:: Latencies
   :header-rows: 1
   :widths: 60 40

   * - From
     - To
   * - AR handshake in cycle 0, entry free
     - ``req_valid_o`` in cycle 3 (RVALID of a refused read in cycle 3)
   * - Last W beat in cycle 0, no wait
     - ``req_valid_o`` in cycle 2
   * - Read beat 1 on ``rd_*`` in cycle 0, order wait clear
     - First RVALID in cycle 2
   * - ``done_valid_i`` in cycle 0, order wait clear
     - BVALID in cycle 2

All AXI outputs, ``req_*`` and ``err_*`` come from flops, and no ready depends
combinationally on a valid. The three ready outputs are low while
``link_up_i`` is low, which covers reset and the snoop filter's init sweep.
``line_o`` is the only combinational output.

.. list-table:: Ports to the other units
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Meaning
   * - ``req_valid_o``, ``req_ready_i``, ``req_o``
     - out
     - Home transaction (``trk_req_t``) to the ingress ``io_*`` port. Held
       until ready, also when the ingress refuses it for lack of a tracker.
   * - ``rd_valid_i``, ``rd_txn_i``, ``rd_beat_i``, ``rd_data_i``
     - in
     - Line of an I/O read from the response router, beat 0 then beat 1.
   * - ``done_valid_i``, ``done_txn_i``
     - in
     - An I/O write's response may go, from the engine.
   * - ``line_txn_i``, ``line_o``
     - in, out
     - Written bytes of a transaction (``io_line_t``), read by the data path.
   * - ``stash_enable_i``
     - in
     - ``CTRL.STASH_EN``, sampled with each AW handshake
   * - ``err_valid_o``, ``err_o``
     - out
     - Unsupported access or stash target outside the build
       (``err_event_t``).

Register block
--------------

``sph_regs`` holds the registers of the APB port, the error log, the
interrupt and the injection request for the snoop filter. It runs on the
synchronized reset like every other unit. The register offsets, fields and
reset values are named in ``sph_regs_pkg``, and ``sw/sph_regs.h`` gives
software the same map.

An APB transfer completes in its access phase. ``apb_pready_o`` is the
block's reset input itself, so it is low exactly while the block is in reset
and high from the first cycle after. The read data and the error response are
decoded from the address in every cycle in which the transfer is open (its
setup phase, and any cycle of its access phase spent in reset) and are
registered, so a read returns the registers as they stood in the cycle
before its access phase ended. In every other cycle the two response flops are
cleared, and ``apb_prdata_o`` and ``apb_pslverr_o`` come straight from them,
so no path runs from an APB input to an APB output. The error flop is gated
only by the block's reset, which keeps ``apb_pslverr_o`` low in reset. The
response flops have no reset, which lets an access that waited through the
end of a reset answer in the first cycle after it. Writes take effect at the end of the access phase, so the
setup phase of the next transfer already sees them.

Error events, retire pulses and counter events are registered on entry,
because their sources are spread over the slice. They reach the log, the
interrupt causes and the counters one cycle after they are seen at the
block's ports. Software cannot see that cycle.

.. list-table:: Ports of ``sph_regs``
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Direction
     - Meaning
   * - ``apb_*``
     - in, out
     - APB4 slave, as on ``sph_top``. ``apb_pprot_i`` and ``apb_paddr_i``
       bits 1:0 are not used.
   * - ``init_done_i``
     - in
     - ``link_up``, read directly as ``STATUS.INIT_DONE``
   * - ``retire_i``
     - in
     - One pulse per retired snoop filter way
   * - ``err_valid_i``, ``err_i``
     - in
     - One ``err_event_t`` per source (``NUM_ERR_SOURCES``, 11), packed in
       the order of the error log's sources. No ready.
   * - ``event_i``
     - in
     - ``perf_event_t``, one bit per event counter per cycle
   * - ``spec_enable_o``
     - out
     - ``CTRL.SPEC_READ_EN``
   * - ``stash_enable_o``
     - out
     - ``CTRL.STASH_EN``, to the I/O bridge
   * - ``inj_valid_o``, ``inj_ready_i``, ``inj_o``
     - out, in, out
     - Injection request, ``sf_inject_t``. Valid is ``INJECT_CTRL.ARM``.
   * - ``irq_o``
     - out
     - Registered interrupt, low in reset

Error log
~~~~~~~~~

``sph_err_log`` is a FIFO of 8 records in flops that takes up to one record
per source in a cycle. A unit whose error causes can meet in one cycle has a
source for each cause, so the top level has eleven sources:

.. list-table:: Error log sources, in source order
   :header-rows: 1
   :widths: 15 35 50

   * - Index
     - Unit
     - Source
   * - 0
     - Ingress
     - Lanes R and E and the snoop data path, one event at a time
   * - 1
     - Snoop filter
     - ECC errors (classes 0 to 2) and drops or flushes from unlisted agents
       (class 3)
   * - 2 to 6
     - Engine
     - Done-ack table, answer (snoop-ack, forward-done and any other
       response-lane error of a tracker), tracker snoop data, eviction
       absorbed by a tracker, decision
   * - 7
     - Memory master
     - AXI error responses (classes 4 and 5)
   * - 8, 9
     - Back-invalidation engine
     - Answer, snoop data
   * - 10
     - I/O bridge
     - Unsupported accesses and stash targets (class 6)

The records of one cycle are ranked in source order and written to
consecutive entries from the write pointer. Records that find no free entry
are counted, and that count goes into ``OVERFLOW`` and raises
``LOG_OVERFLOW``. A pop removes the head that software read, and the records
of its own cycle do not use the entry it frees. That keeps the APB decode out
of the paths into the overflow count. For example, with 6 records in the log
and events from the ingress, the snoop filter and the engine's answer source
in the cycle of a pop, the ingress and snoop filter records are kept, the
engine's is lost, ``OVERFLOW`` goes up by one and the log holds 7 records
afterwards. When all eleven sources fire into an empty log, sources 0 to 7
are kept and ``OVERFLOW`` goes up by three.

The ranks are thermometer codes, in which bit *k* is set when more than *k*
of the sources below offer a record. Each source adds one gate to the chain
that builds them, where binary ranks would each need an adder. The log keeps
its write pointer one-hot and its free entries as a thermometer code, so the
record of an entry is picked by AND-OR terms of the ranks and of flop
outputs. Every free entry is written in every cycle, with zero where no
record goes to it, so the write enables that fan out to every bit of a record
come from flops as well. The offered total is counted apart from the ranks.
``OVERFLOW`` is kept in the log. Its losses and the sums with its low bits
are prepared from the flops for every offered count, and the count picks one
of them.

Each record is the ``err_event_t`` of its event, with ``way`` cleared outside
the snoop filter classes and ``agent`` cleared outside protocol errors as it is
registered. ``ERR_REC0`` to ``ERR_REC2`` show the head entry and read zero
while the log is empty.

Counts and clears
~~~~~~~~~~~~~~~~~

``SF_SINGLE_COUNT`` adds the class 0 events of each cycle and stops at
0xFFFF_FFFF. The class 0 events are counted as the events are registered, so
the 32-bit add starts from a flop. ``RETIRED_WAYS`` and ``OVERFLOW`` stop at 0xFFFF. The eleven
event counters wrap. A clear never loses an event of its own cycle: the count
restarts from that cycle's events, and an ``INT_STATUS`` bit that is written
with 1 in the cycle in which its class fires stays set. The clears only
select between the full sum and that cycle's events, because they arrive
late from the APB inputs. ``irq_o`` is
registered from the next values of ``INT_STATUS`` and ``INT_ENABLE``, so it
changes in the same cycle as the registers that software reads.

The event counters sit in one block from 0x080, one word per field of
``perf_event_t``, and the low offset bits index them. The three stash counters
(0x0A0 to 0x0A8) take the last three fields and count like the others. We round
the block up to 16 words so that the index stays a plain bit field, and the
five words from 0x0AC to 0x0BC are unlisted. ``CTRL.STASH_EN`` (bit 2) resets
to 1 and drives ``stash_enable_o``, so ``CTRL`` reads 0x0000_0005 after
reset.

Injection
~~~~~~~~~

``INJECT_CTRL.ARM`` drives ``inj_valid_o``, and ``inj_o`` carries the set,
the way and the two masks as ``{directory mask, tag mask}``. Tag mask bits
above the tag code word (``SF_TAG_W`` + 7 bits) are cleared on the way out,
and they read back as written. The snoop filter requires the request to hold
until ``inj_ready_i``, so while ARM is set the block ignores writes to
``INJECT_CTRL`` and the four mask registers. ARM clears in the cycle of
``inj_ready_i``. The ``WAY`` fields have ``WAY_W`` bits, so bit 19 of
``INJECT_CTRL`` and of ``ERR_REC0`` reads zero in the small build.

Details of the built units
--------------------------

The following points refine the tables above.

* The ingress raises ``spec_valid`` only together with ``spec_ready``, so a
  speculative read is never held. It writes flush beats into a tracker's slot
  through the data buffer's link port (``link_wr_*``).
* A refusal counts towards a resend grant only once its retry has left the
  ingress, so a grant never goes out on the response link ahead of its retry.
* The engine registers ``release_valid_o``. A release granted in the cycle in
  which its tracker absorbs an eviction is dropped, and the tracker writes the
  entry again, because the hazard unit's absorb target depends on the release
  in the same cycle. A tracker that absorbs an eviction while the port holds
  its grant stops asking and gets no grant, so its line is released only when
  it asks again after the rewrite.
