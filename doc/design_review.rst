Design review
=============

The plan was reviewed twice by engineers who had no part in it, and every fault
they could show with a failing case is listed below with its fix and the test
or run that covers it. Rows 1 to 26 come from the first review and rows 27 to
32 from the second, whose fixes are the protocol decisions that the interface
specification states. Rows 33 to 36 come from the review of the tracker
hand-off to the done-ack table, rows 37 to 41 from the review of naming
done-ack entries at send and of the deeper write-back buffer, and rows 42 to
46 from the review of the park, which holds requests that find no tracker
instead of refusing them. Rows 47 to 53 come from the review of stashing I/O
writes into a named agent. The protocol model and the SF pipeline model are the
two Murphi models run by ``make model``.

Tests are named as they are run. A top-level test runs on both builds unless
the table says large build, a unit testbench goes by the name of its runs in
``make test`` (``unit_sf``), and a proof set by its name in ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A request takes way W of a full set as its victim while a request or
       eviction for W's line has already passed the hazard unit as if that
       line were idle. Two entries then run on one line, one snoop filter
       write erases the other, and an agent is left in M untracked or is
       granted M without data.
     - serious
     - The victim's slot claims the victim line at the hazard unit like a
       request and reads its live entry behind every earlier operation on the
       set. If the line is busy, the request gives the way back and waits.
       The request's completion write waits for the slot's read.
     - ``victim_under_load``, ``victim_dirty_waiting_request``, SF pipeline
       model, ``unit_bi`` and ``unit_engine`` (refused claims)
   * - 2
     - A fetch-shared issues its speculative read, and then the owner's flush
       is absorbed before any snoop goes out. The live state now has no
       owner, so the fill carries memory data older than the flush.
     - serious
     - Absorbed flush data always becomes the tracker's source, and all memory
       data for that tracker is dropped.
     - ``race_flush_during_spec_read``, ``race_evict_before_lookup`` (flush
       rounds)
   * - 3
     - A kill-all reaches a non-holder after its transaction has ended and the
       agent has since taken a copy, so it kills that copy and answers a
       reused tracker. A forward overtaken by its target's drop-ack lands on
       the target's next copy in the same way.
     - serious
     - Every snoop is answered exactly once. An eviction-pending agent holds
       its answer until its drop-ack. The line stays busy until every answer
       is in, and a count-mode requester still gets its completion after
       exactly count holder answers.
     - protocol model, ``race_snoop_overtaken_by_drop_ack``,
       ``race_snoop_with_pending_request``, ``race_late_snoop_next_copy`` (a
       forward, and in the large build a kill-all to a non-holder, answered
       after the target asks for the line again)
   * - 4
     - While a tracker waits for the owner's forward-done, an unsnooped
       sharer (or the requester before its done-ack) evicts and the eviction
       is counted as an answer. The tracker frees early, or the sharer stays
       listed and count mode is entered with a phantom sharer that makes the
       next writer hang.
     - serious
     - An absorbed eviction counts as an answer only from an agent that owes
       the tracker one. Any other absorbed eviction edits the live state.
     - ``race_unsnooped_sharer_drop`` (pointer mode, and count mode in the
       large build), ``race_forward_then_evict``, protocol model,
       ``unit_engine`` (requester drop before its write)
   * - 5
     - An agent holding a line in M sends an atomic to it. The slice does not
       snoop the requester, runs the operation on stale memory data, and the
       requester's later flush overwrites the result.
     - serious
     - Atomics recall every copy, the requester's own included.
     - ``atomic_by_holder`` (requester in S, E, M or O), ``atomic_counter``
       (exact totals with loads and stores on the counter lines)
   * - 6
     - Four victims with slow dirty owners fill the back-invalidation slots.
       A later lookup parks for a slot, but slots end without a snoop filter
       write, so nothing wakes it and its line hangs. A lookup waiting for a
       set with every way busy loses its wakeup the same way.
     - serious
     - A parked lookup wakes on a completion write in its bank or on a slot
       ending, and a wake that came between its read and its parking counts.
     - SF pipeline model, ``unit_engine`` (park and look up again), ``unit_sf``
       (parking in a full set with ``wake_seen``, per-bank wakes),
       ``victim_all_slots_busy``, ``victim_all_ways_busy``
   * - 7
     - A lookup corrects a single-bit error and writes the entry back after a
       newer completion write to that way, bringing back the old owner.
     - serious
     - Correction writes go only to ways that were not busy at the read, and
       are dropped if a write to that way has entered the bank since.
     - SF pipeline model, ``unit_sf`` (scrub only in ways not busy at the read,
       a way written between read and scrub), ``sf_error_recovery`` (single-bit
       round)
   * - 8
     - The slice is reset while its partners run. Credited links have no
       ready, so flits sent during reset are captured or lost, credits double
       after init, and stale AXI responses reach reused IDs.
     - serious
     - ``link_up_o`` stays low until init is done, both sides count credits
       from zero when it rises, and every partner is reset with the slice.
       APB works during the init sweep.
     - ``reset_mid_traffic``, including a transfer offered in the first cycle
       after reset and the first access after link-up,
       ``reset_mid_traffic_apb`` (APB during the init sweep),
       ``io_reset_mid_traffic``
   * - 9
     - A tracker is held about 106 + 2F cycles (F being the one-way fabric
       delay), so 64 trackers sustain 0.5 requests per cycle only for small F.
     - serious
     - The targets state the hold time and the measurement conditions. If the
       target is missed, the next step is to free the tracker before its
       done-ack.
     - ``throughput_uniform`` (large build, at least 0.5 requests per cycle
       with no retry), reporting trackers in use, and its run ``drop_backlog_a``,
       a soak seed that reached 0.498 before drops could pass a flush's second
       beat in the eviction lane.
   * - 10
     - Cycle 1 held arbitration, the whole CAM search, its reduction and the
       wait-list append, about 23 gate levels, so the speculative read would
       leave in cycle 4.
     - serious
     - Compares are registered in cycle 1, and the reduction and insert
       happen in cycle 2 with a bypass compare, so ARVALID is in cycle 3.
     - ``latency_idle``, synthesis timing (``make synth``)
   * - 11
     - Cycle 4 held syndrome decode, correction, directory decode and the
       decision, and cycle 5 a 68-way arbiter, so the first snoop would
       leave in cycle 8.
     - serious
     - The hit way is selected in cycle 3, the decision is taken on raw data
       in cycle 4 with a replay on any syndrome, and the first snoop or read
       takes a direct path into the snoop unit and the AR queue.
     - ``latency_idle``, synthesis timing (``make synth``)
   * - 12
     - The eviction stream was not budgeted. With write-back entries held
       about 105 cycles, 16 entries carry at most 0.15 flushes per cycle,
       and drops load the request link as well.
     - serious
     - The budget has lines for flushes (13 of 16 entries busy) and for the
       request link (0.875 flits per cycle) under the stated mix.
     - ``throughput_uniform`` runs the stated mix with every fill evicting and
       reports write-back entries in use, and ``unit_mem`` (buffer full, then
       drained)
   * - 13
     - A single-port data buffer needs a read for the data link and a write
       from AXI in the same cycle, so the data link falls to half rate.
     - serious
     - The data buffer and the write-back buffer are one-read one-write
       arrays, and beat 0 is stored when AXI delivers the beats apart.
     - ``throughput_uniform`` with read data interleaved across IDs,
       ``unit_mem`` (fill rate)
   * - 14
     - Forward-done did not say whether the old owner kept ownership.
     - minor
     - It reports O, or S after E.
     - protocol model, ``random_mix``
   * - 15
     - A new request could take a freed line ahead of the line's waiter.
     - minor
     - The oldest waiter becomes active in the cycle the line frees.
     - ``hammer_one_line``, ``unit_hazard``
   * - 16
     - I/O write order per ID holds only inside one slice.
     - minor
     - Ordering across slices is documented as the I/O interconnect's job.
     - none, a documented limit
   * - 17
     - The lookup that finds a tag double-bit error could serve the lost line
       from memory.
     - minor
     - That lookup is also resolved by recover.
     - ``tag_error_found_by_miss`` (the miss that reads the damaged way
       recovers, for the lost line and for a line never cached),
       ``sf_error_recovery`` (tag double-bit round: later misses in the set
       recover), ``unit_sf`` (lost tag armed during init)
   * - 18
     - An eviction absorbed during recovery and acknowledged only at
       completion deadlocks with the agent's held recover answer.
     - minor
     - Absorbed evictions are acknowledged at once.
     - ``recover_crosses_eviction``, protocol model
   * - 19
     - An upgrader's own recover answer removes its copy.
     - minor
     - The upgrade is then served as fetch-owned.
     - ``recover_pending_writer`` (the upgrader gets a fill in M)
   * - 20
     - The I/O bridge was outside the resend-grant round robin and could
       starve.
     - minor
     - It took part in the round robin. Row 42 replaced this fix, and the
       bridge now takes a free tracker on its turn against the park's head.
     - ``park_io_bridge_loop``, ``io_hammer_one_line``, ``io_random_mix``,
       ``unit_ingress`` (bridge turns against a full park)
   * - 21
     - A tag double-bit error in a busy way would be retired and then
       restored by the tracker's completion write.
     - minor
     - Errors in busy ways are logged only.
     - ``unit_sf`` (errors in busy ways logged only)
   * - 22
     - An error log holding only the first and last records loses errors
       between reads.
     - minor
     - The log is a queue with an overflow count.
     - ``error_log_overflow``
   * - 23
     - The macro map and the entry width were not stated.
     - minor
     - A way is two 39-bit code words in 2048x39 macros, 32 of them in the
       small build.
     - synthesis of both builds (``make synth``), place and route of the small
       build (``make pnr``)
   * - 24
     - Broadcasts go to 32 agents, not 31.
     - minor
     - Answer counts use the real number of targets.
     - ``count_mode_overflow``, ``victim_count_mode`` (large build)
   * - 25
     - Several I/O transactions on one line would break the hammering bound.
     - minor
     - The bridge holds at most one transaction per line.
     - ``io_hammer_one_line``, ``unit_io`` (one transaction per line)
   * - 26
     - Several units exceed about 600 lines of logic.
     - minor
     - Likely splits are named in the plan.
     - none, code structure
   * - 27
     - A back-invalidated line keeps its entry until the requester's
       completion write, so it still hits. An upgrade for it that runs after
       the slot has killed the upgrader's copy is granted without data.
     - serious
     - The slot writes the victim way invalid right after reading it, the
       requester's completion write waits for that write, and the way stays
       reserved throughout.
     - ``victim_races_upgrade``, ``victim_under_load``, SF pipeline model,
       ``unit_sf`` (victim read and the later completion write)
   * - 28
     - An owner forwards and then evicts, and its eviction reaches the slice
       before its forward-done. The eviction was taken as a no-copy answer,
       so the slice sent a second completion, and the late forward-done left
       a stale owner.
     - serious
     - The eviction is acknowledged at once, but the data source is chosen
       only by the agent's own answer. Forward-done means the slice sends no
       data, and snoop-ack with I means the slice supplies it. The agent ends
       unlisted either way.
     - ``race_flush_overtakes_forward_done``,
       ``race_evict_vs_forward_shared``, ``race_evict_vs_forward_owned``,
       ``race_flush_vs_snoop``, protocol model
   * - 29
     - Evictions absorbed by a tracker before its lookup returned had no
       state to edit and were lost. A sharer that had left stayed counted,
       and the next counted writer waited for an answer that never came.
     - serious
     - Evictions absorbed between the hazard insert and the decision are
       recorded and applied to the lookup result.
     - ``race_evict_before_lookup``, protocol model, ``unit_engine`` (absorb
       before decision)
   * - 30
     - An owner in O that wants to store had no request to send, because an
       upgrade was defined only from S.
     - serious
     - Upgrade is legal from S or O. From the recorded owner only the other
       copies are killed, the requester is never snooped, and it gets
       upgraded without data.
     - ``upgrade_from_owner``, protocol model, ``unit_engine`` (upgrade from
       the recorded owner)
   * - 31
     - Dirty data returned by a recover broadcast was handed to a fetch-shared
       as a clean E fill, so it was lost when that agent dropped the line
       without data.
     - serious
     - When recover returns owner data for a request that does not end in M,
       the slice writes that data to memory before the line is released.
     - ``recover_dirty_to_memory``
   * - 32
     - A resend grant overtakes the retry it answers. The agent, holding no
       retry, ignored the grant, so the request never went out again and a
       tracker stayed reserved forever.
     - serious
     - Agents count and keep grants whichever arrives first, and resend only
       while holding both a retry and a grant.
     - ``resend_before_retry``, ``retry_resend``, protocol model
   * - 33
     - A forwarded line's done-ack goes to the old tracker number. Entries
       were reserved when the router accepted a completion, which a forward
       never passes, so the line never hands off, and the done-ack reaches the
       tracker's next request and releases that line before its fill arrives.
     - serious
     - The entry is reserved when the completion or the forward snoop is
       issued, and that message names it. Without a free entry the message
       names the tracker, which then waits for the done-ack itself.
     - ``hammer_fetch_owned``, ``forward_done_ack_table_full``, ``unit_engine``
       (table full)
   * - 34
     - The done-ack arrives long before the hand-off (a flush absorbed across a
       forward waits about 100 cycles for its write response). Releasing the
       line at the done-ack lets the next request read the old entry while the
       first transaction is still active, so two agents end in M.
     - serious
     - The entry records an early done-ack, and the line is released only
       when the done-ack is in and the tracker has handed off.
     - ``writeback_crosses_forward_slow_bresp``, ``unit_engine`` (done-ack
       before the hand-off)
   * - 35
     - A lookup parked on a full set is never woken, because its ways leave
       the busy records at the done-acks, long after the completion writes
       that used to wake it.
     - serious
     - Every release of a busy record in a bank is a wake event for that bank.
     - ``done_ack_ways_then_miss``, ``unit_sf`` (per-bank wakes)
   * - 36
     - The tracker frees while its fill is stalled on data-link credits, and
       the next user of its data slot overwrites the line before it leaves.
     - serious
     - The hand-off waits until the router has read the fill's last beat.
     - ``fills_stalled_on_credits``, ``unit_mem`` (fill-done with credits
       withheld)
   * - 37
     - A forward names entry E1. The owner's flush crossed the forward and was
       absorbed, the owner answers without a copy, and the fill from the slice
       names a fresh entry E2, so E1 is never acknowledged. In a variant the
       owner forwarded and then evicted, the eviction overtakes its
       forward-done, and a fill sent on the eviction alone gives the requester
       a second completion.
     - serious
     - One name per transaction. A fill that replaces a forward goes out only
       after the owner's answer without a copy, and it carries the forward's
       name.
     - ``forward_name_kept`` (both variants),
       ``race_flush_overtakes_forward_done``, ``race_forward_then_evict``,
       ``forward_done_ack_table_full``, ``done_ack`` proof set (one name per
       message, ``make formal``)
   * - 38
     - A back-invalidation slot reserves write-back entry X and recalls the
       owner, whose flush crossed the recall. The owner answers without a
       copy, X never gets data or a write response and stays in the address
       compare, and the next read of the victim line waits for ever. A recover
       that finds no owner does the same.
     - serious
     - A reserved entry that gets no data is released at the slot's end with
       no AXI write and leaves the compare in that cycle.
     - ``victim_reserved_entry_unused``, ``victim_writeback_crosses_recall``
   * - 39
     - An upgrade's grant is taken by the router but waits for response-link
       credits. The tracker writes its entry, has no fill beat to wait for,
       hands off and is reused, and the grant then names the reused tracker,
       whose done-ack releases the new line early.
     - serious
     - A tracker learns its name only when its completion starts on its link,
       and it writes its entry and hands off only after that, for every kind
       of completion.
     - ``upgrade_grant_credits_withheld``, ``unit_engine`` (upgrades named at
       the response link's start), ``done_ack`` proof set (``make formal``).
       The top-level test does not reach a full table when the grant starts
       (listed in the known issues).
   * - 40
     - A flush and a read of the same idle line pass pipeline cycle 1
       together. The read's registered compare is empty, its speculative read
       reaches AXI at once, and the write waits behind queued writes, so the
       read returns stale data.
     - serious
     - No read reaches AXI while an earlier flush of its line is unanswered,
       including one that passed the hazard unit in the same cycle.
     - ``same_cycle_writeback_and_read``, and the memory run of the SF pipeline
       model (``sf_pipe_memory``)
   * - 41
     - At 0.5 requests a cycle the AXI read-data channel and the outbound data
       link are both exactly full, so any idle cycle while fills wait misses
       the target.
     - minor
     - The router starts a picked fill right after the packet before it, and
       memory beats have their own array in the data buffer, so RREADY never
       drops for lack of space.
     - ``throughput_uniform`` (large build)
   * - 42
     - The I/O bridge is refused under load and joins the grant round robin.
       A park entry that frees is kept for its grant, but the bridge then
       takes a tracker straight from its input and never writes the entry.
       Each such access leaks one entry, and once all are kept every request
       from an agent is refused for ever.
     - serious
     - The bridge takes no part in retries and grants. It is never refused or
       granted, holds its access at the request lane and takes a free tracker
       on its turn against the park's head. This replaces the fix of row 20.
     - ``park_io_bridge_loop`` (I/O reads and writes in a loop with the
       trackers and the park full, the kept count back to zero at the end)
   * - 43
     - Four requests per agent exactly fill 64 trackers and 64 park entries.
       Trackers that outlive their completion push the count over, one grant
       is owed, and from then on every freed entry goes to grants and every
       new request is refused, so the retry collapse returns at four per
       agent. The response link, which then carries a retry, a grant and a
       drop-ack per request, was not budgeted.
     - serious
     - The park has 96 entries in the large build and 24 in the small one.
       The throughput run at four per agent fails on any retry, and a run
       at eight per agent is reported with its retries and both link loads.
     - ``throughput_uniform`` (large build, no retry allowed),
       ``throughput_overload`` (large build)
   * - 44
     - A grant is sent only when a park entry frees. A resend that goes
       straight to a tracker leaves its kept entry free without a freeing
       event, and if the park then stays empty an owed grant is never sent,
       so that agent's request waits for ever.
     - serious
     - A grant goes out whenever one is owed and an entry is neither holding a
       request nor kept.
     - ``park_grant_after_drain`` (more refusals than park entries, resends
       straight to free trackers, every grant sent)
   * - 45
     - With one request parked, the tail write and the read-ahead of the next
       head hit one row of the one-read one-write array, and the head read
       returns the old request, so one request is served twice and another
       is lost.
     - serious
     - A request written into the row that is being read ahead is passed
       through to the head.
     - ``park_one_entry_read_ahead`` (requests kept at the park's edge, each
       served once and checked by the reference model)
   * - 46
     - The request lane logs a resend without a grant as a protocol error,
       but a resend that leaves the park has already spent its grant. The
       specification also still said that a resent request always gets a
       tracker.
     - serious
     - The check moves to park admission, and the specification's retry
       rules and its table of meeting operations describe the park.
     - ``protocol_errors``, ``park_resend_parks`` (resends that park with and
       without a grant), ``park_stray_resend_refused``
   * - 47
     - Agent T is a listed sharer of line A and drops it. A stashed I/O write
       to A sends T a kill, which the fabric delays. T's drop is absorbed and
       counted, every copy is gone, and the stash snoop goes out. The drop-ack
       and then the stash snoop reach T, T accepts, takes the fill in E and
       stores to it, and the old kill then arrives and removes the dirty
       line. The directory lists T as owner while T is in I. In count mode a
       late kill-all makes T answer as a holder, and the count is off by one.
     - serious
     - The stash snoop goes with the first phase only when that phase sends
       the target nothing. Otherwise it waits for the target's own
       first-phase answer. The fill waits for every first-phase answer and
       for the merged line in the write-back buffer.
     - ``stash_evict_crossing_kill``, ``stash_count_mode`` (large build),
       protocol model (``protocol_stash``, and a variant that sends the stash
       snoop with a listed target's kill fails at once)
   * - 48
     - The write response of a stashed write returns before the target's
       accept (snoop credits withheld, slow fabric). The write-back entry is
       freed as if the stash were over, a flush of line Z takes it, and the
       accepted fill then sends Z's data to T as line A.
     - serious
     - The entry is marked stash-pending when the write's line enters it, and
       it is freed only when its B response is in and the stash has ended
       (decline, drop or the fill's second read).
     - ``stash_bresp_before_accept``, ``unit_mem`` (release rule and its
       assertion)
   * - 49
     - The plan gave the stash 2F + 4 cycles of line busy time, but snoop
       issue, answer, fill start, fill flight and done-ack take about
       4F + 8 (24 at F = 4).
     - minor
     - The figure was corrected. The hold-time bound gains *S* + *D* +
       3\ *A* for a stashed write.
     - tracker check in every stash test, ``stash_latency_idle`` (stash
       snoop cycle, cycles from AW to the first fill beat and to BRESP)
   * - 50
     - A stashed full-line write to an uncached line at an idle slice has no
       first-phase snoop, so its first snoop (the stash snoop) came after the
       merge at about cycle 10, past the 6-cycle bound.
     - minor
     - With nothing sent to the target in the first phase, the stash snoop
       goes out with the decision on the direct path.
     - ``stash_latency_idle``
   * - 51
     - T's fetch of line A was refused and waits for its resend grant. Under
       the first wording of the agent rule T could accept, and then either
       resend a fetch for a line it owns or drop the resend and leave a kept
       park entry unused.
     - minor
     - Agent rule 10 declines while any request for the line is not yet
       completed, a refused one included.
     - ``stash_target_refused``, protocol model (``protocol_stash_park``)
   * - 52
     - Clearing ``CTRL.STASH_EN`` in mid-stash, if the enable were sampled at
       the stash phase, would leave a stash-pending write-back entry waiting
       for a fill that never goes.
     - minor
     - The enable is sampled once, at the AW handshake, and a stash that
       holds a way runs to its end.
     - ``stash_enable_cleared``, ``unit_io``
   * - 53
     - The router commits to a stash fill while AXI W holds the write-back
       array's read port, and the data link idles for up to two cycles.
     - minor
     - A stash fill starts only when the read port is granted for both beats.
     - ``throughput_stash_mix`` (data-link idle cycles reported),
       ``unit_mem``


The review of the park also replaced the claim that a freed tracker is taken by
a parked request in the next cycle at the latest. A woken request or the
bridge's turn may take the request lane first, and the lane waits while a
snoop filter bank has no room for its lookup, so the rule is that the park adds
no idle cycle of its own. ``park_arrival_order`` measures the longest run of
cycles with requests parked and a tracker free.
