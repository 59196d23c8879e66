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

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | The self-checking top-level suite on both builds |
| `make elab` | Synthesis elaboration of both builds: no latch, loop, undriven or multiply driven net |

The test command that CI runs is `make lint test elab`.

## Measured results

Results are filled in from the make target named beside each figure.

## Known issues

The list is kept in the same order as the specification.
