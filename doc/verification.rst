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
evictions, beyond which the transaction is counted as unchecked). For the same
reason an entry whose sharer count passed four only between the completion and
the end of its transaction may be stored in either form.

A second line of the model checks the rest of the protocol: a transaction may
only start on a line once the previous one could have ended, and an eviction
must come from an agent that the directory lists.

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

Entries in the shared-by-all and retired forms are counted and skipped,
because they only follow injected errors.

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
* Memory writes of a line carry data that the slice took in on its data link
  (flush or snoop-data), in the order it took it in. Superseded versions may
  be skipped. This check is off for tests that use atomics or the I/O bridge,
  whose writes carry new data.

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
     - Throughput-like traffic with the outbound data credits withheld in
       bursts of 20 to 120 cycles. Every fill is checked by the model.
   * - ``own_evict_overtakes_done_ack``
     - The requester evicts its line (drop, flush, and flush after a forward)
       while its own done-ack is held, early and 30 cycles later. A later
       writer must snoop nobody.

``throughput_uniform`` now also prints the mean and peak of trackers in use
(from ``trk_free_o`` of the tracker array), done-ack entries named and not yet
acknowledged (from the links), and write-back entries in use (allocations at
the memory master's ``wb_alloc`` and ``mw`` ports, frees at B).

Results
-------

Run on the tree of 18:17 with Verilator, each run alone on a lightly loaded
machine. Times are wall-clock seconds of the simulation, without the build
(about 5 minutes small and 10 to 15 minutes large).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Run
     - Small
     - Large
     - Result
   * - ``victim_under_load`` ``two_sets_a``
     - 5
     - 15
     - small passes, large fails (see below)
   * - ``victim_dirty_waiting_request`` ``directed_a``
     - 2
     - 6
     - pass
   * - ``victim_races_upgrade`` ``directed_a``
     - 1
     - 5
     - pass
   * - ``victim_count_mode`` ``directed_a``
     - no run
     - 4
     - pass
   * - ``victim_writeback_crosses_recall`` ``directed_a``
     - 1
     - 6
     - pass
   * - ``victim_all_slots_busy`` ``directed_a``
     - 2
     - 5
     - pass
   * - ``victim_all_ways_busy`` ``directed_a``
     - 1
     - 5
     - pass
   * - ``hammer_fetch_owned`` ``all_agents_f4``
     - 3
     - 20
     - pass
   * - ``forward_done_ack_table_full`` ``directed_a``
     - 1
     - 3
     - pass
   * - ``writeback_crosses_forward_slow_bresp`` ``directed_a``
     - 2
     - 7
     - pass
   * - ``done_ack_ways_then_miss`` ``directed_a``
     - 1
     - 3
     - pass
   * - ``fills_stalled_on_credits`` ``bursts_a``
     - 2
     - 16
     - pass
   * - ``own_evict_overtakes_done_ack`` ``directed_a``
     - 1
     - 7
     - pass
   * - Runs at slices 1 to 3 (six runs)
     - 2 to 9
     - 15 to 34
     - pass
   * - ``throughput_uniform`` ``uniform_a``
     - no run
     - 39
     - fails, 0.473 requests a cycle

The large ``victim_under_load`` run stops at a reference-model error on a
slot's kill-all for a line that the model records as having four sharers and
possibly a fifth. With five sharers the entry is in count mode, so the model's
uncertainty is the likely cause.

``throughput_uniform`` measured 0.473 requests a cycle against 0.5. Trackers
in use were 58.0 on average (64 peak), done-ack entries named and not yet
acknowledged 1.4 (6 peak of 16), and write-back entries 13.3 (16 peak of 16).
Only 1021 of 3781 fills and forwards in the window named a done-ack entry, so
most trackers still wait for the done-ack themselves. The run stays in
``dv/known_failures.txt``.

Deliberate test bugs
--------------------

These are deliberate test bugs, applied only to a copy of the tree and never
part of the design.

``dv/test_bugs.tsv`` lists one-line bugs that we plant in a copy of the tree
(``make test-bugs``, or ``BUG=B01 dv/bin/mutants bugs`` for one row) to show
that the testbench checks catch them. The copy is built with the design's own
assertion macros compiled out, because the snoop-filter bank's encoder
assertion and the snoop unit's target assertion otherwise stop the run first.
A row passes when its test fails with a message matching its last column.

.. list-table:: Test bug results (small build)
   :header-rows: 1
   :widths: 8 44 28 20

   * - Row
     - Bug
     - Test
     - Caught by
   * - B01
     - A dropped sharer is not cleared from the directory
     - random mix, pool of 4
     - home model, at the next completion (a kill to the stale sharer)
   * - B03
     - A dropped owner is not cleared
     - random mix, pool of 4
     - home model, at the next completion (a forward to the old owner)
   * - B06
     - The decision tests "other owner or alone" where the design tests
       "other owner and alone"
     - random mix, pool of 4
     - done-ack entry hold bound (an entry held past its 229 cycles)
   * - B07
     - Same bug as B01
     - unsnooped sharer drop
     - quiet-point check: the entry still lists the sharer that dropped

   * - B05
     - The pointer decoder reads one pointer more than the entry holds
       (large build)
     - hammer one line
     - home model, at the first completion (a kill to an agent the entry
       does not list)

The same bug as B01 is missed by the directed tests of an eviction before a
lookup and of a snoop overtaken by its drop-ack, because in those the drop
reaches an idle line, whose read-modify-write in the snoop-filter bank does
not use the package function that B01 changes. B02 (a count-mode drop that
does not lower the count) and B04 (count mode entered at four sharers) are
missed by the large random mix and by hammering one line. Both runs were
identical to the unchanged design, snoop for snoop, so neither test reaches
those package lines. Their rows name the count-mode overflow test, which fails
on the tree we tested before any bug is planted (the write completes after no
holder answers), so they stay unproven until that test passes.
