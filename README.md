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
  data in ──►  lanes R/E   wait lists    lookup, victim, ECC                │            │
  response ─►     │                                                         │            └─► response router ──► response, data out
                  ├── flushes, speculative reads ──► memory AXI master ◄────┘                   ▲
                  └── snoop and flush data ────────► data buffer ◄──────────────────────────────┘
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
- Write-back buffer with read-after-write and write-after-write ordering on
  AXI, and a one-read one-write data buffer.

The back-invalidation engine, recovery broadcasts, atomics, the I/O bridge and
the register block are specified but not built. Their ports are held idle as
`doc/known_issues.rst` describes.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, messages, agent rules, ordering and error behaviour |
| `doc/microarchitecture.rst` | Units, inter-unit signals and the request pipeline |
| `doc/design_review.rst` | Faults found in the plan, their fixes and covering tests |
| `doc/protocol_model.rst` | The protocol and pipeline models and what they check |
| `doc/known_issues.rst` | What is missing or failing, with reasons |
| `sw/sph_regs.h` | Register map for software |

## Building and testing

```
make lint     # Verilator -Wall and slang on both builds
make test     # unit and top-level testbenches of both builds in Verilator
make elab     # synthesis read: no latch, loop, undriven or multiply driven net
make model    # protocol and snoop-filter pipeline models (outside CI)
make formal   # hazard unit proof (outside CI)
make synth    # synthesis and timing of both builds (outside CI)
```

CI runs `.ci/run`, which calls `make lint`, `make elab` and `make test`. The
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
| Every agent on one line for 20,000 cycles | at most agents - 1 ahead, one retry | 31 ahead (large), 7 (small), no retry | `make test` (`hammer_one_line`) |
| Sustained requests, large build, F = 4, 100-cycle memory | 0.5 per cycle | 0.475 per cycle, 59.5 of 64 trackers busy (missed) | `make test` (`throughput_uniform`) |
| 32 readers, then one writer | exactly the counted answers | 32 holder answers, count mode left at the new owner | `make test` (`count_mode_overflow`) |
| Setup slack at 2083 ps, slow corner, synthesis estimate | 0 ps or more | +28 ps large, +16 ps small | `make synth` |
| Cells and macros | | 342,825 cells and 139 macros large, 96,916 and 45 small | `make synth` |
| Line coverage of `rtl/`, unit and top-level runs of both builds | 90 % (not gated yet) | 1,539 of 1,543 points, 99 % | `make coverage` |
| One-line RTL faults of `dv/mutants.tsv` | every fault caught | 18 killed, 11 survive (listed), 1 equivalent | `make mutants` |
| Protocol model, 3 agents, 1 line | no error or deadlock | 1,887,717 states, about 90 s | `make model` |
| Snoop-filter pipeline model | no error or deadlock | 1,348,034 states, 78 to 117 s | `make model` |

Place and route, coverage gating and proofs in CI are not part of this
revision. The hazard unit's proof (`make formal`: no line with two active
entries, every entry's line active, a released line's waiter woken) was run
outside CI and passes. Known issues and missed targets are listed in
`doc/known_issues.rst`.
