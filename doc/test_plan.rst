Test plan
=========

Verification runs at two levels. Every unit has a self-checking testbench whose expected values
come from a Python reference written from the specification. The top level is driven through
bus-functional models for the ADC bus, APB and a backpressuring stream sink, and every record
is compared field by field with the bit-accurate transaction model in ``dv/model``. A
double-precision NumPy optimal filter is the physics reference. ``make test`` runs all of it at
reduced counts, and ``make accept`` runs the top-level acceptance tests at full counts.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Target
     - What it shows
   * - ``unit-front``
     - FIR sums, firing with threshold, holdoff, RUN and CH_EN, arming from block 64,
       coincidence with multiplicity, pulse marks, timestamps, every bus-error kind, reset in
       mid-stream, all against a cycle-exact NumPy reference.
   * - ``unit-ring``
     - Packing, SECDED correction and detection under injected flips, baselines, gap-free
       windows across the ring wrap under write collisions, overrun, and the background scrub
       with its cancelled write-backs.
   * - ``unit-sched``
     - Admission arithmetic, refusal runs, a full queue with one channel enabled, late starts
       under a stalled output, pile-up before and after T, set holds, overrun, retries and
       their charges at pass latencies close to the charges, sequence continuity and reset in
       mid-traffic.
   * - ``unit-fft``
     - Bit-exact forward and inverse transforms with exponents against a NumPy model of the
       specified arithmetic, the error against ``numpy.fft`` within the block-floating-point
       bound, and the pass rhythm against the admission charges.
   * - ``unit-of``
     - Bit-exact products, check copies, coarse peaks, refinement, AMP and CHI2, including
       ties, wrapping neighbours, saturation and clamping.
   * - ``unit-cstore``
     - Loads, commits, holds, the begin and hold race, read latency and priority, every 1- and
       2-bit error corrected and written back, every 3-bit error detected, the scrub walk and
       its discarded verdicts (DR3).
   * - ``unit-bch``
     - The GF(2^6) multiplier over all operand pairs, the encoder against ``galois.BCH``, every
       1- and 2-bit error corrected and every 3-bit error flagged.
   * - ``unit-out``
     - Register reset values, every PSLVERR case, counters, voted-copy upsets, record packing
       and CRC under five backpressure patterns, reset in mid-record.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it shows
   * - ``smoke``, ``registers``
     - One event through every channel in both variants, and the register map.
   * - ``physics``
     - Fast and slow pulses on baselines of -6,000, 0 and +2,000 LSB against the
       double-precision filter (DR8, DR9, R2).
   * - ``burst_500``
     - Poisson triggers at 500 events/s with no overflow record (DR1), with backpressure and
       a long stall in -R.
   * - ``burst_high``
     - Triggers above the capacity, with and without backpressure: overflow records and
       contiguous sequence numbers.
   * - ``ringwrap``, ``pileup``, ``saturated``
     - The corner cases of the requirements.
   * - ``cycles``
     - EVENT_CYCLES of a 12-channel event against the 40,000-cycle target (DR13).
   * - ``reload``, ``dr2_reload_hold``
     - A set rewritten while other channels run, and a begin between a pass's issue and its
       first coefficient read (DR2).
   * - ``dr4_reset_midrun``, ``dr4_arming``
     - Reset in mid-traffic with pulses inside and after the first 512 samples (DR4).
   * - ``dr12_first_cycle``, ``reset_in_flight``
     - Accesses in the first cycle after the internal reset, and a reset with jobs in flight.

Planned tests
-------------

These cases belong to parts that are not built yet. Each rule is already in the specification.

* Upset campaign: 2,000 forced registers in the transform and the filter, at least 99% of the
  amplitude-moving upsets caught and re-run, misses listed per register group (DR7).
* Upsets in a neighbour's refinement accumulator and in the baseline register caught by their
  duplicates (R3).
* A double check failure near the deadline flags the pending retry as overrun (DR11).
* A 3-bit error in a classifier weight word gives CLASS 15 on the same event (R5), and the
  classifier acceptance over SNR 20 to 2,000 (DR10).
* -R with a one-in-five sink, a 4 ms stall during a raw readout, and a long run with every event
  selected (DR5, DR6).
* The synthesized netlist in Icarus with one copy of a voted register forced (R1).
