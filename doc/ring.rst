Ring buffers
============

``lh_ring`` keeps 4,096 samples of every channel and reads them back for the passes. Each
channel has its own ``lh_ring_bank``, one ``lh_ram_1p`` of 1,024 words of 64 bits. The packer
``lh_ring_pack`` writes the banks, ``lh_ring_pre`` reads the baseline words of a pass, and
``lh_ring_win`` streams its window. ``lh_ring_scrub`` checks every ring in the background, and
``lh_ring_log`` keeps the double errors that the three readers find.
``lh_ring_enc`` and ``lh_ring_dec`` build and check the code, whose construction is in ``lh_ring_code_pkg``.

Writes
------

The packer holds lanes 0 to 2 and a saturation bit per channel. A beat of sample ``s`` loads
lane ``s mod 4``. The lane-3 beat goes straight into the word, which is encoded and written to
word ``(s >> 2) mod 1024`` in the cycle of ``smp_valid_i``, ahead of any read. The saturation bit
restarts on lane 0 and clears after the write. A missing lane keeps its old value, but a missing
lane 3 means the word is not written at all.

``overrun_o`` is high in the cycle after a write when, in the write cycle, ``lock_valid_i`` was
high and ``s - lock_sidx_i`` (mod 2^32, signed) was at least 4,096, with ``s`` the sample index
of the lane-3 beat.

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
prefetch FIFO has room for every read in flight. Read, decode and baseline subtraction are
three registered stages. A frame is offered once two of its words are buffered, and each word
gives two beats (lanes 0 and 1, then 2 and 3). ``stat_valid_o`` pulses in the cycle after the
last beat of the frame. The baseline words are the first 128 window words, so ``uncorr`` is
taken from the window read alone.

Each bank grants one access per cycle in this order: the write, the window reader, the
pre-reader, the scrub read or write-back. A write holds a window read for one cycle, at most
once in four sample periods, while the stream needs a word every second cycle, so an offered
frame never stalls. The pre-read of the next pass overlaps the stream, on the same channel in
the cycles the window reader leaves free.

Reset clears the packer, both readers, the scrubber with its spans, the FIFO, the pulse
counters and the error log, and leaves the RAMs.

Baseline check
--------------

The baseline and the subtraction are computed twice from separately registered operands, and
the outgoing samples are compared with the second copy:

* The pre-reader registers the decoded lanes a second time and keeps a second running sum.
  Both are stored inverted, so that synthesis cannot merge their flops with the main copy.
* The window reader takes the second baseline into its own register and carries it down the
  read pipeline beside the first, together with a second, inverted register of the decoded
  samples. Both ride through the prefetch FIFO with the word.
* At the output every beat is recomputed as sample minus baseline from the second copy and
  compared with the outgoing ``x_even`` and ``x_odd``. The last beat also compares the
  baseline reported in the status with the second baseline.

Any mismatch in a frame sets ``check_fail`` in its status, which is why the status waits for
the last beat. The code word registers need no copy, because a flipped bit there is corrected
by the decoder like a RAM error. A Yosys ``synth -flatten`` of the two readers alone keeps all
753 flops the copies add, 79 in the pre-reader and 674 in the window reader.

Scrub
-----

The scrubber visits one position every ``ScrubInterval`` cycles (parameter of ``lh_ring``, 32
by default). Positions run in address order with the channel counting fastest, so a walk is
12,288 visits or 393,216 cycles, 6.1 ms at 64 MHz. We chose the interval so that a walk is
shorter than the 8.2 ms in which the writer rewrites a ring. With the ports mostly idle, every
word is then checked at least once while it can still reach a window.

A visit reads its word as the lowest-priority reader of the bank and checks it two cycles
later. A single error is written back as the corrected code word, requested three cycles after
the read. The write-back also has the lowest priority and waits for a cycle in which no bank is
written, because the writer and the scrub share one write data bus. Every write-back pulses
``cor_o``. A double error pulses ``unc_o`` and is left for the window read to flag, so it is
counted again at every walk until the writer replaces it. The scrub never delays the writer or
a reader. A visit that waits for its port only pushes the next visit back.

The writer can rewrite the word between the scrub read and the write-back. The scrubber
compares every ring write with the word it holds and drops the write-back on a match, so the
fresh word is never overwritten by the stale copy. A window or baseline read in that interval
sees the stored word and corrects it itself, which counts that error once more.

Only words written since reset are scrubbed, so that contents from before the reset or from
power-up are neither counted nor rewritten. Each ring keeps the address of its first write
since reset and the span up to its furthest write, and a position outside the span is passed
over in its interval. The writer moves in address order, so the span holds exactly the written
words, except that a word whose lane-3 beat went missing inside the span is scrubbed as if it
had been written.

A visit waits only while the writer or a reader holds its bank. The longest visit in the unit
test, where a window stream and a baseline pre-read share a channel, is 262 cycles. Even if
every visit took that long, a walk would last 3.2 M cycles (50 ms).

Error log
---------

Each reader registers the channel and word of a double error beside its ``unc_o`` pulse, so
the reports of the window reader, the pre-reader and the scrub reach ``lh_ring_log`` three
cycles after the grants of their reads, all in the same cycle when the grants were. The log is
eight entries of reader, channel and word (``lh_ring_log_t``) with one write per reader. In a
cycle it writes the reports in reader order (window, baseline, scrub) from its write pointer as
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
reads far more often than at 128 cycles. The testbench sets the scrub interval to 5 cycles so
that a walk fits into the run. A second part of 95,000 cycles follows a reset with 12-cycle
periods, in which the scrub overtakes the writer. Here the testbench holds the writer, or the
window of one pass, until the scrub reads a chosen word. It covers these cases:

* words never written since the reset, holding flipped bits, are skipped;
* a single error is written back before a pass reads the word, which the pass then reads clean;
* a double error is left in place and found again by the pass;
* the writer rewrites a word with a single error 1 to 5 cycles after the scrub read, which
  cancels the write-back when the write comes before it;
* a window read lands between the scrub read and its write-back.

Six further passes, each on idle readers, get one register upset by hierarchical write: a
bit of either running sum during the pre-read, of either baseline register during the window
read, of a decoded sample, and of an outgoing sample in the FIFO head. The check requires
``check_fail`` on each of them and on no other pass. An upset of the second copy must leave
every sample exact, and one of a single sample must move exactly one value.

The model in ``check.py`` follows the scrub rules above and predicts every scrub read request,
every RAM write and every error pulse, and the RAM contents are compared with it at the end.

For the error log, the stimulus puts double errors into the 128 baseline words of two passes
of the second batch, on channels 3 and 4, so that the pre-read of one and the window read of
the other find them in the same cycles. It also puts them into the last words that the pass
cut by the reset reads, and into one word of channel 11, after whose check the scrub moves to
the next address. The testbench tries a log read in about one cycle in four, and the read
pops only a held entry, as the register file does. Once LOST passes 100 the testbench sets it
to 65,520 by hierarchical write and stops reading until the next reset, so the run reaches
saturation and resets a full log. ``check.py`` feeds every double error that its read model
finds into a model of the log written from the interface specification, and compares the
entry returned at every read try and every change of the entry count and LOST.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Cycles
   * - Pass accepted to first beat offered, readers idle
     - 141, or 142 when a write holds a read
   * - Last beat of a frame to its status
     - 1
   * - Last beat of a frame to the next frame offered, pass already accepted
     - 1
   * - First to last beat of a frame
     - 1,023
   * - Scrub walk at an interval of 5 cycles (61,440 without waits)
     - 61,672 to 62,024
   * - Longest scrub visit, request to end
     - 262

The log part of the run gives these counts, all checked against the model:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Log case
     - Count
   * - Double errors reported by the three readers
     - 712
   * - Cycles with a window and a baseline report together
     - 61
   * - Scrub entries added (one of channel 11)
     - 7
   * - Reports lost to a full log before LOST was preset
     - 100
   * - Reports lost in the cycle of a read of a full log
     - 19
   * - Losses that leave LOST at 65,535
     - 522
   * - Reports of reads granted in the last cycles before a reset
     - 2
   * - Resets of a full log
     - 1
   * - Entries read
     - 66

No cycle in the run has a scrub report together with a report of a pass reader, so that
ordering is covered only by the window and baseline pairs.
