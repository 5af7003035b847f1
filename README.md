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
- Ring buffers of 4,096 samples per channel under a (64,57) extended Hamming code.
- Admission against each window's overwrite deadline, a 16-entry event queue with refusal
  runs, and one overflow record per refused trigger.
- A radix-2^2 single-path delay feedback 1,024-point FFT with convergent block floating point,
  real split and inverse split, shared by the forward and inverse transforms of every pass.
- Optimal filter with a check copy of the product, coarse peak search and exact one-point
  refinement of amplitude and delay, and a chi-square.
- Coefficient store with per-set test-and-hold, APB load protocol and CRC-32 read-back.
- Triple-voted configuration registers, event and overflow records with CRC-32.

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

`make test` is the test command that CI runs, after `make lint` and before `make elab`.

## Measured results

## Known issues
