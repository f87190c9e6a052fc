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

```
 retire (4 lanes, valid-only)
   |
 mpf_dep ---- records (2/cycle) ----+----------------------+
 dependence table, stamps           |                      |
   ^ chain-select flips             v                      v
   +-------------------------- mpf_link <-- verdicts -- mpf_stride
                               512 x 4 links,   (2 cycles)  256 entries,
                               2 banks, OB 16               16-entry cache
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
- Stride table of 256 entries (64 x 4) in a 1R1W RAM behind a 16-entry
  two-port training cache, with 2-bit confidence and hysteresis.
- Link table of 512 producers with four consumers each and four betas per
  consumer (alpha 1, 2, 4, 8), in two banks of 1R1W RAM, with an observation
  buffer that pairs each consumer address with the producer instance that fed
  it.
- Chain tracker of 32 entries for run-ahead (adaptive K, 1 to 16) and
  self-link hop chases (up to 8 hops), with value reads coalesced by line and
  a bounded lifetime per entry.
- Candidate checks for generation, enables, translation, canonical form, null
  page and line crossing, a 16-entry micro-TLB with fault entries, R, U and
  cacheable permission, and a 64-line recent-line filter.
- Context switch and TLB flush handling with context and TLB generations on
  every item in flight.
- Accuracy monitor that disables useless links and throttles K and D.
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
| `make test` | Unit tests and top-level tests, closing with `N passed, N failed` |
| `make traces` | Builds the kernels and synthetic retire traces into `build/traces/` |
| `make coverage` | Line, branch and cover-point coverage of the top-level tests |
| `make formal` | SymbiYosys proofs of the queues and the recent-line filter, and their SVA run in Verilator |
| `make mutants` | Deliberate one-line RTL faults (test bugs applied to copies) run against their tests |
| `make synth`, `make synth-unit UNIT=<unit>` | Synthesis and slow-corner timing on ASAP7 (outside CI) |
| `make pnr` | The stock OpenROAD flow unit by unit, because the whole block is far above 40,000 cells (outside CI, see `doc/synthesis.rst`) |

The kernels are built with `gcc-riscv64-unknown-elf`. Spike is not packaged
on the build machines, so the nearest served package, qemu-user's
`qemu-riscv64`, runs them, and its per-instruction log is converted to the
retire trace (`doc/traces.rst`).

## Results

Only measured figures are listed, each with the make target that measured
it. The kernel figures are from one run of each kernel trace at two loads per
cycle.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Retire stalls | zero, ever | zero: the retire tap has no ready signal | structural |
| Training drops at two loads per cycle | zero on the team's kernels | 0 on each of spmv, list, tree, hash, isort, stride | `make test-top-kernel_<name>` |
| Direct-path latency on a micro-TLB hit | 6 cycles or fewer | 6 cycles | `make test-top-latency` |
| Coverage of the unlimited model's link set | at least 85% | spmv 100.0%, list 100.0%, tree 93.1%, hash 100.0%, isort 100.0% (stride has no links) | `make test-top-kernel_<name>` |
| Noise after 10,000 loads of random values | under 1 prefetch per 1,000 loads | 0 per 1,000 loads, with values drawn as mapped pointers, small indices and addresses near other loads | `make test-top-noise` |
| Requests on the `rand_values` trace (real links, not a noise figure) | none | 99.2 requests and 10.8 prefetches per 1,000 loads, 22.2% of prefetches useful | `make test-top-trace_rand_values` |
| RTL line and branch coverage | 90% | 98.1% | `make coverage` |
| Cover points of the test plan | every point hit | 25 of 25 hit | `make coverage` |
| Formal proofs | pass | 5 proofs and their SVA run pass (depths in `doc/formal.rst`) | `make formal` |
| Mutants | every drawn fault killed, at most two waived | of 31 rows: 26 killed, 1 proved equivalent with eqy, 2 waived with reasons, 1 known survivor, 1 removed because it does not build | `make mutants` |
| Timing at 400 MHz, slow corner, before placement | no negative slack | stride +364 ps, chase +530 ps, xlat +542 ps, acc +933 ps, regs +1394 ps, each at the commit named in `doc/synthesis.rst` (stride before its eight-entry miss file); dep, link, req and the whole design not finished | `make synth-unit UNIT=<unit>` |

Known issues, missed targets and features not yet built are in
`doc/known_issues.rst`.
