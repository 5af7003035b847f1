Ring buffers
============

``lh_ring`` keeps 4,096 samples of every channel and reads them back for the passes. Each
channel has its own ``lh_ring_bank``, one ``lh_ram_1p`` of 1,024 words of 64 bits. The packer
``lh_ring_pack`` writes the banks, ``lh_ring_pre`` reads the baseline words of a pass, and
``lh_ring_win`` streams its window. ``lh_ring_scrub`` checks every ring in the background. In
-R the raw readout, a fourth reader inside ``lh_ring`` itself, sends the windows of a selected
record to ``lh_out``. ``lh_ring_log`` keeps the double errors that the readers find.
``lh_ring_enc`` and ``lh_ring_dec`` build and check the code, whose construction is in ``lh_ring_code_pkg``.

Writes
------

The ring registers the sample bus on entry (``smp_valid_q`` and ``smp_q``), and the packer
works from that register, one cycle behind ``smp_i``. The packer holds the four lanes and a
saturation bit per channel. A beat of sample ``s`` loads lane ``s mod 4``. The lane-3 beat goes
straight into the word, which is encoded and wins the port of word ``(s >> 2) mod 1024`` in the
cycle after its ``smp_valid_i``, ahead of any read. The RAM writes it in the next cycle (see
Macro port). The saturation bit restarts on lane 0 and clears after the write. A missing lane
keeps its old value.

A channel-0 beat of lane 3 marks channels 1 to 11 as due, and each lane-3 beat clears its
channel. The next channel-0 beat writes the word of every channel still due, all in its own
cycle, with lane 3 as the channel last received it (zero after reset). Each channel has its own
encoder and each bank its own write data register for this reason. Channel 0 opens every
period, so its lane 3 is never missing.

``overrun_o`` is high in the cycle after a write when, in the write cycle, ``lock_valid_i`` was
high and ``s - lock_sidx_i`` (mod 2^32, signed) was at least 4,096, with ``s`` the sample index
of the lane-3 beat. The write cycle is the cycle after the beat's ``smp_valid_i``, so
``overrun_o`` comes two cycles after it. The lock inputs are not registered with the sample,
because the compare must see the lock that holds when the word is really overwritten, and
``lh_sched`` takes ``overrun_o`` as the verdict on the lock it showed in the cycle before.

Macro port
----------

Every input of a ring macro comes from a flop. Each bank registers its request, write enable
and address after its arbitration, and its own write data register is loaded with the encoded
word or the scrub's corrected word. Arbitration stays
combinational, so a requester sees its grant in the cycle of its request. The RAM acts on the
winner one cycle later and returns read data two cycles after the grant.

Without these registers the paths into the macros missed 64 MHz by about 7 ns. The worst ran
from the sample register in ``lh_front`` through the packer's lane selection and the encoder to
the data inputs of twelve macros spread over the die, and the address and write enable muxes
between the writer, the readers and the scrub missed too. The logic in front of the macros now
ends at flops inside the ring. The per-channel encoders also removed the packer's lane
selection from the write data path.

The block budget lets ``smp_i`` arrive 7.5 ns into the cycle. From there the writer's decode
fed the scrub span update, the bank arbitration and, through the grants, the window reader's
voted read position, the pre-reader and the bank port registers, and in -R the raw readout's
voted state. With ``lh_ring`` synthesized alone these paths missed by 2.2 ns in -C and 2.3 ns
in -R, so the sample is now registered on entry and the writer starts from a flop. We timed
the flow's synthesis of ``lh_ring`` alone with the block port budgets, at the slow corner, with
wires estimated from a global placement and after ``repair_design``:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - -C
     - -R
   * - Worst setup slack
     - 0.996 ns
     - 1.416 ns
   * - Failing endpoints
     - 0
     - 0
   * - Worst path
     - ``lock_sidx_i`` to the overrun flop
     - raw readout state to ``raw_o``
   * - Slack from ``smp_i``, ``smp_valid_i``
     - 7.490 ns, 6.090 ns
     - 7.506 ns, 6.024 ns
   * - Slack from ``win_ready_i``, ``flush_i``
     - 2.053 ns, 9.675 ns
     - 1.943 ns, 9.679 ns

The sample register is in the RTL that ``make synth`` ran on. In that run no path of ``lh_ring``
fails in either variant after ``repair_timing``, and the README's unit table gives its size.

The write and every read reach the RAM one cycle after their grants, so the order of accesses
on a port is the order of the grants. The scrub's cancel compare and the lock check look at the
writer in its grant cycle. The lock check covers lane-3 beats only, because channel 0 has
written the same word under the same check one period before a fill. A word is written in the
second cycle after the ``smp_valid_i`` of its lane-3 beat (or of the next channel-0 beat).
Behind the port register and the output flops of ``lh_front`` that is the fourth cycle after
the ADC beat. A log entry is added at the end of the fourth cycle after its grant. A reset in
the cycle after a grant drops that access, since the bank's request flop is reset with the
rest, and a reset in the cycle after a beat drops the beat with the sample register.

The sample register never lets a read overtake a write. The last word of a window is written
at most two cycles after the channel-0 beat of period ``T + 1536`` reaches ``smp_i``. A pass
is taken in that period at the earliest, and the window reader reads that word after the 128
baseline reads and the 511 window reads before it. The first rewrite of a window is granted at
least one cycle after ``now_i`` reaches ``T + 3587``, so every read granted before that period
still reaches the RAM first, and the raw overrun rule (see Raw readout) holds as stated.

Code
----

The data word holds lane ``l`` in bits ``14l+13:14l`` and the saturation bit in bit 56. The code
word is a Hamming code by position:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Code bits
     - Contents
   * - 0
     - overall parity, making the 64 bits even
   * - 1, 2, 4, 8, 16, 32
     - check bit ``k`` at bit ``2^k``, the XOR of the data bits whose position has bit ``k`` set
   * - all others, 3 to 63
     - data bits 0 to 56 in increasing order (data bit 0 at 3, bit 4 at 9, bit 56 at 63)

The syndrome is the XOR of the positions of all set bits from 1 to 63. Odd parity is a single
error at the syndrome's position (bit 0 if the syndrome is zero), which is corrected and pulses
``cor_o``. Even parity with a nonzero syndrome is a double error, which pulses ``unc_o`` and
passes the stored data bits unchanged. Every read counts, so a bad baseline word pulses twice,
and pulses of the readers and the scrub in one cycle are queued in a counter.

Passes
------

A command is accepted while the pre-reader is idle. The pre-reader reads the 128 words from
``T/4 - 128`` and shifts the sum of their 512 samples right by 9. The window reader takes the
result once it has issued the last read of the previous pass. Assertions check with ``now_i``
that a command arrives in periods ``T + 1536`` to ``T + 3583``, while its window is complete and
intact.

The window reader issues the 512 reads from the same word, modulo 1,024, as long as its 8-word
prefetch FIFO has room for every read in flight. The read takes two registered stages, then
decode and baseline subtraction one each. A frame starts once two of its words are buffered,
and each word gives two beats (lanes 0 and 1, then 2 and 3). Every beat passes through one
of two port slots with its check copy, and ``win_o`` is the head slot. A slot is loaded
whenever one is free, so ``win_ready_i`` only moves the head and clears the slot it leaves,
and neither the FIFO pop nor the slot loads wait for it. The ready input arrives late in the
cycle, after its path through ``lh_fft``, and it used to reach the FIFO pointers and about 90
port register enables, which missed 64 MHz by 2.4 ns. A started frame still has no gap, and
the beats at the port are the same in every cycle as with a single port register. A word
whose second beat waits behind the head still counts against the FIFO, so the reads are issued
in the same cycles too. ``stat_valid_o`` pulses in the cycle after the last beat of the frame.
The baseline words are the first 128 window words, so ``uncorr`` is taken from the window read
alone.

Each bank grants one access per cycle in this order: the write, the window reader, the
pre-reader, the scrub read, the scrub write-back, the raw readout. A write holds a window read
for one cycle, at most once in four sample periods, while the stream needs a word every second
cycle, so an offered frame never stalls. The pre-read of the next pass overlaps the stream, on
the same channel in the cycles the window reader leaves free.

Reset clears the packer, the readers, the scrubber with its spans, the FIFOs, the bank request
flops, the pulse counters and the error log, and leaves the RAMs.

Flush
-----

``flush_i`` comes from ``lh_sched`` and is high for 16 cycles after a watchdog expiry, in
cycles ``e + 1`` to ``e + 16`` for an expiry in cycle ``e``. The ring registers it once on
entry (``flush_q``), and nothing else in the ring sees ``flush_i``. The readers are therefore
flushed one cycle later, in cycles ``e + 2`` to ``e + 17``, the same cycles as ``lh_fft`` and
``lh_of``. The scheduler offers no pass before ``e + 18``.

In a flush cycle the pre-reader, the window reader with its prefetch FIFO, port slots and
baseline copies, and the status are held in their state after reset, so every pass, read and
beat in flight is dropped. ``pass_ready_o``, ``win_valid_o``, ``stat_valid_o`` and both
readers' read requests are low in every flush cycle, the first included. In cycle ``e + 1`` the
readers still run, so a beat or a status may still leave and ``pass_ready_o`` may be high. The
readers then start as after a reset, and ``pass_ready_o`` rises in cycle ``e + 19``.

The writer, the scrub, the raw readout, the error pulses and the error log are not flushed. A
pass read granted in cycle ``e - 1`` or earlier still decodes and pulses ``cor_o`` or
``unc_o``, and a double error it finds is still added to the log. Reads granted in cycles ``e``
and ``e + 1``, the two cycles before the flush, are dropped with their errors. The testbench
drives ``flush_i`` itself and expects these cycles.

Baseline check
--------------

The baseline and the subtraction are computed twice from separately registered operands, and
the outgoing samples are compared with the second copy:

* The pre-reader registers the decoded lanes a second time and keeps a second running sum.
  Both are stored inverted, so that synthesis cannot merge their flops with the main copy.
* The window reader takes the second baseline into its own register and carries it down the
  read pipeline beside the first, together with a second, inverted register of the decoded
  samples. Both ride through the prefetch FIFO with the word.
* At the port every beat is recomputed as sample minus baseline from the second
  copy and compared with the outgoing ``x_even`` and ``x_odd``. The last beat also compares
  the baseline reported in the status with the second baseline.

Any mismatch in a frame sets ``check_fail`` in its status, which is why the status waits for
the last beat.

The side fields are checked too, so that an upset of them fails the pass instead of moving a
figure:

* The pre-reader takes the parity of the pass id apart from the command, and the parity rides
  with the id down the read pipeline and through the FIFO. Every beat compares the parity of
  its id with it.
* An output count of the beats of the frame must be 1,023 exactly at the beat that carries
  ``last``, and at no other.
* The sat and uncorrectable flags of each word are registered a second time, inverted, and
  gathered into second flags. The last beat stores its id and baseline again, inverted. The
  status fields are compared with these copies at the port, and a difference sets
  ``check_fail`` in ``stat_o``, so an upset of a status register in any cycle before the
  status leaves is caught.

The checks above cannot see a window read from the wrong channel or word, or cut to the wrong
length, because the check copies are taken from the same word. So the window reader's channel,
word address and word count are one ``lh_tmr_reg`` (``u_read``) of 23 bits: the channel in bits
22:19, the address in bits 18:9 and the count in bits 8:0. The next position is computed from
the voted value and written into all three copies in every cycle, so a flip of one copy changes
no read and shows on ``tmr_err_o`` for one cycle. The voter is two gate levels behind the copies
and ahead of the bank request compare, and the bank registers the address after its
arbitration (see Macro port).

Two registers of the window reader are still outside every check and vote:

* The active flag. An upset stops the issue of a window or starts a stray one, so the stream
  stops or is misframed, and the scheduler's watchdog ends it with a flush.
* The channel tag of a read in flight, which picks the bank whose data is taken two cycles after
  the grant. An upset takes one word of another channel at the same address.

The code word registers need no copy, because a flipped bit there is corrected by the decoder
like a RAM error. A Yosys ``synth -flatten`` of the two readers alone, run before the output
register and the side-field copies were added, kept all 753 flops the copies added then, 79 in
the pre-reader and 674 in the window reader. ``syn/pair_check.py`` lists the side copies too.
A flop that drives an output of ``lh_ring_win`` unchanged takes the name of that output, so the
list names the word's uncorrectable flag ``u_win.unc_o`` and the status fields above
``check_fail`` ``u_win.stat_o``. Both are separate flops from their inverted copies. The check
passes on the flow's synthesis of ``lh_ring`` alone in both variants. ``make synth`` ran the
check with this list, and it found every pair of the ring and the filter in both variants.

Raw readout
-----------

In -R ``lh_out`` asks for the raw windows of a selected record with one request that carries
``T``. The reader takes it when idle and sends 12,288 beats, channels 0 to 11 in order, 1,024
beats each. Beat ``i`` of a channel holds samples ``T - 512 + 2i`` (bits 15:0) and
``T - 511 + 2i`` (bits 31:16), sign-extended, so a ring word gives two beats. The trailer is
valid with the beat that has ``last`` set and stays until the next request.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Use
   * - ``raw_req_valid_i``, ``raw_req_ready_o``, ``raw_req_t_i``
     - in, out, in
     - Request of one readout. Ready is registered and low in the cycle after a reset ends.
   * - ``raw_valid_o``, ``raw_ready_i``
     - out, in
     - Beat handshake
   * - ``raw_o`` (``lh_raw_beat_t``)
     - out
     - Two samples, and ``last`` on the final beat of channel 11
   * - ``raw_trailer_o`` (``lh_raw_trailer_t``)
     - out
     - ``ovr`` and ``unc`` per channel
   * - ``tmr_err_o``
     - out
     - High in a cycle in which a copy of the window reader's read position or, in -R, of the
       raw readout's sequencing state differs, counted by ``lh_out`` in CNT_TMR

The reader reads the words ``(T - 512) / 4 + j`` (mod 1,024) of every channel in record order
as the last requester of the bank, after the scrub write-back, so it never holds the writer, a
pass or the scrub. A credit counts every word read and not yet sent in full, reads in flight
included, and a read is issued only while the credit is below 16. A word leaves the credit
when its second beat is accepted, so the word holding beats ``2k`` and ``2k + 1`` is read only
once beat ``2k - 31`` has been accepted, one beat inside the rule of the interface
specification. A word is decoded three cycles after its grant, as in the window reader, and
waits in a 16-word flop buffer for the output. Single errors are corrected on the way and pulse
``cor_o``.

Every register that orders the readout is one field of a single ``lh_tmr_reg`` (``u_seq``):
the request ready and active flags, the channel, word index and address of the next read, the
first address, the credit, the three read pipeline valids, the beat phase, the buffer's write
and read pointers with a wrap bit each, and the count of words sent. The buffer's fill is the
difference of its pointers, and the last beat is the second beat of word 6,143, so no
sequencing bit rides with the data. The voter writes the majority back into all copies in every
cycle, so a single upset of a copy shows on ``tmr_err_o`` for one cycle and changes nothing
else. The deadline, the trailer bits, the read tags and the buffered samples are not voted. An
upset there changes the data or the trailer of one readout, but never its length.

Two trailer bits are kept per channel and cleared by the next request:

* ``ovr[c]`` is set by any read of channel ``c`` granted while ``now_i - (T + 3587)`` is
  non-negative as a signed 32-bit number, that is in or after period ``T + 3587``. A read
  granted earlier reaches the RAM before the first rewrite of the window, because the read and
  the write both reach it one cycle after their grants.
* ``unc[c]`` is set by any word of channel ``c`` that decodes as a double error. The read
  pulses ``unc_o`` and logs reader 0 with its channel and word, as the other readers do.

At one beat per cycle the reader needs every other cycle of the bank it reads. A window
stream on the same channel takes the other half, so the writer, the scrub and a baseline
pre-read of that channel then cost the readout cycles, and the 16 words ahead absorb only
short holds. Reset drops a readout in progress with everything in flight. In -C the reader is
not built (``Variant`` parameter), and its request is never ready.

Scrub
-----

The scrubber visits one position every ``ScrubInterval`` cycles (parameter of ``lh_ring``, 32
by default). Positions run in address order with the channel counting fastest, so a walk is
12,288 visits or 393,216 cycles, 6.1 ms at 64 MHz. We chose the interval so that a walk is
shorter than the 8.2 ms in which the writer rewrites a ring. With the ports mostly idle, every
word is then checked at least once while it can still reach a window.

A visit reads its word after the pass readers of the bank and checks it three cycles later. A
single error is written back as the corrected code word, requested four cycles after the read.
The write-back also comes after the pass readers, ahead of the raw readout, and waits for a
cycle in which no bank is written. Every write-back pulses
``cor_o``. A double error pulses ``unc_o`` and is left for the window read to flag, so it is
counted again at every walk until the writer replaces it. The scrub never delays the writer or
a pass reader. A visit that waits for its port only pushes the next visit back.

The writer can rewrite the word between the scrub read and the write-back. The scrubber
compares every ring write with the word it holds and drops the write-back on a match, so the
fresh word is never overwritten by the stale copy. A window or baseline read in that interval
sees the stored word and corrects it itself, which counts that error once more.

Only words written since reset are scrubbed, so that contents from before the reset or from
power-up are neither counted nor rewritten. Each ring keeps the address of its first write
since reset and the span up to its furthest write, and a position outside the span is passed
over in its interval. The writer moves in address order and writes every word, even one whose
lane-3 beat is missing, so the span holds exactly the written words. All writes of a cycle
have one address, and every ring updates its own span.

A visit waits only while the writer or a reader holds its bank. The longest visit in the unit
test, where a window stream and a baseline pre-read share a channel, is 255 cycles. Even if
every visit took that long, a walk would last 3.1 M cycles (49 ms).

Error log
---------

Each reader registers the channel and word of a double error beside its ``unc_o`` pulse, so
the reports of the window reader, the pre-reader, the scrub and the raw readout reach
``lh_ring_log`` four cycles after the grants of their reads, all in the same cycle when the
grants were. The log is eight entries of reader, channel and word (``lh_ring_log_t``) with one
write per reader. In a cycle it writes the reports in reader order (window, baseline, scrub,
raw readout) from its write pointer as
far as the entries held before that cycle's pop leave room, and counts the rest in
``log_lost_o``, which saturates at 65,535. ``log_o`` shows the oldest entry and ``log_pop_i``
removes it.

We gave the log a write per reader instead of taking one report per cycle. A window stream
and the baseline pre-read of the next pass run on two channels at the same time, so a burst of
double errors, as from a multi-cell upset, can give both readers reports in the same cycles
for up to 128 words, and a log that takes one report per cycle would lose the second of each
pair with room to spare. The entries are 128
flops either way, and the extra write ports only add the slot selection in front of them.

The scrub reports a double error at every visit, as CNT_RING_UNC counts it, so a bad word is
logged once per walk until the writer replaces it. A word of a pass's baseline is logged by the
pre-reader and again by the window reader.

Results
-------

``make unit-ring`` runs 128,000 cycles with sample periods of 13 to 20 cycles, so writes meet
reads far more often than at 128 cycles, then 200 periods of 128 cycles. The testbench sets the
scrub interval to 5 cycles so that a walk fits into the run. A second part of about 100,000
cycles follows a reset with 12-cycle periods, in which the scrub overtakes the writer. Here the
testbench holds the writer, or the window of one pass, until the scrub reads a chosen word. It
covers these cases:

* words never written since the reset, holding flipped bits, are skipped;
* a single error is written back before a pass reads the word, which the pass then reads clean;
* a double error is left in place and found again by the pass;
* the writer rewrites a word with a single error 2 to 6 cycles after the scrub read, which
  cancels the write-back when the write comes before it;
* a window read lands between the scrub read and its write-back.

Lane-3 beats of channels 1 to 11 are dropped at random in the first part (one in 250), in the
first lane-3 periods after its reset (channel 9, then channels 9 and 10, then three channels)
and in the first periods after the reset of the scrub part (channels 3 and 5). Windows of
passes on channels 3 and 9 hold those words. ``check.py`` writes every word of a missing lane 3
at the next channel-0 beat and compares every RAM write. The run has 121 such words, and 8
cycles write two or more of them.

Three flushes run between the upsets and the second batch, each started by the testbench
when the readers reach a chosen state: in the middle of a pre-read, in the middle of a window
stream with the pre-reader idle, and in a stream with the next pass waiting in the pre-reader.
``check.py`` requires that each flush cuts exactly the planned passes (no beats for a cut
pre-read, part of a frame for a cut stream, no status for any), that nothing is accepted,
streamed or reported during a flush, and that the pass on each of those channels after it is
exact. The scrub, the writer and the raw readout running across the flushes are compared as
in every other cycle.

Six further passes, each on idle readers, get one register upset by hierarchical write: a
bit of either running sum during the pre-read, of either baseline register during the window
read, of a decoded sample, and of an outgoing sample in the FIFO head. In the scrub part four
more passes get an upset of a side field: the pass id register during the read, the sat flag
of the status once the last word is buffered, the uncorrectable flag gathered during the read,
and an id bit of the FIFO head. The check requires ``check_fail`` on each of them and on no
other pass. An upset of the second copy must leave every sample exact, one of a single sample
must move exactly one value, and one of a side field must move none.

Four passes of the first part, run while readout 2 streams, get flips of one copy of the
window reader's read position while it issues, six bits per pass, so that each of the 23 bits
is flipped once and the three copies take turns. Each of these passes must read its own 512
words in order and stream an exact window with ``check_fail`` clear, and ``tmr_err_o`` must be
high in exactly the 23 flip cycles and the three of the raw readout, and in no other.

The model in ``check.py`` follows the scrub rules above and predicts every scrub read request,
every RAM write and every error pulse, and the RAM contents are compared with it at the end.
It places every macro access one cycle after its grant, so a bit flip made in that cycle is
seen and an access granted just before a reset is dropped.

For the error log, the stimulus puts double errors into the 128 baseline words of two passes
of the second batch, on channels 3 and 4, so that the pre-read of one and the window read of
the other find them in the same cycles. It also puts them into the last words that the pass
cut by the reset reads, into one word of channel 11, after whose check the scrub moves to the
next address, and into the first words read after the reset by the raw readout (channel 0) and
by a baseline pre-read (channel 7). The testbench tries a log read in about one cycle in four,
and the read pops only a held entry, as the register file does. Once LOST passes 100 the
testbench sets it to 65,520 by hierarchical write and stops reading until the next reset, so
the run reaches saturation and resets a full log. ``check.py`` feeds every double error that its
read model finds into a model of the log written from the interface specification, and
compares the entry returned at every read try and every change of the entry count and LOST.

Nine raw readouts run beside the passes:

#. ``T`` of the first batch, whose window crosses the ring wrap, requested with that batch, so
   that the readout and a pass share every channel for part of its time;
#. a sink ready in about half the cycles, requested while the first readout runs;
#. a sink stalled with the last word of channel 3 unread until period ``T + 3587`` opens, with
   that period past sidx zero, so that the word is read in that very period;
#. a sink ready 5 cycles in 7, crossing period ``T + 3587`` on its own, with three single
   upsets of the voted sequencing state in different copies (the credit's top bit, the active
   flag and the read pointer), each of which must show on ``tmr_err_o`` in its own cycle only;
#. a readout cut by the reset in channel 1;
#. a readout requested in the first cycle after that reset;
#. at 128-cycle periods, a readout requested with one pass on every channel of the same window,
   so that each channel is read by its pass and by the readout at the same time;
#. in the scrub part, a sink ready 2 cycles in 3;
#. in the scrub part, a sink stalled with the last word of channel 5 unread until period
   ``T + 3586`` opens, so that the word is read one period before the rule applies.

The testbench checks at every raw read that the bound of 32 record words holds. ``check.py``
models every raw read at its grant and expects each beat from the decoded word, with the
channels that get raw overrun and the two beats of a double error left out. Every other beat
must also equal the window as stored when the readout was requested. The trailer must match
the reads (overrun by the period of each grant, double errors by the decoder) and also the bits
that the placement of each case fixes whatever the read timing. After the reset nothing of the
cut readout may leave. A readout on a ready sink at the real writer rate must end within
12,745 cycles of its request (``RAW`` of 12,800 cycles less the 55 other words of a record).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Cycles
   * - Pass accepted to first beat offered, readers idle
     - 142 to 145
   * - Last beat of a frame to its status
     - 1
   * - Last beat of a frame to the next frame offered, pass already accepted
     - 1
   * - First to last beat of a frame
     - 1,023
   * - Scrub walk at an interval of 5 cycles (61,440 without waits)
     - 62,243 to 62,559
   * - Longest scrub visit, request to end
     - 255
   * - Raw readout on a ready sink, request to last beat, alone (case 6)
     - 12,292
   * - Raw readout in step with a pass on every channel, real writer rate (case 7)
     - 12,426
   * - Raw readout in step with the first batch, at 13 to 20 cycles per period (case 1)
     - 12,986
   * - Words read ahead of the output, at most
     - 16

Case 1 is over the limit, so it is printed and not timed. Its writer runs eight times and its
scrub six times as often as in the block, and its passes follow one another every 1,030 cycles,
while the FFT spaces the passes of the block by about 2,300 cycles, so a readout can share a
channel with a pass only where the two sequences cross. Case 7 keeps the dense scrub and puts a
pass on every channel.

The log part of the run gives these counts, all checked against the model:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Log case
     - Count
   * - Double errors reported by the four readers
     - 943
   * - Cycles with a window and a baseline report together
     - 62
   * - Cycles with a raw readout report and another
     - 23
   * - Scrub entries added (one of channel 11)
     - 7
   * - Raw readout entries added
     - 55
   * - Reports lost to a full log before LOST was preset
     - 100
   * - Reports lost in the cycle of a read of a full log
     - 44
   * - Losses that leave LOST at 65,535
     - 472
   * - Reports of reads granted in the last cycles before a reset
     - 2
   * - Resets of a full log
     - 1
   * - Entries read
     - 214

No cycle in the run has a scrub report together with a report of a pass reader, so that
ordering is covered only by the window and baseline pairs and by the raw readout pairs.
