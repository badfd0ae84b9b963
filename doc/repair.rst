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


Ports
-----

======================== ===== ==================================================
Port                     Dir   Description
======================== ===== ==================================================
``clk``                  in    Clock
``rst_n``                in    Reset of the ``clk`` domain (``rst_n && por_n`` at
                               the top level)
``por_n``                in    Power-on reset, tells a power-up from ``rst_n``
                               alone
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
sampled when an operation starts and are held until it ends.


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
chain (after ``rst_n`` alone). ``ready`` then rises and stays high until the
next reset. ``error`` equals the ``repair_error`` port. Do not start a command
that uses the image while ``ready`` is low.
