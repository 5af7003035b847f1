Coefficient store
=================

``lh_cstore`` keeps the 13 coefficient sets behind one arbitrated port. It consists of
``lh_cstore_arb`` (port arbiter), ``lh_cstore_mem`` (RAM banks), ``lh_cstore_sets`` (voted set
state and holds), ``lh_cstore_commit`` (commit sequence with ``lh_cstore_crc``) and a
four-entry write buffer.

Array and port
--------------

Set ``s`` starts at word ``1032 s``. The classifier set starts at word 12,384 and the store
needs 12,848 words. ``lh_cstore_mem`` splits them into six ``lh_ram_1p`` banks of 2048 x 64 and
one of 1024 x 64 by address bits 13:11, which map to SRAM macros in synthesis. A word holds the
51-bit payload in bits 50:0. The BCH encoder is not built yet. Bits 63:51 are written as zero
and ignored on read.

The arbiter grants one requester per cycle in the order filter, classifier, write buffer,
commit, scrubber. A waiting scrubber request is granted after 4,095 cycles whatever else
requests, which meets the 4,096-cycle guarantee. The scrubber input is tied low until the
scrubber is built. Read requests are masked by the synchronized reset, so nothing is granted in
reset and a request in the first cycle after reset is granted at once.

A read passes these steps, and a tag with its client and set travels with it:

#. grant, address add and bank enable;
#. RAM output, bank select into the word register;
#. decode register, which holds the payload and the error verdict;
#. ``rd_valid_o`` or ``cls_valid_o``, ``CsRdLatency`` (3) cycles after the grant.

The macro read takes about 9 ns of the 15.6 ns cycle at the slow corner. The bank select is
therefore the only logic between the macros and the word register.

For now the decode step only passes the payload through, and ``rd_err_o``, ``cor_o`` and
``unc_o`` stay low. An uncorrectable verdict on any read of a set that is not loading marks it
degraded, and the testbench checks this path by forcing the verdict.

Set state
---------

Valid, loading and degraded bits, the loading set, COMMIT_FAIL, the hold counts and the hold
reply are each kept in an ``lh_tmr_reg``. A hold is a 3-bit count per set, because up to four
passes (``PassIdW``) of one channel can hold its set at once. A test-and-hold succeeds if the
set exists in the variant, is valid, is not loading and sees no begin of the same set in that
cycle, and the reply appears in the next cycle. A begin clears valid and degraded, sets loading,
and leaves BEGIN_PENDING high until the count of the set returns to zero.

``status_o`` is a register loaded from the next state. A command that takes effect at a clock
edge is therefore visible in the following cycle, which is the earliest access phase of the next
APB transfer, and ``lh_out`` can check legality against it without a hazard.

Commit
------

The commit waits for the write buffer to drain, writes CS_CRC into the CRC word, then issues one
read-back request per cycle for words 0 to 1026 (0 to 462 for the classifier set). The CRC runs
over the decoded payloads as they return, so a word changed in the array after it was written
fails the commit. The verdict is registered, and ``load_done_o`` or ``load_fail_o`` pulses in
the cycle ``status_o`` shows the outcome. The read-back has lower priority than filter reads and
word writes.

Verification
------------

``make unit-cstore`` runs ``tb_cstore`` on a -C and a -R instance and a standalone arbiter.
``prep.py`` writes two random channel sets and one classifier set with their CRC-32 from
``zlib.crc32``. A read monitor checks the latency and data of every granted read against a
shadow copy of the loads. A random phase compares ``status_o`` and every hold reply with a set
model written from the load protocol.

=============================================================  ================================
Check                                                          Result
=============================================================  ================================
commit of a correct channel set, idle port                     pass, 1,034 cycles
commit with a wrong CRC, with a word flipped in the array      load_fail, COMMIT_FAIL set
400 back-to-back random reads                                  all returned after 3 cycles
filter over classifier, filter over commit read-back           pass
begin while held, hold and begin in one cycle, load restart    pass
write buffer full while reads hold the port                    ``wr_ready_o`` low 20 cycles
scrubber slot under a permanent filter request                 granted after 4,095 cycles
reset during a commit, read in the first cycle after reset     pass, array contents kept
20,000 random cycles of holds, releases, begins and commits    matches the model every cycle
=============================================================  ================================
