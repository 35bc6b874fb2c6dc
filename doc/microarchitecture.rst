Microarchitecture
=================

The slice is built from the units below. Every unit runs on ``clk_i`` and the
synchronized active-low reset, and every struct named here is declared in
``sph_pkg``. A cycle number refers to the request pipeline, where cycle 0 is the
cycle in which a request flit is on the request link.

.. code-block:: text

   request link ──► sph_ingress ──► sph_hazard ──► sph_sf_pipe ──► sph_tracker_array ──► sph_snoop ──► snoop link
   data link in ──►     │  lane E       │ wake          │ lookup rsp        │   │    │
   response in  ──►     │               │               │                   │   │    └─► sph_rsp_router ──► response / data out
                        ├── write-backs, spec reads ──► sph_mem_axi ◄───────┘   │              ▲
                        └── snoop and flush data ─────► sph_data_buf ◄──────────┴──────────────┘

Units
-----

===============  ============================================================================================
Unit             Modules
===============  ============================================================================================
Front end        ``sph_ingress``, ``sph_hazard`` and their submodules
Snoop filter     ``sph_sf_pipe``, ``sph_sf_bank``, ``sph_secded_enc``, ``sph_secded_dec``, ``sph_ram_sp``
Protocol engine  ``sph_tracker_array``, ``sph_tracker``, ``sph_decide``, ``sph_snoop``, ``sph_snoop_collect``
Data path        ``sph_mem_axi``, ``sph_data_buf``, ``sph_rsp_router``, ``sph_ram_1r1w``
Shared           ``sph_fifo``, ``sph_rr_arb``, ``sph_rst_sync``, ``sph_top``
===============  ============================================================================================

``sph_snoop`` sits inside ``sph_tracker_array``, and each tracker has its own
``sph_snoop_collect`` for the answers it is owed, so the snoop link passes
through the array's ports.

Handshakes
----------

A port pair named ``*_valid`` and ``*_ready`` transfers when both are high, and
the payload holds while valid waits. A port with only ``*_valid`` is always
accepted, and its receiver is sized so that it never has to refuse. ``link_up``
is the snoop filter's init-done flag, registered, and every unit clears its link
credit counters while it is low.

Front end and snoop filter
--------------------------

The request lane (lane R) carries new requests, resends, woken requests and I/O
bridge requests. The eviction lane (lane E) carries drops from the request link
and flushes from the data link. Each lane presents at most one operation to the
snoop filter per cycle, in cycle 2, in the order in which it passed the hazard
unit, the eviction lane first when both pass in one cycle.

=====================================  ============================================================  ==================================================================
Signal (at ``sph_sf_pipe``) Direction  Meaning
=====================================  ============================================================  ==================================================================
``lane_ready_o``                       out                                                           Registered. High when every bank queue can take two more
                                       operations, so both lanes may start an operation in cycle 1.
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
``wake_o[SF_BANKS]``                   out                                                           Pulse when a completion write enters a bank (or a slot ends).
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

==========================  ============================================================  =============================================================
Signal (at ``sph_hazard``)  Direction                                                     Meaning
==========================  ============================================================  =============================================================
``release_valid_i``         in                                                            Home id ``release_hid_i`` gives up its line. The engine only
``release_hid_i``           releases after its completion write was accepted. The oldest
                            waiter on the line becomes active in the same cycle.
``wake_valid_o``            out                                                           A waiter became active. Lane R issues its lookup ahead of new
``wake_hid_o``              requests.
==========================  ============================================================  =============================================================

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
``io_valid_i/ready_o``, ``io_i`` in   I/O bridge request (``trk_req_t``), tied off until the
                                      bridge is built.
``ctl_valid_o/ready_i``               out                                                         Retry, resend and drop-ack flits to the response router.
``ctl_o``
====================================  ==========================================================  ==========================================================

Memory master and data buffer
-----------------------------

=====================================  ========================================================  =========================================================
Signal (at ``sph_mem_axi``)            Direction                                                 Meaning
=====================================  ========================================================  =========================================================
``spec_valid_i``, ``spec_i``           in                                                        Cycle 2 speculative read, ``mem_rd_t``. ``spec_ready_o``
``spec_ready_o``                       is combinational (the registered AR slot is free), and
                                       ARVALID follows in cycle 3.
``rd_valid_i/ready_o``, ``rd_i``       in                                                        Normal read from a tracker. ARVALID follows in the next
                                       cycle when the AR slot is free.
``rd_done_valid_o``                    out                                                       Both beats of the tracker's read arrived, whether they
``rd_done_tracker_o``                  were written to its slot or dropped.
``rd_done_error_o``
``rd_drop_i[NUM_TRACKERS]``            in                                                        Registered. The data buffer discards memory beats for a
                                       tracker whose flag is set at the cycle of the write.
``wb_free_valid_o``                    out                                                       Registered: a write-back entry is free, and
``wb_free_entry_o``                    ``wb_free_entry_o`` names it.
``wb_alloc_valid_i``                   in                                                        Cycle 1: lane E takes that entry for ``wb_alloc_line_i``.
``wb_alloc_line_i``                    From the next cycle every read of the line waits for its
                                       write response.
``wb_data_valid_i``, ``wb_data_*`` in  Beat of a flush for an allocated entry. The write is
                                       issued once beat 1 is in.
``mw_valid_i/ready_o``, ``mw_i``       in                                                        Memory write of a tracker's data slot (``mem_wr_t``);
``mw_done_valid_o``                    done when the copy is in a write-back entry.
``mw_done_tracker_o``
``err_valid_o``, ``err_o``             out                                                       AXI error response.
=====================================  ========================================================  =========================================================

The data buffer has one line slot per tracker in a one-read one-write array. It
takes link writes from the front end (always accepted, and never for the same
slot as a memory write in flight), memory writes from the memory master
(backpressured), line reads from the response router and line reads from the
memory master for tracker-sourced writes.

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
=================================  =========================================================  =========================================================

Latency path
------------

=====  ================================================================================
Cycle  Step
=====  ================================================================================
0      Request flit on the link, captured in the ingress buffer
1      Lane arbitration from the registered head, CAM compare, match vectors registered
2      Match reduce and insert, tracker allocation, speculative read into the AR slot,
       lookup into the bank (RAM address registered)
3      ARVALID. RAM data out, tag compare, hit-way select, syndromes, result registered
4      Directory decode and decision in ``sph_decide``, registered into the tracker
5      First snoop job or memory read accepted from the decided tracker
6      First snoop flit or ARVALID of a normal read
=====  ================================================================================

Details of the built units
--------------------------

The following points refine the tables above.

* The hazard unit has R and E search ports driven by the ingress in cycle 1,
  and a claim port for the back-invalidation slots. A claim uses the R port in
  a cycle in which lane R is not searching, and is tied off until that engine
  is built.
* The ingress raises ``spec_valid`` only together with ``spec_ready``, so a
  speculative read is never held. It writes flush beats into a tracker's slot
  through the data buffer's link port (``link_wr_*``).
* A refusal counts towards a resend grant only once its retry has left the
  ingress, so a grant never goes out on the response link ahead of its retry.
* ``sph_sf_pipe`` has three more port groups: ``lk_rsp_hit_reserved_o`` (a hit
  in a way that another home id holds as a victim), ``slot_end_i`` (wakes every
  bank when a back-invalidation slot ends) and ``inj_*`` (error injection into
  the next write of one entry). The last two are tied off until their units
  are built. ``wake_o`` pulses one cycle after a completion write or release of
  the bank is accepted and after every eviction write-back. Only one lookup
  result leaves the pipeline per cycle.
* A busy-way record is cleared when its home id's write is accepted. The
  busy mask of a lookup is sampled in the cycle of its RAM read, so a lookup
  reading in the cycle of that acceptance still sees the way as busy, and a
  later lookup of the set waits behind the write by ordering rule 1.
* The memory master always accepts normal reads, holds reads and
  speculative reads in a two-entry AR queue, and compares every read with the
  write-back entries itself. A read of a line with a pending write-back is
  parked until that write's B response, and a write-back of a line with a read
  in flight waits for the read's AR handshake, so a read and a write of one
  line are never open on AXI together.
* Memory data is written into the data buffer and read out for the fill, with
  no cut-through to the data link.
* The engine registers ``release_valid_o``. A release granted in the cycle in
  which its tracker absorbs an eviction is dropped, and the tracker writes the
  entry again, because the hazard unit's absorb target depends on the release
  in the same cycle.
