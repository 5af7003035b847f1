Registers and record output
===========================

``lh_out`` holds the APB4 register file and turns record descriptors from the scheduler into
AXI4-Stream packets. It has four blocks: ``lh_out_regs`` (decode, configuration, counters,
interrupt and store commands), ``lh_out_fmt`` (record formatter with the shared ``lh_crc32``), an eight
word ``lh_fifo`` and ``lh_out_axis`` (registered stream output).

Register file
-------------

Every access is decoded in its access phase from ``paddr_i[11:2]``, and the read data is a
combinational multiplexer over voted values. A read returns what the registers hold in that
cycle. We use no setup-phase capture, because an access phase in the first cycle after reset
must return the ID while its setup phase was still in reset. ``pready_o`` is the synchronized
reset ANDed with the write-buffer stall, and it is low only while a legal CS_WDATA_HI write
meets ``cs_wr_ready_i`` low.

Every writable field sits in its own ``lh_tmr_reg``. Reserved bits are not stored. CNT_TMR adds
one in every cycle in which any of the 99 voted registers of the file has a copy mismatch. The
counters are plain 32-bit flops. CNT_BUS_ERR adds ``bus_err_i``, the others add one per pulse.
IRQ_STATUS is voted as well. A cause that arrives in the cycle of a write-one-to-clear of its
own bit stays set and is not lost.

Store commands
--------------

CS_CMD, CS_WDATA_HI and their PSLVERR checks use ``cs_status_i``, which the store registers
from its next state. A command leaves one cycle after its access phase through
``cs_cmd_valid_o``. It reaches the store state at the end of that cycle, and the status is
visible in the next one, which is the earliest access phase of the following transfer. A word
write is handed to the store in its own access phase. The following accesses are refused in
addition to those of the interface specification:

* an OP other than 1 or 2;
* a CS_WDATA_HI write while COMMIT_BUSY is 1, since the read-back would run over a changing set.

Reads of the write-only registers CS_CMD and CS_WDATA_HI return zero without an error.

ERRLOG_DATA and ERRLOG_STATUS are read straight from the store's log FIFO. A completed read of
ERRLOG_DATA pops the entry it returns through ``cs_log_pop_o``, and a refused write pops nothing.
RING_ERRLOG_DATA and RING_ERRLOG_STATUS are read from the ring's log in the same way, with
``ring_log_pop_o``. The logs are status, so the register file neither stores nor votes them.

Record path
-----------

The formatter takes a descriptor into its own registers when it starts a record, and then
pushes one word per cycle into the FIFO while it has room. The CRC register advances with each
body word, and its inverse follows as the last word with TLAST. A new descriptor is taken in
the cycle the CRC word is pushed, so records follow each other without a gap. Each FIFO entry
carries the word, TLAST and the record type, which the output stage needs to count the record
and to set IRQ_STATUS bit 0 (event) or bit 1 (overflow) when the CRC word is accepted.

The output stage is one register. It loads from the FIFO whenever it is empty or its word is
taken. A stalled sink therefore freezes data and TLAST and loses nothing. OUTPUT_IDLE is high
when the formatter is idle, the FIFO is empty and no word is waiting.

The raw windows of -R are not formatted yet, so every event record has LEN 54 and EVENT_FLAGS
bit 1 is passed on as the descriptor gives it.

Verification
------------

``make unit-out`` runs ``tb_out``, which drives a -C and a -R instance through an APB BFM and
checks them against a register model written from the register map. ``prep.py`` writes 160
random descriptors (40% overflow), and ``check.py`` rebuilds each record field by field with
``zlib.crc32`` for the CRC. A random phase draws addresses, strobes and store states and
checks every response against the map and the legality rules of the load protocol.

=========================================================  ================================
Check                                                      Result
=========================================================  ================================
reset values, read-back of every RW register, outputs      pass
first access phase after reset (read and write)            pass, ``pready_o`` after 2 edges
PSLVERR: 902 unmapped words, RO writes, partial strobes    pass
PSLVERR: every illegal store command of the spec           pass
CS_WDATA_HI stalled by ``cs_wr_ready_i``                   pass, 4 wait cycles
4,000 random accesses against random store states          pass
counters, CNT_TMR under forced copy upsets, IRQ RW1C       pass
records under five sink patterns, reset mid-record         70 + 89 records, 1 lost at reset
error log: order, pop on read, empty log, RO writes        pass
ring error log: the same checks, store log untouched       pass
40 records, eager source, ready sink                       1,267 words in 1,267 cycles
=========================================================  ================================
