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
- Trackers hand their line to a done-ack table once their outcome is final,
  and memory data cuts through to the data link.
- A slice-number strap (`slice_id_i`) from which victim and error-record
  addresses are rebuilt.
- Write-back buffer with read-after-write and write-after-write ordering on
  AXI, and a one-read one-write data buffer.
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
make formal   # hazard unit proof, and its properties in the simulator
make mutants  # one-line RTL faults of dv/mutants.tsv against their tests
make coverage # make test with coverage counters, then the coverage gate
make model    # protocol and snoop-filter pipeline models (outside CI)
make synth    # synthesis and timing of both builds (outside CI)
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

Figures from the runs of this revision. Each names the make target that
measured it.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Request to speculative memory read, idle slice | 3 cycles | 3 cycles, both builds | `make test` (`latency_idle`) |
| Request to first snoop or memory read, idle slice | 6 cycles | 6 cycles, both builds | `make test` (`latency_idle`) |
| Every agent on one line for 20,000 cycles | at most agents - 1 ahead, one retry | 31 ahead (large), 7 (small), no retry, also with fetch-owned only | `make test` (`hammer_one_line`, `hammer_fetch_owned`) |
| Every agent and the I/O port on one line | at most agents ahead | 8 ahead on the small build; 32 on the large build, where the run misses its progress floor (listed) | `make coverage` (`io_hammer_one_line`) |
| Sustained requests, large build, F = 4, 100-cycle memory | 0.5 per cycle | 0.477 per cycle, 58.3 of 64 trackers and 1.4 of 16 done-ack entries in use (missed) | `make coverage` (`throughput_uniform`) |
| 32 readers, then one writer | exactly the counted answers | 32 holder answers of 32 kill-all snoops | `make test` (`count_mode_overflow`) |
| Five readers, two drops, then one writer | count mode past four, exactly the counted answers | count 5, then 4 after the drops, the write after exactly 4 holder answers | `make test` (`count_mode_five_readers`) |
| Victims under load, both builds | no data lost, write-backs in order | passes, also at slices 1 to 3 | `make coverage` (`victim_under_load`) |
| Atomic counters hit by every agent | exact totals | exact, 163 atomics (small) and 159 (large) | `make coverage` (`atomic_counter`) |
| I/O write sequences seen by a polling agent | in order | in order, 40 rounds, both builds | `make test` (`io_ordering`) |
| Injected errors | each reaches the log | single, directory double and tag double errors logged with their fields, both builds | `make test` (`sf_error_recovery`) |
| Line and branch coverage of `rtl/` | 90 % each | 100 % of 580 lines, 99.7 % of 1,146 branches, 5 of 5 cover points | `make coverage` |
| Hazard unit properties | proved | complete proof at 2 trackers, 4 slots, 1 done-ack entry; 20,000 cycles in the simulator | `make formal` |
| Setup slack at 2083 ps, slow corner, before repair | 0 ps or more | -196.9 ps large, -218.9 ps small (missed) | `make synth` |
| Setup slack at 2083 ps, synthesis estimate after repair | 0 ps or more | +47.5 ps large, +14.0 ps small | `make synth` |
| Cells and macros | | 464,728 cells and 144 macros large, 170,336 and 45 small | `make synth` |

The simulation figures come from `make coverage` runs of the whole test
list on this revision. In CI from a fresh clone 173 of 177 runs pass, and the
four that fail are listed in `dv/known_failures.txt`. The synthesis figures
are from the final RTL. The protocol and pipeline models (`make model`) were
not re-run for this revision, and place and route is not part of it. Fault and CI results are in
`doc/known_issues.rst`. Known issues and missed targets are listed there too.
