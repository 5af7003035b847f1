# Linhares-PSD

Linhares-PSD is a 12-channel, 14-bit, 500 kS/s pulse classifier for a cryogenic detector
tower, written in SystemVerilog. It triggers on a decimated FIR, keeps the last 4,096 samples
of every channel in ECC-protected ring buffers, and runs a 2,048-sample frequency-domain
optimal filter through one block-floating-point FFT pipeline. Each trigger leaves as one
CRC-protected record on a 32-bit AXI4-Stream port. Configuration and coefficient loads use
APB4. The whole block runs on one 64 MHz clock.

```
 ADC bus ─► lh_front ──samples──────────► lh_ring  (12 x 1024x64, SECDED)
              │ events, pulse marks          │ windows
              ▼                              ▼
           lh_sched ──passes──────────► lh_fft ◄────► lh_of ◄── lh_cstore
              │ ▲ channel results ◄──────────────────────┘         ▲
              ▼                                                     │
           lh_out ──► AXI4-Stream records      APB4 ── registers, loads
```

Two variants are built from one top: `lh_psd_c` (Linhares-PSD-C, with the classifier) and
`lh_psd_r` (Linhares-PSD-R, with raw windows in the records instead).

## Features

- ADC bus of twelve time-multiplexed channels, decimation by 8 and a 64-tap FIR trigger with
  per-channel thresholds and holdoff, a coincidence window with multiplicity, and pulse marks
  for pile-up.
- Ring buffers of 4,096 samples per channel under a (64,57) extended Hamming code, with a
  background scrub of the words written since reset.
- Admission against each window's overwrite deadline, a 16-entry event queue with refusal
  runs, and one overflow record per refused trigger.
- A radix-2^2 single-path delay feedback 1,024-point FFT with convergent block floating point,
  real split and inverse split, shared by the forward and inverse transforms of every pass.
- Optimal filter with a check copy of the product, coarse peak search and exact one-point
  refinement of amplitude and delay, and a chi-square.
- Coefficient store under a (64,51) extended BCH code (double-error correcting, triple-error
  detecting) with a two-cycle decoder, write-back of corrected words, a scrubber that checks
  each set's CRC-32, an error log read over APB, per-set test-and-hold, and the APB load
  protocol with CRC-32 read-back.
- Triple-voted configuration registers and set state, kept as three copies through
  synthesis, and event and overflow records with CRC-32.
- A C register header in `sw/lh_psd_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `lh_psd_c.f` and `lh_psd_r.f` file lists |
| `dv/` | testbenches, bus-functional models, the Python reference model, test inputs |
| `doc/` | specification (`interface.rst`), microarchitecture, unit notes, design review |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | C register header |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 with NumPy.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants |
| `make test` | unit testbenches, model self-checks and top-level tests at reduced counts |
| `make elab` | Yosys reads both variants and checks for latches, loops, undriven and multiply driven nets |
| `make accept` | top-level acceptance tests at full counts |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/table.tsv`, each on a copy of the tree |
| `make synth` | synthesis of both variants with the OpenROAD flow's Yosys step, timed with OpenSTA inside OpenROAD |

`make test` is the test command. CI (`.ci/run`) runs `make lint`, `make test`, `make elab` and
`make mutants`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Amplitude error against the double-precision filter, SNR above 20 | 0.3% rms | 0.0026% rms over 138 channels (12 events) | `make test` (`physics`) |
| Delays equal to the floating-point argmax | 99% of events | 12 of 12 events | `make test` (`physics`) |
| Cycles per 12-channel event, first window read to last result | 40,000 | 33,763 | `make test` (`cycles`) |
| Overflow records at Poisson 500 events/s | none | none in 60 triggers per variant | `make test` (`burst_500`) |
| Pass rhythm of the shared FFT | within the admission charges (60 and 20 sample periods) | first pass about 7,270 cycles, each further pass 2,421 cycles | `make test` (`unit-fft`) |
| Synthesized size with SRAM macros | none | -C: 603,295 cells, 16.5 mm2. -R: 603,205 cells, 16.5 mm2 | `make synth` |
| Worst setup slack at 64 MHz, slow corner, before placement, unbuffered | 0 ns or more | -C: -64.4 ns. -R: -68.7 ns | `make synth` |
| The same with high-fanout nets buffered | 0 ns or more | -C: -37.2 ns. -R: -37.3 ns | `make synth` |
| Deliberate test bugs caught | all, at most two waived as equivalent | 30 of 30, none waived | `make mutants` |

The acceptance tests at full counts (`make accept`) were not run for these figures. The
synthesis figures were measured before the coefficient store's error log was added.

## Known issues

- The classifier (lh_class) is not built. Every -C record carries CLASS 15, "class not valid".
- The -R raw-window selection, payload and trailer are not built. -R records carry no raw windows.
- The datapath checks are not built: the Parseval checks, the linear check at the coarse peak,
  the duplicated peak search, neighbour recomputation, chi-square and baseline, and the retry.
  No record gets "check failed" or "retried", and the upset campaign does not exist yet.
- Ring double errors are counted but not entered in an error log. CNT_TMR counts the register
  file's voted copies only, not those of the store and the scheduler.
- `make synth` misses 64 MHz. The first attempt gave -633.5 ns, set by the unbuffered reset
  net. With the reset net left to the layout flow, the unbuffered worst slack is set by
  high-fanout nets (the queue-head select of the 1,248-bit record descriptor is the worst).
  With those nets buffered the worst path is the read of a flop-built delay line in the FFT's
  second normalizer (-37.2 ns in -C, -37.3 ns in -R). Placement and `make pnr` were not run.
- `make accept` has not been run. A separate 400-event physics run gave delays equal on exactly
  99.0% of events (four slow-pulse channels one sample off), which is on the limit.
- Coverage, formal proofs and the gate-level netlist test are not set up.
- lh_of may hold the split's output for at most 372 cycles per frame. A longer hold would
  overwrite the reorder buffer, and only a simulation assertion guards it.
- The GF(2^6) multiplier gate counts in the BCH note are derived by applying the
  reference paper's steps, because parts of its formulas were not legible.
