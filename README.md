# Rousay-HSU

Rousay-HSU is a harmonic summing engine for real-time FFT periodicity search.
It reads whitened power spectra over one AXI4 master, folds every output bin
into nested 2- to 32-harmonic sums (16 in the small build) at one bin per cycle
on every level, keeps the bins that pass a per-level threshold and a
local-maximum window, and writes candidate records and a completion record per
spectrum back over the same port. Eight job queues (four in the small build)
share the engine under deficit round-robin with per-queue candidate quotas.

The RTL is Verilog-2005 and the testbench SystemVerilog. The specification is
`doc/interface.rst`. The tool flow, and which tool runs each step, is described
in `tools/README.rst`.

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

## Using it

The RTL is in `rtl/`, with one file list per build (`rtl/rsy_large.f`,
`rtl/rsy_small.f`) and behavioural models of the RAM macros for simulation in
`rtl/macros.f`. The register header for software is `sw/rsy_regs.h`. The
testbench, models, checkers, proofs and mutant table are in `dv/`, the
synthesis constraints in `syn/` and the documents in `doc/`:
`doc/interface.rst` (specification), `doc/design.rst`, `doc/verification.rst`
and `doc/design_review.rst`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, and the register header through the C compiler |
| `make test` | Unit benches and the top-level suite on both builds in the simulator |
| `make elab` | Synthesis elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make formal` | The ring and scheduler proofs |
| `make mutants` | Every deliberate test bug of `dv/mutants/mutants.tsv` against its test or proof |
| `make coverage` | The top-level suite in Verilator: line, branch and cover-point coverage |
| `make synth`, `make synth-small` | Full-size synthesis at 2222 ps on ASAP7 |

The test command, which `.ci/run` runs, is
`make -k lint test elab formal mutants coverage`.

## Measured results

| Figure | Target | Large | Small | Measured by |
| --- | --- | --- | --- | --- |
| Test runs (unit benches and top level) | all pass | 167 passed, 0 failed, 2 known failures | | `make test` |
| Throughput, one 2^20-bin job (bins per cycle) | at least 0.95 | 0.9993 | 0.9990 | `make test` (`throughput`) |
| Throughput, back-to-back 2^20-bin jobs | at least 0.95 | 0.9997 | 0.9994 | `make test` (`throughput_b2b`) |
| Fairness, worst share deviation, unequal weights | within 0.02 | 0.0000 | 0.0000 | `make test` (`fairness_weights`) |
| Fairness, worst share deviation, mixed sizes | within 0.02 | 0.0174 | 0.0130 | `make test` (`fairness_mixed`) |
| Isolation, backlogged queues, worst cut | below 5% | 1.59% | 3.17% | `make test` (`isolation`) |
| Isolation, the review's sparse flooding case | below 5% | 0.96% | 2.72% | `make test` (`isolation_review`) |
| Isolation, sparse flooding queue at equal quanta | below 5% | 7.61% | 13.52% | `make test` (`isolation_sparse`), missed |
| Sums against the bit-exact model | exact | exact | exact | `make test` (every test) |
| Sums against the float64 model | within N/2 LSB | met | met | `make test` (`all_sums`) |
| Worst setup slack at 2222 ps, slow corner | 0 or more | -0.2 ps | +6.0 ps | `make synth`, `make synth-small` |
| Synthesized area | | 87,346 um2 | 45,094 um2 | `make synth`, `make synth-small` |
| Cells (registers) | | 231,457 (58,074) | 122,735 (31,248) | `make synth`, `make synth-small` |
| Line, branch and cover-point coverage, both builds together | 90%, every cover point | lines 99.9%, branches 99.5%, 63 of 63 cover points | | `make coverage` |
| Mutants | all killed, at most two waived | 26 killed, 2 proved equivalent, 2 waived | | `make mutants` |

The ring and scheduler proofs pass in `make formal`, and
`dv/formal/*/README.rst` gives what each proves and to what depth.

## Known issues

- The large build misses 2222 ps in synthesis by 0.2 ps (`make synth`) after
  three rounds of RTL fixes. The worst path is the deficit subtract and
  saturate in the scheduler (`rsy_sched_drr`). The small build meets the clock.
- A flooding queue that posts each job only after its previous completion and
  has the same quantum as the backlogged queue cuts that queue's bins per cycle
  by 7.61% (large) and 13.52% (small) against the 5% target
  (`isolation_sparse`, listed in `dv/tests/known_failures.list`). The flooding
  queue stays below its quantum share even with its charges, so deficit
  round-robin gives it the extra engine time. With the review's weights
  (`isolation_review`) and with backlogged queues (`isolation`) the target is
  met.
- The small build's margin in the review's isolation case is thin: measured
  over 96 spectra instead of 256 it gives 4.89% at seed 3
  (`isolation_review small 3`).
- Layout (`make pnr`), the equivalence check of the routed netlist and the
  gate-level test from unknown state are not built yet, so neither build has
  been placed and routed.
- The scheduler's wait-bound and progress proof is bounded to 30 cycles in a
  narrowed environment (no aborts, ring resets or errors, quanta and bin counts
  below 2^10). The safety properties are proved unbounded.
- Two mutants are waived because the specification leaves the behaviour they
  change open: m09 (which lane wins a bank conflict) and m25 (the search
  direction of the descriptor fetch arbiter). The mutant runner follows each
  drawn line through later edits with the git history, so it needs a full
  clone.
- The completion record's charge field is checked exactly only for jobs with no
  candidates. The counters' LO/HI coherence is checked only while the HI halves
  are zero. The exact same-cycle collision of an abort and its queue's dispatch
  was reached in 1 of 42 timed trials, so that case rests on the checker's
  assertion more than on the tests.
- `back_to_back_w` reaches a credit stall at a job boundary in only a few
  cycles of each run (8 in the small build), so its margin for that check is
  small. The test fails visibly if the stall disappears.
- Synthesis elaboration removes logic that no output reads before it looks for
  latches, so a latch in unread logic would not be reported by `make elab`.
