# Mallee-PF

Mallee-PF is a data prefetcher for a four-wide RV64 out-of-order core. It
sits beside the retire stage, tracks which loads feed the address of later
loads, and learns two regularities from them: the stride of each load, and
linear links `a = alpha * v + beta` between the value `v` of a producer load
and the address `a` of a consumer load ("Modeling load address behaviour
through recurrences", sections II, III and VII). It runs stride-confident
producers ahead, chases self-links through lists, and sends prefetches and
value reads to the L2 through its own micro-TLB and recent-line filter. The
RTL is Verilog-2005 on one clock, aimed at 400 MHz on ASAP7.

This is version 1.1. Every feature below is built and tested at the top
level, and no data corruption or hang is known. Against 1.0 it adds the
power-on reset input `rst_por_n`, acts on a context switch at the request
and walk ports in the switch's own cycle, lets a value read follow a
prefetch of its line through the recent-line filter, keeps walk ids and read
tags outstanding at a reset of the block alone reserved until their answers,
and keeps accuracy-monitor entries to their verdict. It misses one sign-off
item, recorded in `doc/known_issues.rst`: a layout of every module
(`mpf_link`, `mpf_chase` and `mpf_top` are in no layout run, and the runs of
`mpf_req`, `mpf_dep`, `mpf_link_bank`, `mpf_link_ob` and `mpf_chase_walk`
have not been made). The memory-timing replay of `spmv8` is below its
regression floor since the filter change, and is a known failure.

```
 retire (4 lanes, valid-only)
   |
 mpf_dep ---- records (2/cycle) ----+----------------------+
 dependence table, stamps           |                      |
   ^ chain-select flips             v                      v
   +-------------------------- mpf_link <-- verdicts -- mpf_stride
                               512 x 4 links,   (2 cycles)  256 entries,
                               2 banks, OB 16               flops, 2R2W
                                |   |    ^ events, hop state   |
                         direct |   | allocations              | stride
                                |   v    |                     |
                                |  mpf_chase (32 entries) -----+---+
                                |   | value reads, chase       |   |
                                v   v candidates               v   |
                               mpf_xlat: queues, checks, 16-entry  |
                               micro-TLB, 2 walks <-> L2 TLB       |
                                |  translated requests    words, notices
                                v                                  |
                               mpf_req: 64-line filter, read table,+
                               value buffer, output queue <-> L2
 mpf_acc: per-link and global accuracy, K and D limits, link disable
 mpf_regs: APB4 control registers and 45 event counters
```

## Features

- Retire tap of four lanes, never backpressured. Every overload is a counted
  drop.
- Dependence table of `x1` to `x31` with two chains per register, same-cycle
  bypass across lanes, and old-chain marking so 10-bit stamps never alias.
- Stride table of 256 entries (64 x 4) in flops with two read and two write
  ports, so every record gets its verdict from its own entry and trains it,
  two records per cycle, with 2-bit confidence and hysteresis.
- Link table of 512 producers with four consumers each and four betas per
  consumer (alpha 1, 2, 4, 8), in two banks of 1R1W RAM, with an observation
  buffer that pairs each consumer address with the producer instance that fed
  it.
- Chain tracker of 32 entries for run-ahead (adaptive K, 1 to 16) and
  self-link hop chases (up to 8 hops ahead), with value reads coalesced by
  line. A hop chase follows its producer's walk and restarts when the
  producer leaves it, ends on a repeated node or after 64 reads, and every
  entry ends within 4,096 cycles.
- Candidate checks for generation, enables, translation, canonical form, null
  page and line crossing, a 16-entry micro-TLB with fault entries, R, U and
  cacheable permission, and a 64-line recent-line filter that marks each line
  as prefetched or value-read, so a run-ahead read still gets the value of a
  line a stride prefetch requested first.
- Context switch and TLB flush handling with context and TLB generations on
  every item in flight. A switch takes effect at the request and walk ports
  in its own cycle.
- A reset of the block alone (`rst_n`) keeps the walk slots and read tags
  whose requests the L2 TLB and the L2 still hold reserved until their
  answers, which are discarded and counted. `rst_por_n` clears them at power-on.
- Accuracy monitor that disables useless links and throttles K and D. A
  tracked link keeps its entry until its verdict.
- APB4 registers, a C register header (`sw/mpf_regs.h`) and counters for
  every drop reason.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, the defines file, RAM wrappers, bound checkers (`rtl/sva/`) and the file lists `mpf_sim.f`, `mpf_syn.f`, `mpf_sva.f` |
| `dv/` | Reference model (`dv/model/`), top-level testbench (`dv/tb/`), unit testbenches (`dv/unit/`), kernels and trace scripts, mutants |
| `doc/` | Specification (`interface.rst`, `registers.rst`), unit documents, verification, synthesis, design review and known issues |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | Register header |

## Use

The test command, which CI runs after installing its packages with
`.ci/run`, is:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation, ASAP7 and checker builds, and a Verible format check |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Unit tests, top-level tests and the memory-timing replay of every trace (`make timing-summary`), closing with `N passed, N failed` |
| `make traces` | Builds the kernels and synthetic retire traces into `build/traces/` |
| `make coverage` | Line, branch and cover-point coverage of the top-level tests |
| `make formal` | SymbiYosys proofs of the queues, the recent-line filter, the read table and the chain tracker, and their SVA run in Verilator |
| `make mutants` | Deliberate one-line RTL faults (test bugs applied to copies) run against their tests |
| `make synth`, `make synth-unit UNIT=<unit>` | Synthesis with the module hierarchy kept and slow-corner timing on ASAP7 (outside CI, about two hours for `mpf_top`) |
| `make pnr` | The stock OpenROAD flow on each layout run in turn, at most about 50,000 cells a run: the units `acc`, `xlat`, `req`, `stride`, `dep` and `regs`, and `mpf_link` and `mpf_chase` as their submodules, at full size or at the reduced sizes of `MPF_LAYOUT` (`doc/synthesis.rst`, Layout), then `make pnr-check` on each (outside CI) |
| `make pnr-unit UNIT=<unit>`, `make pnr-synth UNIT=<unit>`, `make pnr-check PNR_TOP=mpf_<unit>` | Layout of one unit at its size (`PNR_SIZE=full` or `reduced` overrides), the cell count of its synthesis step alone, and the figures and verdict of its last layout |
| `make gls-synth`, `make gls-test`, `make gls-reset` | Reduced-size netlist, top-level tests on it in Verilator, and reset from X in Icarus (outside CI, `doc/verification.rst`) |

`make test` starts the unit tests at once and the top-level targets as soon
as the testbench and the traces are built. The testbench is built once, with
coverage counters, and `make coverage` reuses the data files of the runs of
`make test` instead of building and running again. `make mutants` runs one
row per core (`MUTANT_JOBS` sets another count). Every Verilator build
compiles through ccache when it is installed, with the cache in
`build/ccache/`, so the mutant copies reuse the objects they share with the
unit builds. `OBJCACHE=` on the make command line turns the cache off. What
each CI target builds and runs is in `doc/verification.rst` (Continuous
integration). On a clean clone of `0766094` with an empty home folder,
`bash .ci/run` passed in 33 min 51 s on an 8-core build machine that was
also running two layouts (430 tests passed with one known failure kept out,
11 formal checks, 27 mutants killed).

The kernels are built with `gcc-riscv64-unknown-elf`. Spike is not packaged
on the build machines, so the nearest served package, qemu-user's
`qemu-riscv64`, runs them, and its per-instruction log is converted to the
retire trace (`doc/traces.rst`).

## Results

Only measured figures are listed, each with the make target that measured
it. The kernel figures are from one run of each kernel trace at two loads per
cycle, in the back-to-back replay unless the memory-timing replay is named.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Retire stalls | zero, ever | zero: the retire tap has no ready signal | structural |
| Training drops at two loads per cycle | zero on the team's kernels | 0 on each of spmv, spmv8, spmv8_rows, colscan, list, tree, hash, isort and stride, with 29,056 observations on spmv8_rows superseded beyond the four per producer instance that an op can apply (not a training drop, equal to the model) | `make test-top-kernel_<name>` |
| Unlimited model's L set beyond the best four consumers of each producer (model figure) | none set | spmv8_rows 288 of 16,936 (1.7%), tree 112 of 34,831 (0.3%), 0 on spmv, spmv8, colscan, list, hash, isort (stride has no links) | `make test-top-kernel_<name>` |
| Direct-path latency on a micro-TLB hit | 6 cycles or fewer | 6 cycles | `make test-top-latency` |
| Coverage of the unlimited model's link set | at least 85% | spmv 100.0%, spmv8 99.9%, spmv8_rows 98.7%, colscan 100.0%, list 100.0%, tree 93.1%, hash 100.0%, isort 100.0% (stride has no links) | `make test-top-kernel_<name>` |
| Stride prefetches for every strided load PC | every PC | spmv8 20 of 20, colscan 12 of 12, spmv8_rows 21 of 21 | `make test-top-kernel_<name>` |
| Noise after 10,000 loads of random values | under 1 prefetch per 1,000 loads | 0 per 1,000 loads, with values drawn as mapped pointers, small indices and addresses near other loads | `make test-top-noise` |
| Requests on the `rand_values` trace (real links, not a noise figure) | none | 135.7 requests and 47.0 prefetches per 1,000 loads, 920 of 1,057 prefetches (87.0%) useful | `make test-top-trace_rand_values` |
| Nothing issued for an old context | never | no request of a queued op after 16 context switches in consecutive cycles, no old-context request or walk after the switch cycle, and every answer to an older read counted | `make test-top-switch_burst`, `make test-top-switch_head`, `make test-top-switch_walk`, `make test-top-switch_answers` |
| RTL line and branch coverage | 90% | 99.3% | `make coverage` |
| Cover points of the test plan | every point hit | 25 of 25 hit | `make coverage` |
| Formal proofs | pass, bounded depth stated | 10 proofs pass in one run of `make formal` of this release: link queue, both xlat queues, read-table safety, chase lifetime steps and chase engine bounds unbounded; filter at depths 6 and 140, read-table progress and chase entry ownership at depth 8; and their SVA run in Verilator | `make formal` |
| Mutants | every drawn fault killed, at most two waived | of 46 rows, 30 live (16 in control logic): all 27 that run are killed in one run of `make mutants` of this release (the CI run below), 1 is proved equivalent with eqy and 2 are waived with their reasons (m46 with its eqy run unfinished); 16 were removed because their line is gone or they do not build (m29 this release: its unit testbench rejects the width of its new line) | `make mutants` |
| Timing at 400 MHz, slow corner, before placement, full size | no negative slack | worst +121 ps, TNS 0, 794,414 cells, 70 macros, 117,267.3 um2 (the previous release: +183 ps, 800,269 cells) | `make synth` |
| Layout at 2.5 ns, WC and BC, in runs of at most about 50,000 cells | routed, no DRC, no negative slack | `mpf_regs`, `mpf_acc`, `mpf_stride` (reduced) and `mpf_xlat` pass, and of the submodule runs `mpf_chase_alloc`, `mpf_chase_engine`, `mpf_chase_pick`, `mpf_chase_report`, `mpf_link_count` and `mpf_link_queue`: every net routed, no router DRC violation, no negative setup or hold slack at either corner (`doc/synthesis.rst`, Layout results). `mpf_req`, `mpf_dep`, `mpf_link_bank`, `mpf_link_ob` and `mpf_chase_walk` have not been laid out, and `mpf_link`, `mpf_chase` and `mpf_top` are in no run (known issues) | `make pnr-unit UNIT=<run>`, `make pnr-check PNR_TOP=mpf_<run>` |
| Netlist simulation | one top-level test, known control outputs after reset from X | not run on this release; on the previous release's reduced-size netlist 13 top-level tests passed in Verilator and all six control outputs were known and at their reset levels in Icarus | `make gls-test`, `make gls-reset` |

The memory-timing replay (`doc/verification.rst`) retires each load only
once its data would have returned from a model L1D (4 cycles), L2 (20 to 40
cycles) or memory (200 cycles), where a line the block prefetched or
value-read is an L2 hit. It gives the share of demand L1 misses whose line
was requested by the block first, the share of prefetches later hit by a
demand load, and the requests per 1,000 loads. It also splits the covered
misses by the source of the first request of their line (stride, direct
link, run-ahead consumer, hop consumer, value read) and counts a covered
miss as late when that request had not returned when the demand load
missed (`doc/verification.rst`). The requirements set no target for these.
Each timing test fails when its covered or useful share falls under a floor
set a margin below a release's figure (`doc/verification.rst`, Replay
floors). The floors are this project's regression floors, not targets of
the requirements or the specification. Before is the previous release
(`e32e9ca`), after is this one (`make test-timing-<trace>` of `7d1a6b9`,
whose later commits change no RTL). `rand_values` is back above its floors
(11.3% covered, 89.7% useful), because its run-ahead reads now get their
values after the stride prefetches of their lines. `spmv8` fell below its
floor (86.1%, floor 86.6%) with the same filter rule, which a scratch build
shows (`doc/known_issues.rst`), and is a known failure. `spmv8_rows` fell
with it and stays above its floor. `isort` sends a third fewer requests
because the accuracy monitor now reaches its verdicts and disables useless
links (4,076 `DROP_DISABLED`).

| Trace | Covered L1 misses before, after | Late share of covered misses | Useful prefetches after | Requests per 1,000 loads before, after | Make target |
|---|---|---|---|---|---|
| spmv | 87.9%, 87.9% | 17.7% | 93.2% | 334.2, 334.3 | `make test-timing-spmv` |
| spmv8 | 90.8%, 86.1% | 19.1% | 99.5% | 328.9, 329.8 | `make test-timing-spmv8` |
| colscan | 81.0%, 81.4% | 0.6% | 80.9% | 158.8, 159.9 | `make test-timing-colscan` |
| spmv8_rows | 91.9%, 85.8% | 19.5% | 98.4% | 324.6, 324.5 | `make test-timing-spmv8_rows` |
| list | 72.8%, 72.8% | 13.5% | 99.1% | 224.9, 224.9 | `make test-timing-list` |
| tree | 8.7%, 8.4% | 3.7% | 100.0% | 77.2, 80.5 | `make test-timing-tree` |
| hash | 52.3%, 52.2% | 1.4% | 90.6% | 182.2, 184.7 | `make test-timing-hash` |
| isort | 5.6%, 5.6% | 4.3% | 90.8% | 313.5, 211.2 | `make test-timing-isort` |
| stride | 36.6%, 36.6% | 0.0% | 67.2% | 237.1, 237.1 | `make test-timing-stride` |
| cyclic_lists | 67.8%, 67.8% | 61.5% | no prefetches | 79.8, 79.8 | `make test-timing-cyclic_lists` |
| null_lists | 40.8%, 40.5% | 18.6% | 81.6% | 242.3, 240.6 | `make test-timing-null_lists` |
| rand_values | 5.6%, 11.3% | 95.2% | 89.7% | 168.9, 250.7 | `make test-timing-rand_values` |
| index_wrap | 41.7%, 40.6% | 17.3% | 97.3% | 377.7, 378.3 | `make test-timing-index_wrap` |
| noncanonical | 3.1%, 3.1% | 33.2% | no prefetches | 37.4, 37.4 | `make test-timing-noncanonical` |
| supervisor | 62.7%, 62.7% | 20.4% | no prefetches | 326.5, 326.5 | `make test-timing-supervisor` |

On the cyclic-lists trace the block value-reads 18 of the 63 node lines of
the 64-node list and 338 of the 866 of the 1,500-node list while they are
walked in the back-to-back replay (`make test-top-trace_cyclic_lists`). Tree walks stay poorly covered (known
issue).

Known issues, missed targets and features not yet built are in
`doc/known_issues.rst`.
