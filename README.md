# Sandpoint-HN

Sandpoint-HN is a directory home-node slice for a coherent many-core die,
written in SystemVerilog. It puts every access to its lines into one order,
keeps a SECDED-protected snoop filter of which caching agents hold each line,
keeps up to 64 transactions in flight and forwards owned lines directly from
cache to cache. Agents attach over four credited packet links (request, snoop,
response, data), memory sits behind an AXI4 master, and I/O masters and
software have an AXI4 slave and an APB4 port.

```
  request ──► ingress ─► hazard CAM ─► snoop-filter banks ─► decision ─► trackers ─► snoop issue ──► snoop
  data in ──►  lanes R/E   wait lists    lookup, victim, ECC     │          │  done-ack table  │
  response ─►     │            ▲ claim        ▲ victim read      │          │                  └─► response router ──► response, data out
                  │            └── back-invalidation slots ◄─────┘          │                         ▲
                  ├── flushes, speculative reads ──► memory AXI master ◄────┘ (write-back buffer)      │
                  └── snoop and flush data ────────► data buffer ◄──────────────────────────────────────┘
  AXI slave ──► I/O bridge ──► lane R        written bytes ──► memory master (atomic ALU, line merge)
  APB ──► registers, error log, interrupt ◄── error and counter events of every unit; injection ──► snoop filter
```

Two builds come from one source set:

| Build | Agents | Trackers | Snoop filter | Directory entry | File list |
|---|---|---|---|---|---|
| Large | 32 | 64 | 4096 sets x 16 ways, 4 banks | owner, four sharer pointers or a sharer count | `rtl/sph_large.f` |
| Small | 8 | 16 | 4096 sets x 8 ways, 2 banks | owner and an 8-bit presence vector | `rtl/sph_small.f` |

## Features

- Coherent fetch-shared, fetch-owned, upgrade (from S or O), drop and flush
  with forwarding of owned lines from cache to cache, in pointer, count and
  presence-vector modes.
- Speculative memory reads for hazard-free requests, dropped when an owner
  forwards or a flush supplies the data.
- Per-line wait lists in arrival order, retry with resend grants, and the
  race handling of the specification (evictions crossing snoops, lost upgrades,
  snoops meeting pending requests, evictions absorbed before the lookup).
- Banked snoop filter with SECDED on tag and directory words, replay on a
  nonzero syndrome, scrub writes and an init sweep.
- Capacity eviction by four back-invalidation slots: victim choice (invalid,
  no owner, rotating, never busy), a claim of the victim line with a bounded
  wait, a victim read that invalidates the way, recall, kill, kill-all and
  recover, and dirty victim data written back through a reserved entry.
- Trackers hand their line to a done-ack table once their completion has
  started and their outcome is final. The done-ack name is chosen in the cycle
  the completion or forward starts on its link, and one name serves each
  transaction. Memory data cuts through to the data link.
- A slice-number strap (`slice_id_i`) from which victim and error-record
  addresses are rebuilt.
- Write-back buffer of 32 entries (large) or 16 (small) with at most 16
  writes on AXI, issued in fill order, with read-after-write and
  write-after-write ordering on AXI. The data buffer keeps link data and
  memory beats in two one-read one-write arrays, so RREADY never drops for
  lack of space.
- Far atomics (add, swap, compare-swap on 4 or 8 bytes) executed at the home
  after recalling every copy, with the operands in a one-read one-write array
  and the ALU on the copy path into the write-back buffer.
- An I/O-coherent AXI4 slave: one home transaction per access, partial writes
  merged with the owner's data, SLVERR for unsupported accesses, one
  transaction per line, same-ID writes issued in order.
- APB4 registers: identity and build parameters, speculative-read enable,
  interrupt enables and causes, an 8-record error log with an overflow count,
  the corrected-error and retired-way counts, error injection into a chosen
  snoop-filter entry, and event counters. Double-bit errors are recovered by a
  recover broadcast, and a lost tag retires its way.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, messages, agent rules, ordering and error behaviour |
| `doc/microarchitecture.rst` | Units, inter-unit signals and the request pipeline |
| `doc/verification.rst` | Reference model, checkers, hold-time bounds and top-level tests |
| `doc/design_review.rst` | Faults found in the plan, their fixes and covering tests |
| `doc/protocol_model.rst` | The protocol and pipeline models and what they check |
| `doc/known_issues.rst` | What is missing or failing, with reasons |
| `sw/sph_regs.h` | Register map for software |

## Building and testing

```
make lint     # Verilator -Wall and slang on both builds
make test     # unit and top-level testbenches of both builds in Verilator
make elab     # synthesis read: no latch, loop, undriven or multiply driven net
make formal   # ingress, hazard, done-ack and release proofs, and the same properties in the simulator
make mutants  # one-line RTL faults of dv/mutants.tsv against their tests
make coverage # make test with coverage counters, then the coverage gate
make model    # protocol and snoop-filter pipeline models (outside CI)
make synth    # synthesis and timing of both builds (outside CI)
make soak     # random top-level tests on 16 further seeds each (outside CI)
make pnr      # small build: layout, equivalence, gate-level tests (outside CI)
make test-bugs  # deliberate test bugs of dv/test_bugs.tsv (outside CI)
```

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make formal`,
`make mutants` and `make coverage`. The coverage target runs every test of
`make test` under the same rules, so the tests run once. The
test runner is `dv/bin/run_tests`, the top-level test list is `dv/tests.txt`,
and tests listed in `dv/known_failures.txt` are reported without failing the
run. The commands of the synthesis, layout, simulation and equivalence tools
are kept in `tools/`.

## Measured results

Figures from runs of this revision's RTL (commit `Keep a written count-mode
entry in count form, so a later drop lowers the count`, and the documentation
commits after it). Each names the make target that measured it.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Request to speculative memory read, idle slice | 3 cycles | 3 cycles, both builds | `make coverage` (`latency_idle`) |
| Request to first snoop or memory read, idle slice | 6 cycles | 6 cycles, both builds | `make coverage` (`latency_idle`) |
| Every agent on one line for 20,000 cycles | at most agents - 1 ahead, one retry | 31 ahead (large), 7 (small), no retry, also with fetch-owned only | `make coverage` (`hammer_one_line`, `hammer_fetch_owned`) |
| Every agent and the I/O port on one line | at most agents ahead | 32 ahead (large), 8 (small), and the I/O floors derived from the wait-list rules met | `make coverage` (`io_hammer_one_line`) |
| Sustained requests, large build, F = 4, 100-cycle memory | 0.5 per cycle | 0.490 per cycle (missed): outbound data link 0.980 flits per cycle and idle 161 of 8,000 cycles while fills waited, AXI read data 0.981 beats per cycle and never held back, 54.7 of 64 trackers, 5.4 of 16 done-ack entries, 12.6 of 16 AXI write slots, 0.859 request-link flits per cycle | `make coverage` (`throughput_uniform`) |
| The same traffic with four requests per agent | none (figure) | 0.326 per cycle, 2,552 retries in 8,000 cycles, 0.888 request-link flits per cycle | `make coverage` (`throughput_overload`) |
| 32 readers, then one writer | exactly the counted answers | 32 holder answers of 32 kill-all snoops | `make coverage` (`count_mode_overflow`) |
| Five readers, two drops, then one writer | count mode past four, exactly the counted answers | the write after exactly 4 holder answers | `make coverage` (`count_mode_five_readers`) |
| Victims under load, both builds | no data lost, write-backs in order | passes, also at slices 1 to 3 | `make coverage` (`victim_under_load`) |
| Atomic counters hit by every agent | exact totals | exact, 168 atomics (large) and 173 (small) | `make coverage` (`atomic_counter`) |
| I/O write sequences seen by a polling agent | in order | in order, 40 rounds, both builds | `make coverage` (`io_ordering`) |
| Injected errors | each reaches the log | single, directory double and tag double errors logged with their fields, both builds | `make coverage` (`sf_error_recovery`) |
| Tests | all pass but the listed | 197 runs pass, 1 listed failure (`throughput_uniform`) | `make coverage` |
| Line and branch coverage of `rtl/` | 90 % each | 100 % of 601 lines, 99.7 % of 1,246 branches | `make coverage` |
| Test plan cover points and request crosses | every point and possible bin | 43 of 43 points, 88 of 88 bins (24 excluded with reasons) | `make coverage` |
| Random tests on 16 further seeds each | all pass but the listed | 563 of 592 runs pass; the 29 failures are listed in `doc/known_issues.rst` | `make soak` |
| Proofs | proved | complete proofs of the ingress credits, grants and resends, the hazard unit at 2 trackers, the done-ack table at 3 entries and the release stage; the hazard unit at 4 trackers to depth 7; every property also run in the simulator | `make formal` |
| Protocol and pipeline models | no error or deadlock | all five runs pass, 0.8 to 1.7 million states each, within 102 to 233 s | `make model` |
| One-line RTL faults | every fault caught, proved or waived | 32 caught, 4 proved equivalent, 1 waived of 37 | `make mutants` |
| Setup slack at 2083 ps, slow corner, before repair | 0 ps or more | -166.4 ps large, -164.6 ps small (missed) | `make synth` |
| Setup slack at 2083 ps, synthesis estimate after repair | 0 ps or more | +43.1 ps large, +9.6 ps small | `make synth` |
| Small build layout, slow corner (WC) | no negative slack | setup +82.7 ps, hold +9.0 ps | `make pnr` |
| Small build layout, fast corner (BC) | no negative slack | setup +519.5 ps, hold +12.4 ps | `make pnr` |
| Small build layout | all nets routed, no DRC violation | 0 unrouted nets, 0 router DRC violations, 141,858 um2, 68.0 % utilization, 260,051 cells, 51 macros | `make pnr` |
| Routed netlist of the small build | equal to its RTL | equivalent | `make pnr` |
| Synthesized netlist of the small build from X | one top-level test, control outputs known | `smoke` and a 3,000-cycle `random_mix` pass with the reference model, every control output known out of reset | `make pnr` |

`make model` ran on the commit that last changed the models (`Free a tracker
at its release in the protocol model ...`), on a loaded machine. The large build is synthesized and timed by `make synth` and not
placed. CI from a fresh clone took 34 minutes on a loaded machine (lint 45 s,
elab 3 s, formal 166 s, mutants 382 s, coverage 1,419 s).

Cells, flops and macros by top-level instance after synthesis (`make synth`).
The large build's trackers and snoop-filter pipeline hold 59 % of its cells,
because each of the 64 trackers keeps its request, plan and live directory
entry in flops.

| Instance | Large cells | Large flops | Large macros | Small cells | Small flops | Small macros |
|---|---|---|---|---|---|---|
| `sph_top` glue | 34,115 | 0 | 0 | 8,613 | 0 | 0 |
| `u_tracker_array` | 201,486 | 33,096 | 0 | 28,458 | 5,363 | 0 |
| `u_sf_pipe` | 103,973 | 11,422 | 128 | 30,415 | 4,278 | 32 |
| `u_mem_axi` | 78,072 | 13,692 | 8 | 44,053 | 9,643 | 7 |
| `u_ingress` | 41,245 | 10,896 | 0 | 27,628 | 7,740 | 0 |
| `u_hazard` | 26,837 | 4,555 | 0 | 7,600 | 1,314 | 0 |
| `u_io_bridge` | 12,824 | 3,161 | 0 | 12,988 | 3,161 | 0 |
| `u_rsp_router` | 7,454 | 1,287 | 2 | 6,599 | 2,080 | 0 |
| `u_regs` | 6,444 | 1,353 | 0 | 6,256 | 1,319 | 0 |
| `u_bi_engine` | 5,782 | 1,035 | 0 | 2,440 | 624 | 0 |
| `u_data_buf` | 970 | 142 | 8 | 563 | 44 | 12 |
| `u_rst_sync` | 3 | 2 | 0 | 3 | 2 | 0 |
| Total | 519,205 | 80,641 | 146 | 175,616 | 35,568 | 51 |

Known issues and missed targets are listed in `doc/known_issues.rst`.
