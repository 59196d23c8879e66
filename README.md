# Rousay-HSU

Rousay-HSU is a harmonic summing engine for real-time FFT periodicity search.
It reads whitened power spectra over one AXI4 master, folds every output bin
into nested 2- to 32-harmonic sums (16 in the small build) at one bin per cycle
on every level, keeps the bins that pass a per-level threshold and a
local-maximum window, and writes candidate records and a completion record per
spectrum back over the same port. Eight job queues (four in the small build)
share the engine under deficit round-robin with per-queue candidate quotas.

This is release 1.0.2. Both builds have every feature of the requirements,
pass the top-level suite, the random regression, the proofs, coverage and the
mutant table, and are laid out whole at 2222 ps (450 MHz) with no negative
slack at either corner. No data corruption or hang is known. The known issues
below are missed targets and limits of the checks.

The repository also holds a second top level, the tree dedispersion engine
`rsy_dd_top`, described in its own section below. It is the first of the
companion blocks that the requirements list after Rousay-HSU. This is its
release 1.0.1: both builds pass its suites, its proofs and coverage, and are laid
out whole at 2222 ps with no negative slack at either corner.

The RTL is Verilog-2005 and the testbench SystemVerilog. The specification is
`doc/interface.rst` (`doc/dd_interface.rst` for the dedispersion engine). The
tool flow, and which tool runs each step, is described in `tools/README.rst`.

## Block diagram

```
                 APB4 ──────────► rsy_cand/rsy_regs ── queue configuration ──┐
                                                                            ▼
 AXI AR ◄── rsy_pref (generators, horizon arbiter, tags, ring-pair RAMs) ◄── rsy_sched (rings, DRR,
                ▲            │                                                  job slots)
 AXI R ──► rsy_rtn (tag table, beat counters) ──► ring-pair RAMs
                             │
                             ▼
                 rsy_lookup (H lanes, issue, interpolation)
                             │
                             ▼
                 rsy_hsum (nested adder tree, all levels per cycle)
                             │
                             ▼
                 rsy_peak x levels (threshold, windowed local maximum)
                             │
                             ▼
 AXI AW/W/B ◄─── rsy_cand (quota filter, candidate FIFO, write engine, completions) ──► irq[Q]
```

## Features

| Feature | Large | Small |
| --- | --- | --- |
| Harmonics, levels | 32, 5 | 16, 4 |
| Queues | 8 | 4 |
| Maximum bins per spectrum | 2^23 | 2^21 |
| AXI data width | 512 | 256 |
| Ring-pair RAMs (64 x 256) | 32 | 16 |
| Outstanding spectrum bursts | 64 | 64 |
| Clock | 2222 ps | 2222 ps |

- Exact interpolation with round-to-nearest-even, nested levels, sums checked
  bit-exactly against a transaction-level model and within N/2 LSB of a float64
  model.
- Per-level 24-bit thresholds and a local-maximum window of 1 to 8 bins, set
  per job.
- Two job slots, so the next spectrum is prefetched while the current one
  drains, with the configuration latched per job.
- Deficit round-robin weighted in bins, candidate-credit charging, per-queue
  enable, drain and abort, per-spectrum and per-interval quotas.
- Errors contained to their job or queue (invalid descriptors, read and write
  errors, aborts), reported in completion records, status registers and
  per-queue interrupts.
- APB register bank with 64-bit event counters and a C register header.

## Using it

The RTL is in `rtl/`, with one file list per build (`rtl/rsy_large.f`,
`rtl/rsy_small.f`) and behavioural models of the RAM macros for simulation in
`rtl/macros.f`. The register header for software is `sw/rsy_regs.h`. The
testbench, models, checkers, proofs and mutant table are in `dv/`, the
synthesis constraints and the layout configuration in `syn/` and the documents
in `doc/`: `doc/interface.rst` (specification), `doc/design.rst`,
`doc/layout.rst`, `doc/verification.rst` and `doc/design_review.rst`, with
`doc/dd_interface.rst`, `doc/dd_design.rst` and `doc/dd_verification.rst` for
the dedispersion engine.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds of both blocks, and the register headers through the C compiler |
| `make test` | Unit benches and the top-level suites of both blocks on both builds in the simulator |
| `make elab` | Synthesis elaboration of both builds of both blocks: no latch, loop, undriven or multiply driven net |
| `make formal` | Every proof of `dv/formal/`: Rousay-HSU's ring, arbiter and scheduler, and the engine's rings, output order, job order and progress |
| `make mutants` | Every deliberate test bug of `dv/mutants/mutants.tsv` against its test or proof |
| `make coverage` | The top-level suites of both blocks in Verilator, less their longest runs: line, branch and cover-point coverage, a figure per block |
| `make regress SEEDS=N` | N seeds per build of the random multi-queue test `random_queues` |
| `make regress-dd SEEDS=N`, `make throughput-dd SEEDS=N` | N seeds per build of the dedispersion engine's random tests, and of its performance tests with the lowest, mean and highest figure (outside CI) |
| `make synth`, `make synth-small` | Full-size synthesis at 2222 ps on ASAP7 (`BLOCK=dd` for the dedispersion engine) |
| `make pnr BUILD=large`, `BUILD=small` | Synthesis and layout of one build at both corners, then `make pnr-report` |
| `make pnr-report BUILD=...` | Routed nets, DRC, setup and hold WNS and TNS per corner, area and cells of a layout |
| `make equiv BUILD=... [NETLIST=...]` | Equivalence of a netlist (synthesized by default, or the routed `build/pnr/BUILD/rsy_top.v`) with the RTL |
| `make gate-test BUILD=... [NETLIST=...]` | `all_sums` and `random_spectra` on a netlist with the ASAP7 cell models |
| `make gate-reset BUILD=... [NETLIST=...]` | A netlist started from X: every control output known through reset and after it |
| `BLOCK=dd` on `pnr`, `pnr-report`, `equiv`, `gate-test`, `gate-reset` | The same for the dedispersion engine (`build/pnr/dd-BUILD/rsy_dd_top.v`, tests `shapes` and `random`) |

The test command, which `.ci/run` runs, is
`make -k lint test elab formal mutants coverage`. The layout, netlist and
regression targets run outside CI. On a fresh clone of commit 85d7f97, with 8
cores and an empty home folder, `.ci/run` passed in 35 minutes 9 seconds.

## Measured results

Slack is in ps at 2222 ps. WC is the slow corner and BC the fast one.

| Figure | Target | Large | Small | Measured by |
| --- | --- | --- | --- | --- |
| Test runs (unit benches and top level) | all pass | 194 passed, 0 failed, 6 known failures | | `make test` (`test-top` and the unit suites) |
| Random multi-queue regression, seeds 1000 to 1199 | all pass | 200 of 200 passed | 200 of 200 passed | `make regress SEEDS=200 JOBS=2` |
| Throughput, one 2^20-bin job (bins per cycle) | at least 0.95 | 0.9993 | 0.9990 | `make test-top` (`throughput`) |
| Throughput, back-to-back 2^20-bin jobs | at least 0.95 | 0.9997 | 0.9994 | `make test-top` (`throughput_b2b`) |
| Fairness, worst share deviation, unequal weights whose round-robin cycle is one 64-spectrum window (weights 16 12 10 8 6 5 4 3, small 32 16 10 6) | within 0.02 | 0.0000 | 0.0000 | `make test-top` (`fairness_weights`) |
| Fairness, worst deviation over every 64-completion window, quanta 1024 512 512 256 256 256 128 128 (small 1024 512 128 128) | within 0.02 | 0.0260, missed | 0.0223, missed | `make test-top` (`fairness_window`, seed 4 large, seed 1 small) |
| The same, quanta 1024 896 768 640 512 384 256 128 | within 0.02 | 0.0243, missed | | `make test-top` (`fairness_window`, seed 2) |
| Wait of a backlogged queue, quantum 256 on 1,024-bin spectra, in dispatches of each other queue | at most 1 | 4, missed | 4, missed | `make test-top` (`wait_small_quantum`) |
| Fairness, worst share deviation, mixed sizes | within 0.02 | 0.0174 | 0.0130 | `make test-top` (`fairness_mixed`) |
| Isolation, backlogged queues, worst cut | below 5% | 1.59% | 3.17% | `make test-top` (`isolation`) |
| Isolation, the review's sparse flooding case | below 5% | 0.96% | 2.72% | `make test-top` (`isolation_review`) |
| Isolation, sparse flooding queue with its interval quota at its share of the drain rate | below 5% | 0.13% | -3.00% | `make test-top` (`isolation_interval`) |
| The same over 1,024-cycle intervals | below 5% | -1.36% | 6.46%, missed | `make test-top` (`isolation_interval`, seed 2) |
| Isolation, sparse flooding queue at equal quanta, no interval quota | below 5% | 7.61%, missed | 13.52%, missed | `make test-top` (`isolation_sparse`) |
| Sums against the bit-exact model | exact | exact | exact | `make test-top` (every test) |
| Sums against the float64 model | within N/2 LSB | met | met | `make test-top` (`all_sums`) |
| Synthesis, worst setup slack at WC | 0 or more | +250.0 | +122.0 | `make synth`, `make synth-small` |
| Synthesis, area and cells (registers) | | 87,830 um2, 234,256 (58,758) | 45,381 um2, 124,063 (31,715) | `make synth`, `make synth-small` |
| Layout, setup WNS and TNS at WC | 0 or more | +408.1, 0.0 | +423.9, 0.0 | `make pnr BUILD=large`, `make pnr BUILD=small` |
| Layout, hold WNS and TNS at WC | 0 or more | +41.9, 0.0 | +44.4, 0.0 | the same |
| Layout, setup WNS and TNS at BC | 0 or more | +1047.8, 0.0 | +1055.8, 0.0 | the same |
| Layout, hold WNS and TNS at BC | 0 or more | +13.7, 0.0 | +12.1, 0.0 | the same |
| Layout, area, utilization and cells (macros) | | 93,014 um2, 47%, 271,058 (44) | 48,174 um2, 47%, 143,891 (23) | the same |
| Layout, routed nets, router DRC violations, wiring faults | every net, 0, 0 | 285,973 of 285,973, 0, 0 | 151,354 of 151,354, 0, 0 | the same |
| Routed netlist equal to the RTL | proved | equivalent | equivalent | `make equiv BUILD=... NETLIST=build/pnr/BUILD/rsy_top.v` |
| Netlist runs a top-level test | pass | `all_sums`, `random_spectra` pass, synthesized and routed | pass, synthesized and routed | `make gate-test BUILD=... [NETLIST=...]` |
| Netlist from X leaves reset with every control output known | pass | pass, synthesized and routed | pass, synthesized and routed | `make gate-reset BUILD=... [NETLIST=...]` |
| Line, branch and cover-point coverage of `rtl/` outside `rtl/dd/`, both builds together | 90%, every cover point | lines 99.5%, branches 99.2%, 63 of 63 cover points | | `make coverage` (`coverage-top`) |
| Mutants | all killed, at most two waived | 26 killed, 2 proved equivalent, 2 waived | | `make mutants` |

Both builds are laid out whole, not at reduced sizes, from one configuration
and one constraints file (`doc/layout.rst`). The scheduler's wait bound,
progress and safety properties are proved unbounded in both builds, with
aborts, halts, read errors, ring changes and charges left free, and the ring
and arbiter proofs are unbounded too (`make formal`, `dv/formal/*/README.rst`).
An eligible queue waits at most 4Q - 1 free-slot cycles, within the 4Q + 4
bound. Every deficit charge is proved to be subtracted exactly once from its
own queue's deficit, saturated at -2^25, within 6Q + 7 cycles of the charge (55
in the large build, 31 in the small), in both builds and with charges free in
every cycle for either slot (`dv/formal/sched/README.rst`, Charges). The random
regression and the netlist checks are described in `doc/verification.rst`.

## Release notes

Release 1.0.2 changes the register bank and the test runner:

- An APB access that is still open when the synchronized reset is released,
  because its setup phase or part of its access phase fell in reset, is
  decoded from the held APB inputs and completes in cycle R+2 as the access
  that the master presented (specification, Reset; `apb_reset_hold`, row S6
  of `doc/design_review.rst`).
- An entry of `dv/tests/known_failures.list` names the failure line it
  expects, and a listed run that fails in any other way fails the suite
  (`dv/tb/README.rst`, Known failures).
- Fairness is also measured over every 64-completion window with weights
  whose round-robin cycle does not fit a window (`fairness_window`, a listed
  known failure), and the wait of a queue whose quantum is smaller than its
  spectrum is stated and tested (`wait_small_quantum`).
- The specification states the first record index of a job without records,
  the completion order across queues, when the ERROR interrupt is set, and
  what an ENABLE written during an abort does.

Synthesis, layout, equivalence and the netlist runs were measured again for
this release.

Release 1.0.1 closes the 1.0 known issue that a deficit charge could replace
one still waiting for its job slot. In 1.0 the scheduler kept one waiting
charge per job slot, and a second charge of the slot before the first was
applied overwrote it. The lookup unit never sends such a charge, but nothing
in the scheduler prevented it. The scheduler now keeps one entry per queue,
and a charge that finds its queue's entry occupied is added to it, saturating
at 2^26 - 1. Subtracting the sum gives the same deficit as subtracting each
charge in turn, so the specification's arithmetic is unchanged. The sum is
kept in two halves with a deferred carry so that the add stays short, and the
apply stage and its two-cycle subtract are those of 1.0. Synthesis, layout,
equivalence and the netlist runs were measured again for this release. Added
in 1.0.1:

- the charge proofs of both builds (`dv/formal/sched/sched_charge*.sby`) and
  their checker assertions (`a_charge_*`), which take no rule from the lookup
  unit: a charge can come in any cycle for either slot,
- the scheduler unit tests `turnover`, which sweeps two jobs of one slot
  ending close together while the visits run, and `stacked`, which drives
  charges of one queue back to back while an earlier one waits, both checking
  every deficit exactly,
- a quick slot turnover in `random_queues`, and a testbench check that a job
  is charged at most once and only while it holds its slot.

## Known issues

- A flooding queue that posts each job only after its previous completion and
  has the same quantum as the backlogged queue cuts that queue's bins per cycle
  by 7.61% (large) and 13.52% (small) against the 5% target
  (`isolation_sparse`, listed in `dv/tests/known_failures.list`). The flooding
  queue stays below its quantum share even with its charges, so deficit
  round-robin gives it the extra engine time. The specification's Performance
  section gives the settings under which the target holds: backlogged queues
  (`isolation`), the review's weights (`isolation_review`), and the flooding
  queue's interval quota set to its share of the record drain rate
  (`isolation_interval`).
- That interval quota holds the target only while one interval's quota fits in
  the candidate FIFO. Over 1,024-cycle intervals the small build's cut is 6.46%
  (`isolation_interval small`, seed 2, listed in
  `dv/tests/known_failures.list`).
- Fairness over 64 spectra can be missed for weights whose deficit round-robin
  cycle does not fit a window whole. The worst deviation is 0.0260 (large,
  quanta 1024 512 512 256 256 256 128 128), 0.0243 (large, 1024 896 768 640 512
  384 256 128) and 0.0223 (small, 1024 512 128 128) against 0.02
  (`fairness_window`, listed in `dv/tests/known_failures.list`). Each round
  dispatches queue 0, but the small-quantum queues only in some rounds, so a
  window that holds more of the rounds without them gives the larger quanta
  more than their share. The figure depends on the order in which the queues'
  deficits start, which the descriptor read latencies set, and the values above
  are those of the listed seeds.
- The requirements' wait bound of one spectrum from each other queue is met
  only for a queue whose quantum is at least its spectrum size and that is not
  charged. A queue needs up to `ceil((nbins + C) / QUANTUM)` visits for a
  dispatch, where C is the sum of its charges since its previous dispatch, and
  every other queue can be dispatched at each of those visits (specification,
  Queues and scheduling). With a quantum of 256 on 1,024-bin spectra a queue
  waits for four dispatches of each other queue in both builds
  (`wait_small_quantum`).
- The small build's margin in the review's isolation case is thin: measured
  over 96 spectra instead of 256 it gives 4.89% at seed 3
  (`isolation_review small 3`).
- The equivalence check runs with the checker's rule for pulses on clock and
  reset nets turned off, because with it on the checker gives no answer on the
  reset synchronizer. Glitches on those nets are therefore not checked
  (`tools/README.rst`). Registers are matched freely, not one to one.
- The gate-level runs use no cell timing, and the netlist build of the
  testbench leaves out the bound checkers, the cover module and every test
  that reads nets inside the block.
- The fast corner's hold margin is 13.7 ps (large) and 12.1 ps (small). The
  RAM macros have one Liberty view, which is timed at both corners.
- The completion record's charge field is checked for every job against the
  credit stalls that the testbench counts on the issue stage's internal
  counter net, which is tied to `STALL_CREDIT`. It is checked from the ports
  alone only for a job running by itself (`charge_bound`).
- A write to a queue's QUANTUM restarts that queue's wait in the proved wait
  bound and progress properties, because a visit already in flight still
  carries the old quantum.
- In the top-level runs the charges of two jobs of one slot were never closer
  than 39 cycles (`random_queues`, 200 seeds per build), because the second
  job needs the first one's completion response. No top-level run therefore
  brings a charge close to a waiting one of its slot, and that case is reached
  only by the scheduler unit bench (`turnover`, `stacked`) and the proofs.
- `random_queues` does not rewrite `INTERVAL` during a run and does not
  measure DRR shares. Its abort timing tolerances (three and four cycles) are
  testbench allowances, and its per-interval check is left out for a queue
  that lost a completion to a halt. At the abort and completion boundary it
  accepts either status, which `abort_at_completion` pins for one job shape.
- Two mutants are waived because the specification leaves the behaviour they
  change open: m09 (which lane wins a bank conflict) and m25 (the search
  direction of the descriptor fetch arbiter). The mutant runner follows each
  drawn line through later edits with the git history, so it needs a full
  clone.
- `back_to_back_w` reaches a credit stall at a job boundary in only a few
  cycles of each run (8 in the small build), so its margin for that check is
  small. The test fails visibly if the stall disappears.
- Synthesis elaboration removes logic that no output reads before it looks for
  latches, so a latch in unread logic would not be reported by `make elab`.
- No top-level test checks that completion records of different queues are
  written in dispatch order, or what an ENABLE written while a queue's abort is
  in progress does, though the specification states both.
- The wait of a queue that has been charged (C above 0 in the wait bound) is
  not measured by any top-level test. `wait_small_quantum` writes no records.

## Tree dedispersion engine

The repository also holds a second top level, `rsy_dd_top`, the tree
dedispersion engine that produces the time series Rousay-HSU's spectra are
computed from. It reads a beam's filterbank over its own AXI4 master, computes
Taylor tree sums for every dispersion trial in passes of up to log2 R steps,
and writes one time series per trial back. Software drives it through an APB4
register bank and one descriptor ring, one pass per descriptor. Its
specification is `doc/dd_interface.rst`, and it shares the RAM, FIFO and reset
synchronizer wrappers with Rousay-HSU.

```
 APB4 ──► rsy_dd_regs ── ring registers, controls ──► rsy_dd_job (descriptor ring, validation)
                                                         │ job configuration
 AXI AR ◄── rsy_dd_fetch (walker, R row generators, table read-ahead, fill arbiter, tags) ◄┘
 AXI R ──► rsy_dd_rtn (tag table, beat counters, R row rings)
                      │
                      ▼
           rsy_dd_tree (row readers, realignment, log2 R step stages, round, saturate)
                      │
                      ▼
 AXI AW/W/B ◄── rsy_dd_out (beat assemblers, banked output buffer, bursts, completion) ──► irq
```

| Feature | Large | Small |
| --- | --- | --- |
| AXI data width | 512 | 256 |
| Network rows R, steps per pass | 16, 1 to 4 | 8, 1 to 3 |
| Output samples per cycle | 32 | 16 |
| Channels | 16 to 4,096 | 8 to 1,024 |
| Samples per row | up to 2^24 | up to 2^22 |
| Outstanding 512-byte reads and writes | 64 and 64 | 32 and 32 |

- Any pass from level s to s + k, 8- or 16-bit input, rounding to nearest
  even with a shift of 0 to 15 and saturation to 16 bits with a count.
- A per-row offset table on a first pass, read ahead of the walker, with its
  first burst read while the previous job runs.
- Every burst inside one 512-byte block, so none crosses 4 KB, whatever the
  rows' 64-byte alignment.
- Jobs one at a time in ring order, each reading only after the previous
  completion is acknowledged, so a chain of passes needs no ordering flag.
- Errors contained to their job (INVALID, RANGE, READ_ERROR, WRITE_ERROR,
  ABORTED), ring halts on descriptor and completion errors, 64-bit counters
  and a C register header, `sw/rsy_dd_regs.h`.

The RTL is in `rtl/dd/`, with the file lists `rtl/rsy_dd_large.f` and
`rtl/rsy_dd_small.f`. The testbench, models, checkers and tests are in
`dv/dd/`, and the engine's proofs in `dv/formal/dd_ring/` and
`dv/formal/dd_out/`. Every CI target covers both builds of the engine, and
`BLOCK=dd` takes it through synthesis, layout and the netlist checks. The
design is described in `doc/dd_design.rst` and the test plan in
`doc/dd_verification.rst`.

### Measured results

Throughput is in output samples per cycle as a fraction of 2R, from a job's
first row read to its last output B, with the memory latency uniform over 200
to 450 cycles. Slack is in ps at 2222 ps. The RTL measured is that of commit
e0ab386, the engine's last RTL change.

| Figure | Target | Large | Small | Measured by |
| --- | --- | --- | --- | --- |
| Top-level tests, both builds | all pass | 172 passed, 0 failed | | `make test` (`test-dd`) |
| Unit benches, both builds | all pass | 127 passed, 0 failed | | `make test` (`test-dd-job` and the other five) |
| Checker self-test, one planted fault per top-level assertion | every fault reported | 58 of 58 | | `make test` (`test-dd-checkers`) |
| Random regression, 200 seeds per build of `random`, `random_start` and `random_faults` | all pass | 600 of 600 | 600 of 600 | `make regress-dd SEEDS=200` |
| Outputs against the bit-exact model | exact | exact | exact | `make test` (every test) |
| Chains over all levels of C = 256 against the NumPy direct sum | exact | exact | exact | `make test` (`chains`) |
| Pulse along a sweep of d samples over noise | peak at trial d | met | met | `make test` (`pulse`) |
| Throughput, k = log2 R, 16-bit rows, C = 256, T_out = 4,096, lowest over 5 seeds | at least 0.90 | 0.954 | 0.959 | `make throughput-dd SEEDS=5` (`throughput_wide`) |
| The same with 25% of R beats stalled | at least 0.70 | 0.729 | 0.738 | `make throughput-dd SEEDS=5` (`throughput_wide_stall`) |
| The same with 8-bit rows and the stalls | at least 0.90 | 0.962 | 0.981 | `make throughput-dd SEEDS=5` (`throughput_narrow_stall`) |
| Next job's first row AR after the previous completion's B | within 32 cycles | 14 | 14 | `make throughput-dd SEEDS=5` (`start_gap`) |
| The same for a table job, whose first table AR comes 9 cycles after its descriptor's last beat | within 32 cycles | 17 | 17 | `make throughput-dd SEEDS=5` (`start_gap_table`) |
| Throughput at every 64-byte residue of `OUT_PITCH` modulo 512, on 16-bit rows without stalls and on 8-bit rows with the stalls, lowest over 5 seeds | at least 0.90 | 0.950 | 0.957 | `make throughput-dd SEEDS=5` (`throughput_pitch`) |
| Table jobs at T_out = 256 against the same jobs without a table (below), lowest over 5 seeds | at least 0.95 of their rate | 0.987 | 0.990 | `make throughput-dd SEEDS=5` (`throughput_table`, `throughput_table_behind`) |
| Line, branch and cover-point coverage of `rtl/dd/`, both builds together | 90%, every cover point | lines 100.0%, branches 99.8% (1 branch missed), 202 of 202 cover points | | `make coverage` (`coverage-dd`) |
| Proofs (small build, unbounded unless a depth is given) | pass | 20 of 20 pass: 13 proofs unbounded, the ring wait bounded at 20 cycles, 6 cover runs reached | | `make formal` |
| Mutants of the engine's units | all killed, at most two waived | 26 killed, 3 proved equivalent, 1 waived | | `make mutants` |
| Synthesis, worst setup slack at WC | 0 or more | +141.8 | +198.2 | `make synth BLOCK=dd`, `make synth-small BLOCK=dd` |
| Synthesis, area and cells (registers) | | 108,745 um2, 303,027 (80,064) | 50,104 um2, 122,519 (31,048) | the same |
| Layout, setup WNS and TNS at WC | 0 or more | +204.9, 0.0 | +542.8, 0.0 | `make pnr BLOCK=dd BUILD=large`, `BUILD=small` |
| Layout, hold WNS and TNS at WC | 0 or more | +58.8, 0.0 | +58.3, 0.0 | the same |
| Layout, setup WNS and TNS at BC | 0 or more | +948.0, 0.0 | +1095.5, 0.0 | the same |
| Layout, hold WNS and TNS at BC | 0 or more | +18.8, 0.0 | +19.3, 0.0 | the same |
| Layout, area, utilization and cells (macros) | | 115,304 um2, 47%, 351,464 (42) | 52,756 um2, 47%, 139,474 (21) | the same |
| Layout, routed nets, router DRC violations, wiring faults | every net, 0, 0 | 365,516 of 365,516, 0, 0 | 146,458 of 146,458, 0, 0 | the same |
| Routed and synthesized netlists equal to the RTL | proved | equivalent | equivalent | `make equiv BLOCK=dd BUILD=... [NETLIST=...]` |
| Netlist runs top-level tests | pass | `shapes`, `random` pass, synthesized and routed | the same | `make gate-test BLOCK=dd BUILD=... [NETLIST=...]` |
| Netlist from X leaves reset with every control output known | pass | pass, synthesized and routed | the same | `make gate-reset BLOCK=dd BUILD=... [NETLIST=...]` |

The table-throughput jobs are each one pass at C = 256, s = 0, k = log2 R,
shift log2 R and T_out = 256 over the same 16-bit rows (L = T_out + 2^k + 7,
`IN_PITCH` 576 bytes), with `OUT_PITCH` 512 bytes and no R stalls. Table
entries are drawn from 0 to 8 samples, so every window starts in its row's
first beat and ends in the same beat as without a table, and the row reads are
the same. The table starts either at the start of a 512-byte block (one burst)
or 64 bytes before a block's end (two bursts). Each job runs alone
(`throughput_table`) or behind a lead job without a table, and the two-burst
table also behind a lead with a two-burst table (`throughput_table_behind`).

Both builds are laid out whole from the configuration and constraints file of
Rousay-HSU, with the block chosen by `BLOCK` (`doc/layout.rst`). The proofs,
their depths and the rules they assume of the units around them are listed in
`dv/formal/dd_ring/README.rst` and `dv/formal/dd_out/README.rst`, and each
property also runs as a concurrent assertion in every engine test.

### Release notes

Release 1.0.1 changes the output buffer, the job unit and the register bank:

- The output buffer places rows p and p + 4 in different banks, and the
  output scheduler issues the bursts of one beat by bank row, then bank, so
  that no legal `OUT_PITCH` keeps the W reads on one bank. Every 64-byte
  residue of the pitch modulo 512 meets the Performance targets
  (`throughput_pitch`, `out:rate_pitch`, row C13 of `doc/design_review.rst`).
- No job starts after the PREADY cycle of a CTRL write that clears ENABLE or
  sets ABORT (`start_enable_clear`, row C14).
- No table AR of a held descriptor discarded by an abort, a ring register
  write or `DESC_TAIL` is first offered after cycle P+1, P being the write's
  PREADY cycle, as the specification states under Controls (`table_discard`,
  row C15). Every `DESC_TAIL` write delays by a cycle a held descriptor's
  first table AR that falls due in P+2.
- The specification states the completion record's cycle count as A - S and
  puts INVALID in the status order.

Synthesis, layout, equivalence and the netlist runs were measured again for
this release.

Release 1.0 is the engine's first release. Since its first landing it has
gained its coverage, proofs, layout and netlist checks, and these fixes:

- The output writer's start race is closed. A short job (INVALID, RANGE on its
  first super-group, an early read error or an abort) whose set-up ended in
  the cycle of the next job's start let the new job run before its own row
  addresses were set. A start now clears every set-up state of the previous
  job (`start_race`, `out:start_race`, row C8 of `doc/design_review.rst`).
- `DESC_TAIL` written behind the fetch pointer made the engine read through
  the whole 16-bit index space. Only the slots the tail posts are fetched now,
  and a descriptor read, validated or held in a slot that a tail written back
  no longer posts is withdrawn (`tail_back`, row C10).
- An error on a table burst stopped its job a cycle later than one on a row
  burst (row C9).
- The specification now gives at the ports the cycle in which a job stops
  after an error response or an abort, the last AR and AW it can still offer
  and its record's cycle, the cycle a register read samples, the start rule of
  a table job, and what a `DESC_TAIL` written back does. The stop and abort
  tests check these at the ports (`stop_drain`, `stop_table`, `reg_sample`,
  rows C11 and C12).

### Known issues

- Whole-job progress is not proved. The proofs bound, each within a stated
  memory wait, the W path, the output address issue, the record, the next
  job's start after a record's B, the descriptor AR and the network's offer
  apart from the cycles a row waits on its ring, but not those ring waits
  (fill grant, row AR acceptance, beat landing, ring port refusals) or the
  output buffer's acceptance, so that a job with output reaches its record is
  checked only in simulation (`a_order_progress`). The ring wait
  proof is bounded (20 cycles) and leaves out a row waiting for its next
  stream, the ring proofs assume that a tag is given to one burst at a time
  (checked in simulation by `a_tag_unique`), and no engine proof runs in the
  large build (`doc/dd_verification.rst`, Proofs).
- Some planted faults are caught by one test only: a descriptor AR waiting
  behind row reads only by the fetch unit bench, an offered output AW
  withdrawn at a stop only by `stop_drain` (small, seed 181), a grant with no
  free ring slot only at the top level, and a ring write after an error beat
  only by the return unit bench.
- At T_out = 256 a pass sustains only about 0.48 (large) and 0.50 (small) of
  2R (`make throughput-dd SEEDS=5`, `throughput_table`), against 0.96 at
  T_out = 4,096. The specification sets its targets at T_out = 4,096 only. Short row windows fill 512-byte
  bursts only partly, so the outstanding reads cover less of the memory
  latency.
- A ring write always wins the ring's RAM port, so a run of back-to-back R
  beats to one ring longer than about 22 cycles (large) or 46 (small) stalls
  the whole network, as the specification's rule implies.
- A stopped job's completion record can come up to 32 (large) or 64 (small)
  cycles after the rule's cycle while rows drain, as the specification
  allows. The largest delay seen in the tests is one cycle, so the bound is
  checked but never approached (`stop_drain`).
- RANGE is found inside the engine and has no event at the ports. Its stop is
  checked by the flow checker on internal nets, and `range_write_error` takes
  the job's last row AR as the time of RANGE. Its RANGE-first case relies on
  the walker checking only a few super-groups ahead of the output, which the
  specification allows but does not require.
- Six register tests (`counters`, `wait_out_handshake`, `status_busy`,
  `irq_meet`, `counter_carry`, `counter_wrap`) still read or preset nets
  inside the block, and `counter_hold` presets the HI halves through the
  register bank. They are left out of the netlist runs.
- `largest_job` runs one shape per build and checks its outputs in memory, not
  beat by beat at the port, and it leaves the last 17 (large) or 9 (small)
  samples of each row unread. A window ending at the end of a row of the
  largest L cannot be built, because offsets are 16 bits. It is also left out
  of the coverage run, which it would lengthen by several minutes.
- `random_faults` keeps at most four jobs in flight, does not check jobs in
  flight at a reset, and cannot read back the status of a job whose record B
  failed, because the memory drops that record. With ENABLE written during an
  abort it checks only that fetching resumes and the interrupt is set.
- One branch of the output scheduler (the last `else` of its held burst
  selection) is never taken. It is counted as missed, not excluded.
- The mutant m44 is waived as behaviour the specification leaves open, as
  `dv/mutants/README.rst` explains. The proofs of m43 and m46 assume that the
  table reader's buffer macros give the same read data in both copies, and
  that its unreset burst order list starts equal.
- No checker asserts the output scheduler's issue order. The rate tests guard
  it, but in the large build the bank map alone meets the targets, so a change
  of the order there would go unnoticed. At odd pitch residues in the large
  build each round holds two rows of one bank, so two 8-beat bursts of one
  bank follow each other, and at the end of a super-group one bank can be read
  for up to 23 beats (large) or 30 (small). The lowest rate measured over the
  residues is given above (`throughput_pitch`).
- The output slot proof (`out_slot`) leaves the data free, so it does not
  check which row's beat is written into a slot. The unit bench's data compare
  checks the writer's bank map.
- The last cycle in which a discarded descriptor's table AR can be first
  offered (P+1) is checked at the ports by `table_discard` alone. The
  top-level assertions `a_table_in_job` and `a_table_address` follow the
  preview of the held descriptor, which the job unit's assertions tie to the
  write. No top-level test places a `DESC_TAIL` write that leaves a held table
  descriptor posted and delays its first table AR.
- No directed test aborts an invalid descriptor while it runs.
  `random_faults` requires status ABORTED for such a job but does not count
  how often its aborts meet one.
- The equivalence check of the engine runs with the same job as Rousay-HSU's,
  so glitches on the clock and reset nets are not checked, and a fault that
  only a long input sequence reaches may take the check's whole budget before
  it fails (`doc/layout.rst`). The gate-level runs use no cell timing.
