# Sandpoint-HN

Sandpoint-HN is a directory home-node slice for a coherent many-core die,
written in SystemVerilog. It puts every access to its lines into one order,
keeps a SECDED-protected snoop filter of which caching agents hold each line,
keeps up to 64 transactions in flight and forwards owned lines directly from
cache to cache. Agents attach over four credited packet links (request, snoop,
response, data), memory sits behind an AXI4 master, and I/O masters and
software have an AXI4 slave and an APB4 port.

The last release is release 1.0, the first release for integration. Every unit
of the specification is built in both builds and wired into `sph_top`, no port
is tied off, and every feature below is tested at the top level. Since release
1.0 the slice stashes I/O writes into a named agent, which is built, specified
and tested at the top level on both builds but not yet released: the `ID`
register still reads 0x5348_0100 (major revision 1, minor revision 0).
Revision 2fd6c93 then mended a hang of a set past its ways and slots, a line
released before its entry was written, stray answers and snoop data that were
not logged or reached memory, a hold assertion that fired on legal partner
stalls, and timing checks that passed when nothing was timed. Revision a653de2
takes an answer only from an agent that owes that kind of answer (snoop data
from a slot's kill target or from an agent whose eviction was absorbed, a
forward-done from an agent that was not forwarded, a done-ack from an agent
other than the one that owes it), gives each protocol-error record the line
that its home id held when the answer arrived, and cuts the timing paths that
these mends lengthened. Revision ce9fa02 gives the error log one record for
every cause in the engine and the back-invalidation engine, so unexpected
answers that meet at one tracker or slot, in one cycle or in cycles that
follow, are each logged or counted in `OVERFLOW`. The results below were
measured on the release revision 73be461, those of the stash and of the
mends in tables of their own. Of the checks outside CI, `make synth` and
`make pnr` have run on ce9fa02 and `make formal-full` on 9cbbf4c, whose RTL
adds only assertions, which synthesis leaves out (`make synth` gives the same
figures on both). `make model`, `make soak` and `make test-bugs` ran on
a952656, whose RTL is that of revision 4978c74.
While every agent keeps the agent rules, no known issue is a data corruption,
a lost or duplicated transaction or a hang. What remains in
`doc/known_issues.rst` is two missed targets (synthesis slack before repair
on the large build, and layout figures at the fast corner below those of
earlier revisions) and weaknesses, each with its reason. No run is listed as
a known failure.

```
  request ──► ingress ─► hazard CAM ─► snoop-filter banks ─► decision ─► trackers ─► snoop issue ──► snoop
  data in ──►  lanes R/E   wait lists    lookup, victim, ECC     │          │  done-ack table  │
  response ─►     │            ▲ claim        ▲ victim read      │          │                  └─► response router ──► response, data out
                  │            └── back-invalidation slots ◄─────┘          │                         ▲
                  ├── flushes, speculative reads ──► memory AXI master ◄────┘ (write-back buffer)      │
                  └── snoop and flush data ────────► data buffer ◄──────────────────────────────────────┘
  AXI slave ──► I/O bridge ──► lane R, park  written bytes ──► memory master (atomic ALU, line merge)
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
- A park of 96 requests (large) or 24 (small) that holds, in arrival order,
  requests that find no free tracker, so that an agent sees only a longer
  latency. A request is refused only when the park is full, and then gets
  exactly one resend grant, which keeps a park entry for its resend.
- Per-line wait lists in arrival order and the race handling of the
  specification (evictions crossing snoops, lost upgrades,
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
- Stashing of I/O writes into a named caching agent: a write user field
  (`s_axi_awuser_i`) names the target, the slice offers it the written line
  with a stash snoop once the other copies are gone, and a target that accepts
  gets the line in E. A stash takes the line's own way or a free one and is
  dropped otherwise, and `CTRL.STASH_EN` turns stashing off.
- APB4 registers: identity and build parameters, speculative-read and stash
  enables, interrupt enables and causes, an 8-record error log with an
  overflow count, the corrected-error and retired-way counts, error injection
  into a chosen snoop-filter entry, and event counters. Double-bit errors are recovered by a
  recover broadcast, and a lost tag retires its way.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, messages, agent rules, ordering, error behaviour and registers |
| `doc/microarchitecture.rst` | Units, inter-unit signals and the request pipeline |
| `doc/verification.rst` | Reference model, checkers, hold-time bounds and top-level tests |
| `doc/design_review.rst` | Faults found in the plan, their fixes and covering tests |
| `doc/protocol_model.rst` | The protocol and pipeline models and what they check |
| `doc/known_issues.rst` | What is missing or failing, with reasons |
| `syn/README.rst` | Constraints, synthesis and layout settings, RAM macros and layout results |
| `tools/README.rst` | Tool versions and the tool that runs each step |
| `sw/sph_regs.h` | Register map for software |

## Building and testing

Every command below runs from the top of the repository. `make lint` and
`make test` need Verilator, slang, the Verible formatter and a C++ compiler,
and the test runner uses ccache when it is installed. `tools/README.rst` lists
the tools with their versions, and `tools/` keeps the commands of the
synthesis, layout, simulation and equivalence tools.

The file lists `rtl/sph_large.f` and `rtl/sph_small.f` each name their
build's configuration package and then `rtl/sph_core.f`, which holds the
include folder and every other RTL file. Paths in them are relative to the top
of the repository, so a tool must be started there, for example
`verilator --lint-only -f rtl/sph_small.f --top-module sph_top`. The top
module is `sph_top`. Arrays over 4,096 bits map onto the PDK's SRAM macros
only when `SYNTHESIS` is defined (Synthesis and layout, "RAM macros").

```
make lint     # Verilator -Wall and slang on both builds, and the RTL's formatting
make format   # format rtl/ with the settings in rtl/verible_format.flags
make test     # unit and top-level testbenches of both builds in Verilator
make test-unit  # the unit testbenches of make test alone
make test-top   # the top-level testbenches of make test alone
make elab     # synthesis read: no latch, loop, undriven or multiply driven net
make formal   # ingress and park, hazard, done-ack, release and tracker proofs, and the same properties in the simulator
make formal-full  # the tracker's hold-time bound at full depth (outside CI)
make mutants  # one-line RTL faults of dv/mutants.tsv against their tests
make coverage # make test with coverage counters, then the coverage gate
make model    # protocol and snoop-filter pipeline models (outside CI)
make synth    # synthesis and timing of both builds (outside CI)
make soak     # random top-level tests on 16 further seeds each (outside CI)
make pnr      # small build: layout, equivalence, gate-level tests (outside CI)
make test-bugs  # deliberate test bugs of dv/test_bugs.tsv (outside CI)
```

| Variable | Default | Meaning |
|---|---|---|
| `JOBS` | the core count | Parallel jobs of `test`, `test-unit`, `test-top`, `coverage`, `soak`, `mutants` and `test-bugs` |
| `BUILDS` | `large small` | Builds of `lint`, `test`, `test-unit`, `test-top`, `elab`, `coverage`, `soak` and `synth` |
| `OUT` | `build/ci` | Output folder of `test`, `test-unit` and `test-top` |

For example, `make test JOBS=3 BUILDS=small` tests the small build on three
cores. The test runner also caps its jobs at one per gigabyte of available
memory. The whole test list (405 runs) took 25.0 minutes in `make coverage`
on eight cores, beside two layout runs. Each row of `make test-bugs` builds a
faulty copy of a top-level testbench, and a large-build copy needs about 8 GB to compile, so
`JOBS` there sets how many copies build at once (we ran it with `JOBS=1`
beside `make soak`).

The test runner is `dv/bin/run_tests` (`dv/bin/run_tests --help` lists its
options), and `make test` calls it for every testbench. The top-level test
list is `dv/tests.txt`, one run a line: build, test, seed name, seed and any
plusargs. A run listed in `dv/known_failures.txt` is reported without
failing the run only when it fails with the one error its row names. To run one top-level test by name, give the runner its name
and a build. It builds that testbench alone and runs every line of the test
in `dv/tests.txt`, or with `--seed` the same lines on another seed:

```
dv/bin/run_tests --jobs 3 --builds small --name random_mix
dv/bin/run_tests --jobs 3 --builds small --name random_mix --seed 1234
dv/bin/run_tests --jobs 3 --builds large --name smoke --seed 4242 --out build/one
```

Each run prints `PASS` or `FAIL` and its name, built from the testbench, the
test and the seed name (`top_small.random_mix.pool_4_short_delay_seed_1234`
for the first line of `random_mix` on seed 1234). Its log is
`build/ci/logs/<name>.log`, and `build/ci/results.txt` lists every verdict
(`--out` moves both). `--test` narrows the runs further by a regular
expression over the lines of the run list, so `--name random_mix --test
pool_8_slice_1` keeps only the small build's run on slice 1.

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make formal`,
`make mutants` and `make coverage`. The coverage target runs every test of
`make test` under the same rules, so the tests run once.

## Measured results

Every figure below was measured on revision 73be461 and names the make target
that measured it. CI (`.ci/run`, which runs `make lint`, `make elab`,
`make formal`, `make mutants` and `make coverage`) ran from a fresh clone with
an empty HOME, and `make formal-full`, `make synth`, `make pnr`, `make model`,
`make soak` and `make test-bugs` ran in a second clone of the same revision.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Request to speculative memory read, idle slice | 3 cycles | 3 cycles, both builds | `make coverage` (`latency_idle`) |
| Request to first snoop or memory read, idle slice | 6 cycles | 6 cycles, both builds, also with speculative reads off | `make coverage` (`latency_idle`, `latency_no_spec_read`) |
| Every agent on one line for 20,000 cycles | at most agents - 1 ahead, one retry | 31 ahead (large), 7 (small), no retry; with background traffic that fills the park, at most one retry of any request; also with fetch-owned only | `make coverage` (`hammer_one_line`, `hammer_fetch_owned`) |
| Every agent and the I/O port on one line | at most agents ahead | 32 ahead (large), 8 (small), counted from an access's last handshake to its first response beat | `make coverage` (`io_hammer_one_line`, `io_hammer_long_bursts`) |
| Sustained requests, large build, F = 4, four requests per agent, 100-cycle memory | 0.5 per cycle, no retry | 0.500 per cycle, no retry: AXI read data and the outbound data link 1.000 a cycle, idle in no cycle while memory data or owed fills waited, 62.5 of 64 trackers, 53.0 requests parked (peak 57 of 96), request link 0.874 and response link 0.500 flits per cycle, request link never out of credits | `make coverage` (`throughput_uniform`) |
| The same traffic with eight requests per agent | none (figure) | 0.500 per cycle, 385 retries in the 8,000 measured cycles, 84.2 requests parked (peak 96 of 96), request link 0.920 and response link 0.597 flits per cycle | `make coverage` (`throughput_overload`) |
| The same traffic on the small build, four per agent | none (figure) | 0.145 per cycle, no retry, 15.6 of 16 trackers, 12.7 requests parked (peak 16 of 24), data link 0.290 flits per cycle | `make coverage` (`throughput_uniform`) |
| 32 readers, then one writer | exactly the counted answers | 32 holder answers of 32 kill-all snoops | `make coverage` (`count_mode_overflow`) |
| Five readers, two drops, then one writer | count mode past four, exactly the counted answers | the write after exactly 4 holder answers of 31 kill-all snoops | `make coverage` (`count_mode_five_readers`) |
| Victims under load, both builds | no data lost, write-backs in order | passes, also at slice 3 (large) | `make coverage` (`victim_under_load`) |
| Atomic counters hit by every agent | exact totals | exact, 164 atomics (large) and 159 (small) | `make coverage` (`atomic_counter`) |
| I/O write sequences seen by a polling agent | in order | in order, 40 rounds, both builds | `make coverage` (`io_ordering`) |
| Injected errors | each reaches the log | single, directory double and tag double errors logged with their fields, both builds | `make coverage` (`sf_error_recovery`) |
| Tracker hold, per segment | every segment within its bound | 68,317 segments (large) and 45,246 (small), none over its bound; closest 165 of 171 cycles (large) and 52 of 57 (small), both in `victim_under_load` | `make coverage` (tracker check) |
| Tests | all pass but the listed | 260 of 260 runs pass, none listed as a known failure; the large `stale_fill_window` took 308 s of the runner's 900 s under the coverage counters | `make coverage` |
| Line and branch coverage of `rtl/` | 90 % each | 100 % of 656 lines, 99.7 % of 1,310 branches | `make coverage` |
| Test plan cover points and request crosses | every point and possible bin | 47 of 47 points, 122 of 122 bins (46 excluded with reasons) | `make coverage` |
| One-line RTL faults | every fault caught, proved or waived | 31 caught, 4 proved equivalent, 2 waived of 37 | `make mutants` |
| Proofs | proved | complete proofs of the ingress and its park (credits, grants, resends, arrival order, kept entries, owed grants, fairness, a kept entry freed by every resend from its agent), the hazard unit at 2 and 4 trackers, the done-ack table at 3 entries, the release stage and the tracker's invariants; the tracker's hold-time bound checked to depth 30; every property also run in the simulator | `make formal` |
| Tracker hold-time bound at full depth | proved | complete: the tracker's invariants proved, and every segment held whole at depth 49 of the 48 needed, in 83 s | `make formal-full` |
| Protocol model, three agents and two lines | no error or deadlock | passes: the two-line run, which takes a new transaction on a line only once the line's last one has ended, in 2,429,566 states (77 s, 388 MiB); the one-line run with atomics, count mode and the progress check in 3,855,921 states (186 s, 422 MiB) | `make model` |
| Snoop-filter pipeline model | no error or deadlock | three runs pass, 0.8 to 1.3 million states each, within 57 to 89 s | `make model` |
| Random tests on 16 further seeds each | all pass but the listed | 608 of 608 runs pass; `throughput_uniform` reached 0.500 per cycle with no retry on all 16 of its seeds | `make soak` |
| Deliberate test bugs | each caught by its check | 8 of 8 caught, each by the check its row names | `make test-bugs` |
| Setup slack at 2083 ps, slow corner, before repair | 0 ps or more | -75.0 ps large, -126.9 ps small (missed) | `make synth` |
| Setup slack at 2083 ps, synthesis estimate after repair | 0 ps or more | +22.1 ps large, +24.3 ps small | `make synth` |
| Small build layout, slow corner (WC) | no negative slack | setup +16.6 ps, hold +40.2 ps | `make pnr` |
| Small build layout, fast corner (BC) | no negative slack | setup +844.3 ps, hold +6.9 ps | `make pnr` |
| Small build layout | all nets routed, no DRC violation | 0 unrouted nets, 0 router DRC violations, 141,115 um2, 66.3 % utilization, 234,076 cells, 51 macros | `make pnr` |
| Routed netlist of the small build | equal to its RTL | equivalent | `make pnr` |
| Synthesized netlist of the small build from X | one top-level test, control outputs known | `smoke` and a 3,000-cycle `random_mix` pass with the reference model, every control output known out of reset | `make pnr` |

`.ci/run` took 17.5 minutes in the fresh clone (lint 22 s, elab 1 s, mutants
269 s, then coverage 758 s, with formal's 95 s beside them). Beside it, one
after the other, `make formal-full` took 93 s, `make synth` 194 s for both
builds, `make pnr` 535 s and `make model` 622 s. Then `make soak` took 418 s
on six jobs, and `make test-bugs` 1,202 s on one.

### Stashing, since release 1.0

The figures below come from revision 1277e9a, which adds stashing to the
release, unless a row names another revision. CI (`.ci/run`) ran from a fresh
clone with an empty HOME and took 22.8 minutes (lint 35 s, elab 3 s, mutants
470 s, coverage 858 s, formal's 167 s beside them).

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Stashed write to an uncached line at an idle slice, to its stash snoop | cycle 6 | cycle 5, both builds, whole and partial writes; cycle 6 behind the kill of another agent's E copy | `make coverage` (`stash_latency_idle`) |
| AW of a stashed write to the target's first fill beat, memory latency 20, fabric delay 1 | none (figure) | at most 28 cycles for a whole line and 48 for a partial one, both builds | `make coverage` (`stash_latency_idle`) |
| Sustained requests, large build, as `throughput_uniform` | 0.5 per cycle, no retry | 0.500 and 0.501 per cycle on its two runs, no retry | `make coverage` (`throughput_uniform`) |
| The same traffic with about one stashed write per 40 cycles | none (figure) | 0.450 per cycle (large), 0.136 (small); the large build's data link 0.952 flits per cycle, idle in 388 cycles while an agent's fill was owed, 3 of them just after a stash fill's grant and none with a stash fill refused the read port | `make coverage` (`throughput_stash_mix`) |
| Tests | all pass but the listed | 303 of 304 runs pass; `stash_random_mix` (large, `pool_8_a`) failed its own minimum of declines under the coverage counters | `make coverage` |
| Line and branch coverage of `rtl/` | 90 % each | 99.9 % of 669 lines, 99.7 % of 1,352 branches | `make coverage` |
| Test plan cover points and request and stash crosses | every point and possible bin | 49 of 49 points, 140 of 140 bins (52 excluded with reasons) | `make coverage` |
| One-line RTL faults | every fault caught, proved or waived | 39 caught, 4 proved equivalent, 2 waived and 2 listed as known survivors (M51, M60) of 47 | `make mutants` |
| Proofs | proved | every set of release 1.0 again, and the write-back buffer's stash hold complete at two entries; the tracker proofs tie the stash off | `make formal` |
| Tracker hold-time bound at full depth | proved | complete, depth 49 of the 48 needed, stash tied off | `make formal-full` |
| Protocol model | no error or deadlock | seven runs pass, among them two one-line runs with stashed writes (1,288,061 and 2,858,778 states, 90 s and 189 s), on the tree of revision 5e21881 | `make model` |

### Mends since the stash

The figures below come from revision a653de2, unless a row names another
revision. CI (`.ci/run`) ran from a fresh clone with an empty HOME and took
41.0 minutes (lint 42 s, elab 2 s, mutants 920 s, coverage 1,497 s,
formal's 240 s beside them), with `make synth`, `make pnr` and
`make formal-full` running beside it in other clones. `make pnr` ran with the
layout settings of revision da7faa5 (placement density 0.58). `make model`,
`make soak` and `make test-bugs` ran on revision a952656, whose RTL is that of
4978c74.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| 32 fetch-shared to one set, one a cycle (large), 20 (small) | every fetch filled, each victim recalled | passes, both builds | `make coverage` (`victim_set_overflow`) |
| Fetches to one set past trackers and park, one a cycle | a retry only with the park full, each retry resent once, no idle cycle of the park's own | first retry after 147 of 160 arrivals with 40 trackers free and 96 of 96 park entries used or kept, 15 retries (large); no retry of 40 (small) | `make coverage` (`park_hot_set_no_retry`) |
| Answers and snoop data naming unused ids or idle slots | one class 3 record each, no memory write | passes, both builds | `make coverage` (`stray_answers_unused_hid`, `stray_snoop_data_ended_slot`, `stray_snoop_data_unused_slot`) |
| Snoop data from a slot's kill target, ahead of, with or after its snoop-ack | one class 3 record, the owner's data written once | passes, both builds | `make coverage` (`stray_kill_data_slot`, `stray_kill_all_data_slot`, `stray_kill_data_slot_unheld`) |
| Snoop data from an agent whose eviction was absorbed, forward-done from a kill target | dropped with one class 3 record | passes, both builds | `make coverage` (`stray_recall_data_tracker`, `stray_recall_data_slot`, `stray_forward_done_targets`) |
| Record line of an unexpected answer | the home id's line when the answer arrived, zero when it held none | passes at every done-ack entry, held and freed, every unused id, a slot that ends and a tracker taken again, both builds | `make coverage` (`stray_answers_free_hids`, `stray_answers_every_done_ack_entry`, `stray_recall_data_slot`, `stray_answer_tracker_reused`) |
| ARREADY, a snoop answer or snoop credits held 70,000 cycles | no assertion, the fetch completes | passes, both builds | `make coverage` (`stall_read_address`, `stall_snoop_answer`, `stall_snoop_credits`) |
| Sustained requests, large build, as `throughput_uniform` | 0.5 per cycle, no retry | 0.500 per cycle on both runs, no retry | `make coverage` (`throughput_uniform`) |
| Tests | all pass but the listed | 405 of 405 runs pass, none listed as a known failure | `make coverage` |
| Line and branch coverage of `rtl/` | 90 % each | 99.9 % of 743 lines, 99.7 % of 1,434 branches | `make coverage` |
| Test plan cover points and request and stash crosses | every point and possible bin | 49 of 49 points, 140 of 140 bins (52 excluded with reasons) | `make coverage` |
| One-line RTL faults | every fault caught, proved or waived | 39 caught, 4 proved equivalent, 2 waived and 2 listed as known survivors (M51, M60) of 47 | `make mutants` |
| Proofs | proved | every set, with the tracker proof's environment answering a done-ack only from the agent that owes it | `make formal` |
| Tracker hold-time bound at full depth | proved | complete, depth 49 of the 48 needed, stash tied off, in 194 s | `make formal-full` |
| Setup slack at 2083 ps, slow corner, before repair | 0 ps or more | -2.9 ps large (missed), +1.5 ps small | `make synth` |
| Setup slack at 2083 ps, synthesis estimate after repair | 0 ps or more | +3.0 ps large, +11.7 ps small | `make synth` |
| Small build layout, slow corner (WC) | no negative slack | setup +218.8 ps, hold +35.0 ps | `make pnr` |
| Small build layout, fast corner (BC) | no negative slack | setup +811.2 ps, hold +12.8 ps | `make pnr` |
| Small build layout | all nets routed, no DRC violation, every register clocked | 0 unrouted nets, 0 router DRC violations, 43,461 of 43,461 registers and macros clocked, 144,081 um2, 66.9 % utilization, 262,578 cells, 51 macros | `make pnr` |
| Routed netlist of the small build | equal to its RTL | equivalent | `make pnr` |
| Synthesized netlist of the small build from X | one top-level test, control outputs known | `smoke` and `random_mix` pass with the reference model, every control output known out of reset | `make pnr` |
| Protocol model | no error or deadlock | seven runs pass, among them the two-line run in 2,429,600 states (107 s) and the one-line run with atomics, count mode and the progress check in 3,855,921 states (201 s), on revision a952656 | `make model` |
| Snoop-filter pipeline model | no error or deadlock | three runs pass, 0.8 to 1.3 million states each, within 58 to 101 s, on revision a952656 | `make model` |
| Random tests on 16 further seeds each | all pass but the listed | 607 of 608 runs pass on revision a952656; `protocol_errors` (small, `phantom_agent_a_stimulus_4`) failed on a testbench fault that revision 4416f2b mends, and that seed passes since; `throughput_uniform` reached 0.500 per cycle with no retry on all 16 of its seeds | `make soak` |
| Deliberate test bugs | each caught by its check | 8 of 8 caught, on revision a952656 | `make test-bugs` |

### One error record per cause

The figures below come from revision 9cbbf4c (CI, `make formal-full`) and
from ce9fa02, whose RTL differs from it only by assertions (`make synth`,
`make pnr`). CI (`.ci/run`) ran from a fresh clone with an empty HOME and
took 31.4 minutes (lint 39 s, elab 2 s, mutants 687 s, coverage 1,150 s,
formal's 214 s beside them). The later test `stray_storm` and the tracker
check's rule for stray answers at a free tracker were run with
`dv/bin/run_tests` on revision 89ffe8d.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Unexpected answers to one tracker 1 to 3 cycles apart, in bursts of up to 12, and with an eviction or snoop data in the same cycle | one class 3 record each, or an `OVERFLOW` count | passes, both builds | `make coverage` (`stray_tracker_second_answer`, `stray_tracker_answer_burst`, `stray_tracker_same_cycle`) |
| Unexpected answers and snoop data to busy and free slots, back to back | one class 3 record each, or an `OVERFLOW` count | passes, both builds | `make coverage` (`stray_slot_answers_over_data`, `stray_slot_burst`, `stray_slot_free_burst`) |
| Unexpected answers at random home ids under random traffic | records popped and `OVERFLOW` equal the answers sent | passes, both builds, revision 89ffe8d | `dv/bin/run_tests --test stray_storm` |
| Request to speculative memory read, and to first snoop or memory read, idle slice | 3 and 6 cycles | 3 and 6 cycles, both builds | `make coverage` (`latency_idle`) |
| Sustained requests, large build, as `throughput_uniform` | 0.5 per cycle, no retry | 0.500 per cycle on both runs, no retry | `make coverage` (`throughput_uniform`) |
| Tests | all pass but the listed | 487 of 487 runs pass, none listed as a known failure | `make coverage` |
| Line and branch coverage of `rtl/` | 90 % each | 99.9 % of 771 lines, 99.7 % of 1,422 branches | `make coverage` |
| Test plan cover points and request and stash crosses | every point and possible bin | 49 of 49 points, 140 of 140 bins (52 excluded with reasons) | `make coverage` |
| One-line RTL faults | every fault caught, proved or waived | 37 caught, 4 proved equivalent, 2 waived and 2 listed as known survivors (M51, M60) of 45 | `make mutants` |
| Proofs | proved | every set | `make formal` |
| Tracker hold-time bound at full depth | proved | complete, depth 49 of the 48 needed, stash tied off, in 341 s | `make formal-full` |
| Setup slack at 2083 ps, slow corner, before repair | 0 ps or more | -70.3 ps large (missed), +25.6 ps small | `make synth` |
| Setup slack at 2083 ps, synthesis estimate after repair | 0 ps or more | +6.7 ps large, +12.7 ps small | `make synth` |
| Small build layout, slow corner (WC) | no negative slack | setup +247.2 ps, hold +38.4 ps | `make pnr` |
| Small build layout, fast corner (BC) | no negative slack | setup +863.9 ps, hold +13.2 ps | `make pnr` |
| Small build layout | all nets routed, no DRC violation, every register clocked | 0 unrouted nets, 0 router DRC violations, 42,987 of 42,987 registers and macros clocked, 143,649 um2, 66.7 % utilization, 258,777 cells, 51 macros | `make pnr` |
| Routed netlist of the small build | equal to its RTL | equivalent | `make pnr` |
| Synthesized netlist of the small build from X | one top-level test, control outputs known | `smoke` and `random_mix` pass with the reference model, every control output known out of reset | `make pnr` |

Cells, flops and macros by top-level instance after synthesis (`make synth`
on revision 73be461). The large build's trackers and snoop-filter pipeline
hold 60 % of its cells, because each of the 64 trackers keeps its request,
plan and live entry in flops.

| Instance | Large cells | Large flops | Large macros | Small cells | Small flops | Small macros |
|---|---|---|---|---|---|---|
| `sph_top` glue | 30,150 | 0 | 0 | 9,370 | 0 | 0 |
| `u_tracker_array` | 200,003 | 35,448 | 0 | 28,893 | 5,585 | 0 |
| `u_sf_pipe` | 104,464 | 11,422 | 128 | 29,362 | 4,278 | 32 |
| `u_mem_axi` | 72,014 | 14,458 | 8 | 44,401 | 10,310 | 7 |
| `u_ingress` | 41,082 | 11,397 | 3 | 43,533 | 12,370 | 0 |
| `u_hazard` | 26,634 | 4,555 | 0 | 7,562 | 1,314 | 0 |
| `u_io_bridge` | 12,916 | 3,161 | 0 | 12,912 | 3,161 | 0 |
| `u_rsp_router` | 7,219 | 1,287 | 2 | 7,457 | 2,080 | 0 |
| `u_regs` | 6,330 | 1,353 | 0 | 6,334 | 1,319 | 0 |
| `u_bi_engine` | 5,747 | 1,035 | 0 | 2,544 | 624 | 0 |
| `u_data_buf` | 1,101 | 142 | 8 | 570 | 44 | 12 |
| `u_rst_sync` | 3 | 2 | 0 | 3 | 2 | 0 |
| Total | 507,663 | 84,260 | 149 | 192,941 | 41,087 | 51 |

Known issues and missed targets are listed in `doc/known_issues.rst`.
