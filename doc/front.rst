ADC input and trigger
=====================

``lh_front`` takes the ADC bus, forwards every accepted beat to the rings and finds events. It
is a short pipeline of five blocks: ``lh_front_bus`` (beat acceptance, sample index, bus
errors), ``lh_front_decim`` (block sums), ``lh_front_fir`` (history RAM and two
multiply-accumulators), ``lh_front_fire`` (threshold and holdoff) and ``lh_front_coinc``
(windows, events and pulse marks).

Normal operation
----------------

The ADC bus and ``timestamp_i`` are registered at the port before any logic, because the bus
arrives with 4 ns of input delay. The -R netlist missed 64 MHz by 1.48 ns from the channel input
to the period timestamp before this register was added. In ``make synth`` no path of
``lh_front`` fails in either variant after ``repair_timing``, and its block layout meets its
targets (Layout, Present settings). The port register's valid flop is reset, so a beat during
reset is dropped and a beat in the first cycle after reset is accepted, as before. The
timestamp is registered alongside, so a period still takes the timestamp of the cycle of its
channel-0 beat.

The beat acceptance sits between the port register and the flops of ``smp_o``. A beat is
accepted if it is a channel-0 beat, or if a period is open and its channel is below 12 and not
yet seen in that period. The
index of the next period is kept in a register of its own, so no incrementer sits between the
bus and the sample index.

The decimator does not use ``smp_o``. The bus loads a second sample register in every cycle and
a one-hot channel register for accepted beats, and every channel has its own adder. The sum
update then needs no channel multiplexer and stays near the decimator, wherever the ring inputs
pull the ``smp_o`` register.

The channel-0 beat of every eighth period hands the twelve block sums to the FIR. For each channel
pair the FIR writes the two new sums into the history RAM and then reads the 64 history words of
the pair, one per cycle. Both channels of a word share the tap, so one tap multiplexer feeds both
multipliers. Read, read data, 17x16 product and 40-bit accumulate are four registered stages.
The read data is registered apart from the product because the macro's clock-to-output delay
leaves too little of the cycle for the multiplier. The six pairs take 390 of the 1,024 cycles
of a block. The history RAM is one ``lh_ram_1p`` of 512 x 34
bits. Word ``{p, m mod 64}`` holds ``d[2p][m]`` in bits 16:0 and ``d[2p+1][m]`` in bits 33:17.
``S[m]`` and ``S[m-1]`` of every channel are kept in flops.

Block ``m`` is decided when period ``8m+16`` opens. The threshold and holdoff compares are
registered first, then the firing mask, then the window state. Holdoff uses a saturating count of
blocks since the last firing, which reset sets to 65,535, so a channel that has not fired since
reset always passes. A window keeps the first firing of each channel apart from the later ones in
two 16 x 12 bitmaps by block offset. At the close a passed window clears its first-firing map,
and whatever is left in the maps then drains as pulse marks, one per cycle, lowest block first,
then lowest channel. Every row finds its lowest channel in parallel with the search for the
lowest busy row, and the two one-hot results clear the mark. The offset and the close of the
next decision are registered in the cycle before it, when the window state and
``COINC.WINDOW`` have settled.

Output timing
-------------

Cycle ``t`` is the second cycle after the channel-0 beat of period ``8m+16``, when
``period_start_o`` is high. ``smp_o``, ``period_start_o`` and ``bus_err_o`` always follow their
beat by two cycles, one for the port register and one for the output flops.

==================  ===========================================================================
Cycle               Action
==================  ===========================================================================
``t``               RUN, CH_EN, THRESH, HOLDOFF and COINC are sampled for block ``m``
``t + 3``           event of a window closed by block ``m``
``t + 4 + i``       pulse mark ``i`` of that window
``t + 2 + 65p``     history write of pair ``p`` of block ``m + 1``
``t + 395``         FIR sums of block ``m + 1`` final (taps are read during the run)
==================  ===========================================================================

A close yields at most 96 marks (window 15, every channel firing every second block), so the
last leaves by ``t + 99``, inside the period. ``armed_o`` rises when ``now_o`` becomes 512.

Special cases
-------------

* Reset clears the control flops and the decimator sums. The history RAM keeps its contents,
  and the arming rule keeps stale history from firing.
* A window keeps the ``COINC.WINDOW`` sampled at its opening decision, so a write during an open
  window applies from the next window. ``COINC.MULT`` is sampled at the close.
* ``COINC.MULT`` 0 and 1 behave alike, because a window always holds its opening firing.
* The marks need periods of at least 100 cycles and the FIR blocks of at least 400 cycles.
  Assertions check both.

Verification
------------

``make unit-front`` runs ``prep.py``, whose NumPy model follows the interface specification, then
the testbench, then ``check.py``. Every logged output is compared with the model cycle for cycle,
and every FIR sum from block 63 on by value. The stimulus has three reset segments. The first
reset falls inside a FIR run and the second while marks leave. CH_EN is also written in cycle
``t`` and in cycle ``t + 1`` of some decisions, and COINC.WINDOW during open windows. Figures
for the fixed seed:

=================================================  ======================
Item                                               Count
=================================================  ======================
cycles                                             1,394,196
accepted beats, periods, bus-error cycles          129,557, 10,891, 1,741
FIR sums compared                                  14,028
firings, events, failed windows, pulse marks       1,756, 174, 48, 923
crossings held off, disabled, RUN low, not armed   443, 161, 148, 257
later firings in a window, most marks at a close   592, 29
=================================================  ======================
