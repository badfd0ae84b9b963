Repair unit
===========

The repair unit (``nmb_repair``) sits in the central part of the subsystem. It
holds the repair image of every memory in a two-port RAM, shifts repairs into
the collars through the serial repair chain and reads them back, and drives
the eFuse array to burn repair segments and load them at power-up. The
scheduler reaches it through ``nmb_repair_if``: it reads and writes image
entries while it runs RUN, ANALYZE and REPAIR SOFT, and it starts the unit's
own operations (shift, fuse program, fuse load). While an operation runs, the
unit owns the image RAM and the scheduler waits for its end.

An image entry (``image_t``) holds the allocation and flags of every spare, the
verdict, ``tested``, ``analysed`` and the failing settings. It is 164 bits wide
in the large build and 124 bits in the small build. The RAM sits behind
``nmb_ram_1r1w``, which maps the large build's 128 entries to three
``fakeregfile_128x64`` and keeps the small build's 16 entries in flops (see RAM
wrappers).


Ports
-----

======================== ===== ==================================================
Port                     Dir   Description
======================== ===== ==================================================
``clk``                  in    Clock
``rst_n``                in    Reset of the ``clk`` domain (``rst_n && por_n`` at
                               the top level, from a leaf of the reset tree)
``por_n``                in    Power-on reset, tells a power-up from ``rst_n``
                               alone (from a leaf of the reset tree)
``repair``               --    Scheduler port (``nmb_repair_if.repair``)
``chain_capture``        out   Copy every repair register into its segment
``chain_shift``          out   Shift the chain by one bit
``chain_update``         out   Copy every segment into its repair register
``chain_out``            out   Serial data into the first chain stage
``chain_in``             in    Serial data from the last chain stage
``fuse_addr[8]``         out   Fuse word address
``fuse_bit[4]``          out   Bit to program
``fuse_prog``            out   Program pulse
``fuse_sense``           out   Sense enable
``fuse_rdata[16]``       in    Sensed word
``fuse_prog_time[16]``   in    ``FUSE_PROG`` register
``fuse_sense_time[16]``  in    ``FUSE_SENSE`` register
``fuse_retry[8]``        in    ``FUSE_RETRY`` register
``fuse_status[32]``      out   Value of the ``FUSE_STATUS`` register
``repair_ready``         out   The memories carry their repair
``repair_error``         out   The last fuse load failed
======================== ===== ==================================================

The chain commands and ``chain_out`` are registers. The timing registers are
sampled when an operation starts and are held until it ends. The parameter
``CTRL_STAGES`` (1) gives the register stages between the chain commands and
the collars, which is the stage of each group described under Repair chain.


Scheduler port
--------------

``nmb_repair_if`` carries three independent handshakes: image reads, image
writes and operations. A transfer takes place at a rising edge where its
``valid`` and ``ready`` are both high. Every output of the unit is a register.

Image reads
~~~~~~~~~~~

A read of entry ``rd_mem`` is accepted in cycle t when ``rd_valid`` and
``rd_ready`` are high. ``rd_data_valid`` is high in cycle t+2 for one cycle,
with the entry in ``rd_data``. The unit takes one read per cycle, so reads can
be issued back to back, and their data returns in order. The entry returned
includes every write accepted in cycle t or earlier. ``rd_data`` holds its
value until the next read returns.

Image writes
~~~~~~~~~~~~

A write of ``wr_data`` to entry ``wr_mem`` is accepted in cycle t when
``wr_valid`` and ``wr_ready`` are high. It replaces the whole entry and is seen
by every read accepted in cycle t or later. A read and a write of one entry in
the same cycle therefore return the new entry. The unit takes one write per
cycle.

Operations
~~~~~~~~~~

An operation ``op`` is accepted in cycle t when ``op_valid`` and ``op_ready``
are high. ``op_ready`` is high when ``ready`` is high and no operation runs.
From cycle t+1 the unit owns the image, so ``rd_ready``, ``wr_ready`` and
``op_ready`` are low until the operation ends. Reads accepted up to cycle t
still return their data, and writes accepted up to cycle t are seen by the
operation.

The operation ends with ``done`` high for one cycle, with ``done_code`` and
``done_info`` valid in that cycle. Every accepted operation gives exactly one
``done``. In the cycle of ``done`` the image holds the operation's results,
and ``rd_ready``, ``wr_ready`` and ``op_ready`` are high again, so you can
issue the next read or operation in that cycle.

``abort`` asks the running operation to stop. It is taken in any cycle from
the acceptance of the operation up to its ``done``, and a pulse of one cycle
is enough. It is ignored while no operation runs, and a FUSE LOAD runs to its
end regardless of it.

Do not write back an entry after an operation that you read before it, because
the operation may have changed the entry's chain and burned flags.

======================= ============================== ===============================
``op``                  ``done_code``                  ``done_info``
======================= ============================== ===============================
``RO_SHIFT``            ``RC_OK``, ``RC_CHAIN_ERROR``, 0
                        ``RC_ABORTED``
``RO_FUSE_PROGRAM``     ``RC_OK``, ``RC_FUSE_ERROR``,  FUSE PROGRAM payload bits 51:20
                        ``RC_ABORTED``
``RO_FUSE_LOAD``        ``RC_OK``, ``RC_FUSE_ERROR``   FUSE LOAD payload bits 51:20
======================= ============================== ===============================

``done_info`` goes into bits 51:20 of the completion record as it is. The
FUSE PROGRAM payload gives records burned in ``done_info[31:24]`` and the
first free word in ``done_info[23:15]``. The FUSE LOAD payload gives segments
applied in ``done_info[31:24]``, segments skipped in ``done_info[23:16]``,
loads made in ``done_info[15:14]`` and the first free word in
``done_info[13:5]``.

Each operation writes these image fields:

======================= ================================================================
Operation               Image fields written
======================= ================================================================
``RO_SHIFT``            With ``RC_OK``, every memory with ``analysed`` set and verdict
                        repairable takes ``chain_used = used`` and
                        ``chain_defective = defective`` for every spare. Nothing else
                        changes, and with any other code the image is unchanged.
``RO_FUSE_PROGRAM``     With ``RC_OK``, ``repair_burned`` of every spare that got a
                        repair record and ``retire_burned`` of every spare that got a
                        retire record. With any other code the image is unchanged.
``RO_FUSE_LOAD``        Every entry. The allocation, lines and burned flags come from
                        the fuses, ``chain_used = used`` and
                        ``chain_defective = defective``, and the verdict, ``tested``,
                        ``analysed`` and failing settings are cleared.
======================= ================================================================

A memory's repair changes in a shift with ``RC_OK`` when it takes its
allocation and some spare has ``used`` or ``defective`` different from its
``chain_used`` or ``chain_defective`` before the shift. You can find these
memories by reading their entries before you start ``RO_SHIFT``.

Start-up
~~~~~~~~

After reset, ``ready``, ``rd_ready``, ``wr_ready`` and ``op_ready`` are low
while the unit loads the fuses (after ``por_n``) or rebuilds the image from the
chain (after ``rst_n`` alone, unless that reset cut a load short, see
`FUSE LOAD`_). ``ready`` then rises and stays high until the
next reset. ``error`` equals the ``repair_error`` port. Do not start a command
that uses the image while ``ready`` is low.


Repair chain
------------

The chain leaves the repair unit, passes one stage register per group
(``nmb_repair_stage``) and then that group's collars in collar order, and
returns from the last collar of the last group. Each stage registers
``chain_capture``, ``chain_shift`` and ``chain_update`` once for its group,
so no command net of the unit fans out to more than ``NUM_GROUPS`` stages, and
it holds one data flop that shifts with its collars. The collars of every group
therefore act one cycle after the unit's command, all in the same cycle, and
the data flops add one bit per group to the chain.

============================== ============ ============
Chain                          Large build  Small build
============================== ============ ============
Collar segment (``REPAIR_W``)  52           23
Collar bits                    6656         368
Stage data flops               8            2
Chain length                   6664         370
============================== ============ ============

A shift runs as follows:

1. One capture copies every repair register into its segment.
2. The unit reads every image entry from memory ``NUM_MEMS - 1`` down to 0,
   one ahead of the stream, and shifts the chain once per bit of its length.
   The stream carries, for each group from the last, the segment of each of its
   memories from the highest, least significant bit first, and then one bit for
   the group's stage flop. The bits that return in the same cycles are the old
   contents of the same places.
3. Each returned segment is compared with the entry's ``chain_used`` and
   ``chain_defective`` flags and lines, with line zero for a spare that has
   neither flag.
4. With no mismatch, one update copies every segment into its repair register,
   and a pass over the image sets the chain flags of every memory that took its
   allocation.

A mismatch or an abort ends the operation before the update, so the repair
registers and the image keep their contents. The segments are then left with
partly shifted contents, which the next capture replaces. A shift takes the
chain length plus ``NUM_MEMS`` plus about a dozen cycles, from its acceptance
to ``done``. In the large build it took 6,806 cycles (``make
test-repair_large``, which prints it).

After ``rst_n`` alone the unit captures the chain and shifts it once round
with its own bits, recirculating what returns, so the segments end as they
began. The chain is one bit longer in this round because the unit's own output
flop is part of the loop. The repair registers are never updated. Each
returned segment becomes the memory's allocation and chain flags, the burned
flags are taken from the entry in the RAM, and the verdict, ``tested``,
``analysed`` and failing settings are cleared.


Fuse controller
---------------

The fuse port is driven by one sequencer that senses a word or programs a bit
at a time. Before each pulse the address (and the bit) are driven for one
cycle. ``fuse_prog`` is then high for ``FUSE_PROG`` cycles and ``fuse_sense``
for ``FUSE_SENSE`` cycles, and both are low for at least one cycle between
pulses. A value of zero in either register counts as one.

A word read senses the word twice. When the two reads differ, the pair is
repeated, up to ``FUSE_READ_TRIES`` (4) pairs, and a word that never gives two
equal reads is unreadable. A bit program pulses the bit and then senses its
word. It is done when the bit reads 1. Otherwise it is pulsed again, up to
``FUSE_RETRY[3:0]`` pulses in all (a zero counts as one), after which the bit
has failed.

FUSE PROGRAM
~~~~~~~~~~~~

1. The segment list is walked from word 0 to its end with word reads.
2. The image is read once to count the records. With no record the operation
   ends with ``RC_OK``. When the segment does not fit, it ends with
   ``RC_FUSE_ERROR`` before any pulse.
3. The header, the records and the CRC are programmed one bit at a time, lowest
   bit first, so the record count of the header is written before its bit 15.
   The CRC is computed over the words as they are meant to be.
4. The segment is read back and its CRC recomputed from what was read. A
   mismatch ends the operation with ``RC_FUSE_ERROR``.
5. The three commit bits are programmed, and a pass over the image sets the
   burned flags.

``abort`` stops the sequence at the next bit, after the pulse and sense in
progress. While the header is being programmed it is held off until the header
word is complete, and from the first commit bit on it is ignored. A failed or
aborted program reports no records burned. The first free word it reports is
the header position when nothing was pulsed, the word after the header when
the header is incomplete, and the end of the segment once the header is
complete. A reset in mid-program leaves the segment uncommitted in the same
way, with the pulse in progress cut short.

Note that a commit bit that fails after another one verified leaves a segment
that the load treats as committed, while the image keeps its burned flags
clear. The next program then writes the same records again, which is harmless
because records apply in order.

FUSE LOAD
~~~~~~~~~

The load clears every image entry, then walks the list. For each header it
reads the commit mark first. An uncommitted segment is skipped by its length.
A committed one has its records read, applied to the image as they arrive and
summed into the CRC, and the CRC word is compared at the end. An unreadable
word, a CRC mismatch or a header that points past the array starts the load
again from a cleared image. After the last allowed load the image is cleared
once more and the load has failed. The image is then shifted into the chain
with every memory taking its allocation and no read-back check, since the
image no longer describes what the collars held.

The load runs at the end of ``por_n`` and on ``RO_FUSE_LOAD``. A register that
only ``por_n`` resets records that the RAM holds a complete image. It is
cleared when a load starts and set when the load's shift ends, so ``rst_n``
during a load starts the load again rather than rebuilding from a partial
image.


Status and resets
-----------------

``FUSE_STATUS`` is laid out as the register table of the specification gives
it. A load sets bits 0 to 18 and 28:20, and a program sets bit 19 and 28:20.
``repair_ready`` is low from reset until the start-up sequence ends, and while
a commanded FUSE LOAD runs. ``repair_error`` is set by a failed load and
cleared by a load that passes. Every register of the unit except the image-valid
flag is reset by ``rst_n``, so ``FUSE_STATUS`` and ``repair_error`` read zero
after ``rst_n`` alone.


Verification
------------

The unit testbench (``dv/unit/repair``) runs the repair unit with the design's
chain stages, collar segments modelled from Memory collar and an eFuse
array model with program and sense timing checks and weak bits. Its own model
of the image, the segment format and the load walk gives every expected value.
Its entries carry random failing settings in every bit, so every macro column
of the image RAM holds data that a shift must keep and a load or a rebuild must
clear.
``make test-repair`` runs the small build and ``make test-repair_large`` the
large build. The checker ``dv/sva/nmb_repair_chk.sv`` is bound to the unit in
every test.

=============================================== ==============================================
Case                                            Expected result
=============================================== ==============================================
Power-up with a blank array                     One load, nothing applied, image and collars
                                                clear
Image port                                      Read latency 2, forwarding of a write in the
                                                read's cycle, back-to-back reads
Shift with analysed and other memories          Only analysed repairable memories take their
                                                allocation, chain flags follow
Corrupted collar                                ``RC_CHAIN_ERROR``, no update, image unchanged
ABORT in mid-shift                              ``RC_ABORTED``, collars and image unchanged
Program, then program with nothing new          Segment word by word, burned flags, no pulse
                                                the second time
Power cycle                                     Load restores image and collars
Weak bit needing a second pulse                 ``RC_OK``, two pulses on that bit
Bit that never verifies                         ``RC_FUSE_ERROR`` after ``FUSE_RETRY[3:0]``
                                                pulses, segment uncommitted
Load after it                                   Segment skipped and counted
ABORT in mid-program, load, program again       Header complete, uncommitted, skipped, next
                                                segment appended after it (DR-7)
Cut header                                      Next segment at the following word
Record read wrong in both reads once            Two loads, ``RC_OK``
Record always read wrong                        Three loads, ``RC_FUSE_ERROR``, image and
                                                collars clear, ``repair_error``
Reads that differ once                          Pair read again, one load
Reads that never agree                          Three loads, ``RC_FUSE_ERROR``
Weak commit bit                                 Segment still applied (R2-5)
Burned spare found defective                    Retire record, retired spare never enabled
                                                after power-up (DR-6)
``rst_n`` alone, and ``rst_n`` in mid-shift     No fuse access, collars kept, image rebuilt
                                                with burned flags kept (R2-1)
``rst_n`` in mid-program                        Segment uncommitted, skipped by the next load
ABORT while the list is walked                  ``RC_ABORTED`` with no pulse
Unreadable header in the walk                   ``RC_FUSE_ERROR`` with no pulse
Zero bit that reads 1                           Read-back CRC fails, ``RC_FUSE_ERROR``, segment
                                                uncommitted and skipped by the next load
Full array, and an array with no free word      ``RC_FUSE_ERROR`` with no pulse
=============================================== ==============================================
