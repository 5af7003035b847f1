Coefficient store
=================

``lh_cstore`` keeps the 13 coefficient sets behind one arbitrated port. It consists of
``lh_cstore_arb`` (port arbiter), ``lh_cstore_mem`` (RAM banks), ``lh_cstore_sets`` (voted set
state and holds), ``lh_cstore_commit`` (commit sequence with the shared ``lh_crc32``),
``lh_cstore_scrub`` (background walk), ``lh_cstore_log`` (error log), the BCH codec
(``lh_bch_enc`` and ``lh_bch_dec``), a four-entry write buffer and a one-entry write-back
register.

Array and port
--------------

Set ``s`` starts at word ``1032 s``. The classifier set starts at word 12,384 and the store
needs 12,848 words. ``lh_cstore_mem`` splits them into six ``lh_ram_1p`` banks of 2048 x 64 and
one of 1024 x 64 by address bits 13:11, which map to SRAM macros in synthesis. A word is the
(64,51) code word of its payload, with the payload in bits 50:0. One encoder sits on the write
data of the port, so word writes, the commit's CRC word and write-backs are all encoded there.

Every bank has its own request, write enable and address flops, loaded in the grant cycle when
the bank is addressed, and write data flops of its own. They drive the macro pins with no gate
in between and can be placed at their macro. The access therefore happens at the end of the
cycle after the grant. The read data of the banks is combined by a one-hot AND-OR under a per-
bank select flop and registered in a 64-bit word register before any decoding.

The arbiter grants one requester per cycle in the order filter, classifier, write buffer,
commit, scrubber. A waiting scrubber request is granted after 4,095 cycles whatever else
requests, which meets the 4,096-cycle guarantee. The last count of the wait counter is decoded
one cycle ahead into a flop of its own, so the grant logic sees a single gate behind a register.
The scrubber slot serves a pending write-back first and otherwise the next read of the walk.

The filter and classifier requests and ``wr_ready_o`` are held off by a flop that reset clears
and the first clock edge after reset sets. Nothing is granted or accepted in reset or in the
first cycle after it, and a request waiting from reset on is granted in the second cycle. The
synchronized reset goes only to reset pins, because as data it would put the reset buffer tree
of the whole block into the grant and macro paths. No client can request in those cycles,
because the clients leave reset in the same cycle and a write needs a begin first.

In -R the classifier request and grant are tied low inside the store, so the port multiplexer
loses its classifier leg. In a Yosys generic synthesis of the -R store,
``cls_gnt_o`` is a constant and ``cls_addr_i`` has no load.

The store's own access (write buffer, commit, write-back or walk) is chosen from registered
state in the arbiter's order and not from the grant. Its address, write enable and write
payload are therefore ready before the grant, and the pending write that the arbiter would pick
is the only one that can be granted in that cycle. The filter and classifier addresses are
summed in parallel, so a port request only steers the last multiplexer in front of the bank
flops. The write data flops of a bank load whenever the pending write addresses that bank, and
the read requests do not reach the encoder.

A read passes these steps, and a tag with its client, set, word and a stale bit travels with
it:

#. grant, address add and bank decode into the access flops of the addressed bank;
#. macro access;
#. RAM output and bank select into the word register;
#. S1, S1 squared, S3 and the parity into the decoder's first register;
#. S1 cubed, the locator sum, Chien search, correction and the payload parity into the
   decoder's output register;
#. ``rd_valid_o`` or ``cls_valid_o`` with the corrected payload, ``CsRdLatency`` (5) cycles after
   the grant.

The macro's clock-to-output delay is 8.9 ns of the 15.6 ns cycle at the slow corner, so the
word register leaves the macro output nothing but the bank select. The syndromes get a cycle
of their own behind it.

The verdict of every read is the same whoever issued it:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Verdict
     - Action
   * - no error
     - payload returned
   * - 1 or 2 bits corrected
     - corrected payload returned, ``cor_o`` pulses, write-back queued
   * - 3 bits (uncorrectable)
     - payload returned as stored, ``unc_o`` pulses, ``rd_err_o`` or ``cls_err_o`` with the
       data, set degraded unless it is loading, commit fails

Read tag
--------

Every filter read returns ``rd_tag_o`` (``lh_cs_rtag_t``) with ``rd_valid_o``, so that
``lh_of`` can check the fetch against its own count of requests.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Contents
   * - ``set``, ``word``
     - Recovered from the address that the bank's access flops gave the macro. ``lh_cstore_mem``
       rebuilds the 14-bit address from the flops of the bank that read and carries it beside
       the read data into the word register. The store then finds the set by comparing it with
       the 12 set bases and subtracts the base, and the result travels with the read to the
       output. Nothing is taken from ``rd_addr_i`` or from the request's own tag.
   * - ``par``
     - XOR of the 51 corrected payload bits, formed from the input of the decoder's output
       register and registered beside it. An upset of that register therefore shows as a parity
       mismatch against ``rd_data_o``.

The tag shows an upset of the filter's request address, of the address adder and multiplexer,
and of the bank's address flops, because each of them moves the read to a word whose set and
word the filter does not expect. It does not cover the decoder's first register (payload and
syndromes) or the correction logic, whose output is consistent with its own parity.

Write-back
----------

A corrected word is queued in the write-back register with its set, word and corrected payload
if the register is empty. A second correction while it is full is not queued, and the walk finds
that word again on its next pass. The register is emptied when the scrubber slot writes it, or
when any other write reaches the same word first (a word write or the commit's CRC word). A read
of a word with a pending write-back decodes the stored word again and returns the corrected
payload.

A read that was issued before a write to its own word must not queue its correction, because it
would then overwrite the newer word. Every write is compared with the five reads in flight, and
a match sets their stale bit. A stale read returns its data normally and queues nothing. The
port serves one access per cycle, so a read and the write-back of the same word never share a
cycle. When a client reads a word in the cycle its write-back requests the port, the read wins
and corrects the stored word, the write-back follows in the next free slot, and the read is
stale by then. The word is written back once.

Scrubber
--------

``lh_cstore_scrub`` walks the live sets in address order, words 0 to the CRC word of each set,
and then starts again at set 0. Its request flop is set by reset, so word 0 is granted in the
first cycle after reset and the walk uses every idle slot. A walk over the 13 sets of -C is
12,800 reads and takes 12,800 cycles on an idle port. The 12 sets of -R take 12,336.

The walk runs the set CRC over the decoded payloads of words 0 to 1026 (0 to 462) and compares
it with the payload of the CRC word. The verdict is a match only if no word of the set was
uncorrectable. The compare is made on the decoder's output register, and the verdict reaches
``lh_cstore_sets`` in the cycle the CRC word returns, five cycles after its grant:

* a match validates the set if it has not been verified since reset and has seen no begin;
* a mismatch marks the set degraded;
* the verdict is dropped if the set is loading or if a begin or commit of the set came after
  the walk's grant of word 0.

For the last rule each set has a voted ``changed`` bit that begin and commit set and the grant
of word 0 clears. A bit is exact where a counter of loads could wrap, since a walk can stall for
4,095 cycles per word while the set is reloaded many times. A per-set ``unverified`` bit is set
by reset for every live set and cleared by a begin or by the first verdict that is not dropped.
After reset every set is therefore invalid until the walk has verified it or a commit has
passed. On an idle port set ``s`` of a channel becomes valid ``1028 (s + 1) + 5`` cycles after
reset, and the classifier set after 12,805 cycles.

Error log
---------

``lh_cstore_log`` takes the decoder verdict with the read's set and word straight from the
decoder's output register and pushes one entry per cycle into an eight-entry ``lh_fifo``. It has
no input stage of its own, so a read entry is pushed in the cycle its read returns and is
readable from the sixth cycle after the grant. A CRC mismatch kept by ``lh_cstore_sets`` is
registered once more before the log, so a CRC entry falls one cycle after the walk's read of the
CRC word returns. A CRC entry that meets a read entry waits in a one-entry hold, and the 16-bit
lost count saturates instead of wrapping.

Set state
---------

Valid, loading and degraded bits, the loading set, COMMIT_FAIL, the hold counts and the hold
reply are each kept in an ``lh_tmr_reg``. A hold is a 3-bit count per set, because up to four
passes (``PassIdW``) of one channel can hold its set at once. A test-and-hold succeeds if the
set exists in the variant, is valid, is not loading and sees no begin of the same set in that
cycle, and the reply appears in the next cycle. A begin clears valid and degraded, sets loading,
and leaves BEGIN_PENDING high until the count of the set returns to zero.

The classifier has a hold port of its own for set 12 (``cls_hold_req_i``, ``cls_hold_done_o``,
``cls_hold_ok_o``, ``cls_release_i``), so the scheduler and the classifier never contend for
one request. It follows the same rule and replies in the next cycle, and its hold
and release add to and subtract from the same count of set 12. A hold of set 12 on either port
therefore keeps a begin pending, and LOAD_READY rises only when both have been released. In -R
the classifier hold always fails.

``tmr_err_o`` is high in every cycle in which one copy of any of the nine voted registers
differs from the other two. It is the OR of their mismatch outputs, taken straight from the
copies, and ``lh_out`` counts it in CNT_TMR. A single upset shows for one cycle, since the
voted value is written back to all three copies at the next edge. No other state of the store is
voted.

``status_o`` is a register loaded from the next state. A command that takes effect at a clock
edge is therefore visible in the following cycle, which is the earliest access phase of the next
APB transfer, and ``lh_out`` can check legality against it without a hazard.

Commit
------

The commit waits for the write buffer to drain, writes CS_CRC into the CRC word, then issues one
read-back request per cycle for words 0 to 1026 (0 to 462 for the classifier set). The CRC runs
over the decoded payloads as they return, so a word changed in the array after it was written
fails the commit. An uncorrectable word in the read-back fails it too. The verdict is
registered, and ``load_done_o`` or ``load_fail_o`` pulses in the cycle ``status_o`` shows the
outcome. The read-back has lower priority than filter reads and word writes.

Timing
------

The bank flops drive the macro pins with no gate in between, and the filter and classifier
addresses are summed before the grant, so a port request only steers the last multiplexer in
front of the bank flops. On the read side the macro output passes only the bank select before
the word register, because the macro's clock-to-output delay of 8.9 ns at the slow corner left
the syndromes too little of the cycle. The register costs one cycle of read latency.

The CRC compare of the walk feeds the set state in the same cycle, from the decoder's output
register through a 51-bit equality. A register there would make every set valid one cycle
later after reset than the interface specification states. In ``make synth`` no path of the
store fails in either variant after ``repair_timing``, and its block layouts in both variants,
run on its present RTL, meet every target (Layout, Earlier settings).

Verification
------------

``make unit-cstore`` runs ``tb_cstore`` on a -C and a -R instance and a standalone arbiter. The
-R instance sees the classifier reads of the -C instance on its own classifier port.
``prep.py`` writes two random channel sets and one classifier set with their CRC-32 from
``zlib.crc32``, and the code word of every payload from ``galois.BCH(63, 51)`` over x^6+x+1
(``cs_ref.py``), so array contents are checked against an encoder that shares nothing with the
RTL. Errors are injected with the RAM model's bit flips. A read monitor checks the latency, data
and error flag of every granted read against a shadow copy of the loads, and the tag of every
filter read against the set and word that the testbench recorded at the grant and the parity of
the expected data. A random phase compares ``status_o`` and every hold reply with a set model
written from the load protocol, with the walk running.

The walk is paused by forcing its request flop low in the directed error tests, so that every
count there is exact. A pending write-back still takes the scrubber slot while it is paused.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Check
     - Result
   * - commit of a correct channel set, idle port
     - pass, 1,036 cycles
   * - commit with a wrong CRC, with a word flipped in the array
     - load_fail, COMMIT_FAIL set
   * - 400 back-to-back random reads
     - all returned after 5 cycles
   * - tag of every filter read of the run (about 110,000)
     - set and word of the request, parity of the data
   * - one bit of the decoder's output register flipped while it holds a filter read, every
       payload bit
     - data differs, tag parity still that of the stored payload
   * - one bit of a bank's address flops flipped in the access cycle of a filter read, bits 0
       to 9
     - the tag names the word that was read, and the data is that word's
   * - filter over classifier, filter over commit read-back
     - pass
   * - begin while held, hold and begin in one cycle, load restart
     - pass
   * - classifier hold and begin of set 12 in one cycle, begin of set 3 in the cycle of a
       classifier hold
     - classifier hold fails, then succeeds
   * - begin of set 12 while both ports hold it, release of the pass hold, then of the
       classifier hold, and a classifier hold while the load is ready
     - BEGIN_PENDING until the second release, then LOAD_READY; the last hold fails
   * - write buffer full while reads hold the port
     - ``wr_ready_o`` low 20 cycles
   * - scrubber slot under a permanent filter request
     - granted after 4,095 cycles
   * - reset during a commit, then a read requested from reset on
     - array contents kept, read and write refused in reset and in the first cycle after it,
       read granted in the second
   * - 20,000 random cycles of holds and releases on both ports, begins and commits
     - matches the model every cycle
   * - every 1- and 2-bit error (2,080) in one word, filter read
     - corrected, one ``cor_o``, written back
   * - the same for a classifier read and for a commit read-back
     - corrected, written back, commit passes
   * - every 3-bit error (41,664) in one word, filter read
     - ``rd_err_o``, one ``unc_o``, not written, set degraded
   * - 24 random 3-bit errors, each followed by a reload
     - set degraded by each, filter and classifier reads
   * - 3-bit error in the commit read-back
     - commit fails
   * - reads of a word with a pending write-back, the last one in the cycle the write-back
       requests the port
     - 4 corrections, one write-back
   * - double error with its write-back pending, read by the filter and by the classifier
       in the cycle the write-back requests the port
     - read granted first, corrected payload, one ``cor_o``, write-back in the next cycle
   * - fresh double error in that word, read in the cycle after the write-back reached the array
     - corrected payload, one ``cor_o``, written back again, word clean
   * - clean read of the word in the cycle after the second write-back reached the array
     - no ``cor_o``, no write
   * - word write in the cycle after a correcting read of that word
     - no write-back
   * - word write reaching a word with a pending write-back first
     - write-back dropped
   * - every classifier read of the run, also offered to the -R instance
     - never granted or answered in -R
   * - one bit of one copy forced for 1 to 3 cycles, each copy of the nine voted registers,
       and two copies in -R
     - ``tmr_err_o`` high in every such cycle, voted state unchanged, low in every other cycle
       of the run
   * - first walk after reset, idle port
     - set ``s`` valid after ``1,028 (s + 1) + 5`` cycles, set 12 after 12,805
   * - one 2-bit error found by the walk
     - written back, one ``cor_o``
   * - every 1- and 2-bit pattern, one per word over sets 0 to 2
     - all written back within 3 walks
   * - 3-bit error found by the walk
     - set degraded
   * - another valid code word in a set (CRC mismatch only)
     - set degraded, no ``cor_o`` or ``unc_o``
   * - error log: corrected filter and classifier reads, uncorrectable read
     - three entries in order, readable 6 cycles after the grant
   * - error log: CRC mismatch verdict meeting three back-to-back corrected reads
     - CRC entry after the three read entries
   * - error log: 11 corrected reads, then 65,600 uncorrectable reads, nothing popped
     - 8 entries kept, lost count 3, then 65,535
   * - reload of set 5 begun and committed inside its own walk
     - neither degraded nor invalid
   * - begin in the first cycle after reset, slow load over a walk (twice, the second time
       with a matching CRC word)
     - neither valid nor degraded before the commit

We checked that the tests fail when the discard rules, the stale bit or the write-back drop are
removed from the RTL, when the classifier hold ignores a begin in its own cycle or is left
out of the count of set 12, when filter reads yield to a pending write-back, when
``tmr_err_o`` is tied low, and when the -R store grants its classifier port. They also fail
when the tag parity is taken from ``rd_data_o`` instead of ahead of the output register (102
errors, all in the upset check), and when the tag's set and word are taken from the read's own
tag instead of the bank address flops (10 errors, all in the address upset check).
