Neapolis-MBIST interface specification
======================================

Neapolis-MBIST tests, diagnoses and repairs the embedded SRAMs of a SoC. You
drive it with 64-bit command words written through APB or JTAG, and it answers
each command with 64-bit result records in a result FIFO. Every memory is
reached through a collar that sits between the SoC's functional port and the
memory's test port. This page specifies what you see at the ports of
``nmb_top``, fully enough for integration and for verification.

Two builds share one RTL source. The build is chosen by its file list
(``rtl/small.f`` or ``rtl/large.f``), and every number below that depends on
the build is given in this table.

============================== ================= =================
Build parameter                Large build       Small build
============================== ================= =================
Groups x collars per group     8 x 16 = 128      2 x 8 = 16
Memories (``NUM_MEMS``)        128               16
Largest memory                 16K x 144         4K x 72
``ADDR_W``                     14                12
``MAX_WIDTH``                  144               72
``BANK_W``, ``ROW_W``          2, 12             2, 10
``BIT_W`` (data bit index)     8                 7
Spare rows, spare columns      2, 2              1, 1
Word backgrounds (``NUM_BG``)  9                 8
``MAP_CHUNKS``                 3                 2
``MISR_W``, ``SIG_CHUNKS``     144, 3            72, 2
``REPAIR_W``                   52                23
Link ``TIMEOUT`` in cycles     668               200
``BUILD`` register             ``0x22901008``    ``0x11480802``
============================== ================= =================

Memory ``m`` is collar ``m % COLLARS_PER_GROUP`` of group
``m / COLLARS_PER_GROUP``. The geometry of every memory (rows, column mux,
banks, width, read latency) is a constant of the build, listed in the
``GEOM`` table of the build configuration package ``nmb_cfg``, one
``geom(rows, column mux, banks, width, read latency)`` entry per memory in
memory order. That table is part of this specification.


Ports
-----

The JTAG ports belong to the ``tck`` domain and every other port to the
``clk`` domain. Per-memory ports are packed arrays indexed by the memory
number ``m``, and the repair ports also by the spare index ``s``.

Clock, resets and SoC signals
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================ ===== ===== ================================================
Port             Dir   Width Description
================ ===== ===== ================================================
``clk``          in    1     533 MHz clock of the controllers, collars and
                             memories
``rst_n``        in    1     Synchronous active-low reset of the ``clk``
                             domain
``por_n``        in    1     Synchronous active-low power-on reset, ``clk``
                             domain
``irq``          out   1     Interrupt, level, active high
``fault``        out   1     Latched safety fault to the SoC fault collector
``fault_code``   out   4     Code of the latched fault
``repair_ready`` out   1     The memories carry their repair
``repair_error`` out   1     Qualifies ``repair_ready``: the fuse load failed
================ ===== ===== ================================================

APB
~~~

======================== ===== ===== ========================================
Port                     Dir   Width Description
======================== ===== ===== ========================================
``psel``, ``penable``    in    1     APB4 select and enable
``pwrite``               in    1     Write transfer
``paddr``                in    12    Byte address
``pwdata``               in    32    Write data
``pstrb``                in    4     Write strobes
``pprot``                in    3     Ignored
``prdata``               out   32    Read data
``pready``               out   1     Transfer complete
``pslverr``              out   1     Transfer refused
======================== ===== ===== ========================================

JTAG
~~~~

============ ===== ===== ====================================================
Port         Dir   Width Description
============ ===== ===== ====================================================
``tck``      in    1     Test clock, up to 50 MHz, asynchronous to ``clk``
``trst_n``   in    1     Synchronous active-low TAP reset (needs ``tck``
                         edges)
``tms``      in    1     Test mode select, sampled at the rising edge
``tdi``      in    1     Test data in, sampled at the rising edge
``tdo``      out   1     Test data out, changes on the falling edge
``tdo_en``   out   1     High while ``tdo`` carries data (Shift-IR,
                         Shift-DR), changes on the falling edge
============ ===== ===== ====================================================

eFuse array
~~~~~~~~~~~

============== ===== ===== ==================================================
Port           Dir   Width Description
============== ===== ===== ==================================================
``fuse_addr``  out   8     Word address (256 words of 16 bits)
``fuse_bit``   out   4     Bit to program within the word
``fuse_prog``  out   1     Program pulse for the addressed bit
``fuse_sense`` out   1     Sense enable for the addressed word
``fuse_rdata`` in    16    Sensed word, valid at the end of the sense time
============== ===== ===== ==================================================

The fuse array's timing and contents are given under Redundancy analysis and
repair.

Per memory
~~~~~~~~~~

====================== ===== ============= ==================================
Port                   Dir   Width         Description
====================== ===== ============= ==================================
``func_req[m]``        in    1             Functional access request
``func_we[m]``         in    1             Functional write enable
``func_addr[m]``       in    ``ADDR_W``    Functional address
``func_wdata[m]``      in    ``MAX_WIDTH`` Functional write data
``func_rdata[m]``      out   ``MAX_WIDTH`` Functional read data, equal to
                                           ``mem_rdata[m]``
``func_busy[m]``       out   1             The memory is in test mode
``mem_ce[m]``          out   1             Memory chip enable
``mem_we[m]``          out   1             Memory write enable
``mem_addr[m]``        out   ``ADDR_W``    Memory address
``mem_wdata[m]``       out   ``MAX_WIDTH`` Memory write data
``mem_rdata[m]``       in    ``MAX_WIDTH`` Memory read data
``rep_row_en[m][s]``   out   1             Spare row ``s`` enabled
``rep_row_addr[m][s]`` out   ``BANK_W`` +  Row line replaced by spare row
                             ``ROW_W``     ``s``
``rep_col_en[m][s]``   out   1             Spare column ``s`` enabled
``rep_col_bit[m][s]``  out   ``BIT_W``     Data bit replaced by spare
                                           column ``s``
====================== ===== ============= ==================================

Outputs in reset
~~~~~~~~~~~~~~~~

While the ``clk`` domain is in reset (see Resets), ``pready``, ``pslverr``
and ``prdata`` are zero. ``irq``, ``fault``, ``fault_code``,
``repair_ready``, ``repair_error`` and the fuse outputs are zero from the
second cycle of a reset to the first cycle after it. From the second cycle
of a reset the collars keep their memory ports on the functional side, so
functional accesses go on during the reset. The exceptions are the write-back
of a saved word under ``rst_n`` alone and the repair port, which only
``por_n`` clears (see Resets). ``tdo_en`` is low from the first falling edge
of ``tck`` while ``trst_n`` is low.


Port timing
-----------

Memory and functional ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory address is ``{bank, row, column}`` packed at the least significant
bits with the memory's own field widths: ``log2(banks)`` bank bits,
``ceil(log2(rows))`` row bits and ``log2(column mux)`` column bits. The upper
bits are zero. When the number of rows is not a power of two, the addresses
with a row at or above the row count are unused and are never accessed by a
test.

The memory samples ``mem_ce``, ``mem_we``, ``mem_addr`` and ``mem_wdata`` at a
rising edge of ``clk``. A write updates the array at that edge, so a read at
the next edge returns the new word. Read data of a read sampled at edge E is
sampled by the collar at edge E + L, where L is the memory's read latency (1, 2
or 3). Data bits at and above the memory's width are not used. They are driven
zero on writes and masked in every comparison.

Outside test mode the collar passes ``func_req``, ``func_we``, ``func_addr``
and ``func_wdata`` to the memory port through a multiplexer with no register,
and ``func_rdata`` is the memory's read data. The address bits above the
memory's own field widths and the data bits at and above its width are driven
zero on that path too. ``func_busy`` is a registered output. A functional
access takes place in a cycle where ``func_req`` is high and ``func_busy`` is
low. While ``func_busy`` is high the functional master must hold its request,
which is served in the first cycle after ``func_busy`` falls.

A collar enters test mode only in a cycle where ``func_req`` is low, and
``func_busy`` is high from the next cycle. If the functional side keeps
``func_req`` high for ``ENTER_WAIT`` (16) cycles after the collar is asked to
enter, the collar refuses and the memory stays functional. When the test of a
memory ends, the collar restores any word that a transparent test left
inverted, then lowers ``func_busy``.

Repair port
~~~~~~~~~~~

A spare row replaces every word of one row line, given as ``{bank, row}`` with
the bank in the upper ``BANK_W`` bits and the row in the lower ``ROW_W`` bits
of ``rep_row_addr``. A spare column replaces one data bit, given by
``rep_col_bit``, in every word. Where an enabled spare row and an enabled
spare column meet, the memory gives that bit from a cell of both spares, so a
spare row covers the cells of a spare column on its line and a spare column
those of a spare row on its bit. The repair port is driven by the collars'
repair update registers. It changes only when a repair is applied, never while
the repair chain shifts. A spare that is marked defective is never enabled.

APB
~~~

An access to a host register (``0x000`` to ``0x020``) and every write
complete in the first access cycle, with no wait state. A read at ``0x024`` or
above takes one wait state, also when the address is unmapped. An address
with ``paddr[1:0]`` not zero is unmapped and answers with no wait state.
``pslverr`` is asserted, and a write has no effect, in these cases:

- a write to ``CMD_HI`` that would push into a full command queue (ABORT and
  STATUS are never refused),
- a read of ``RES_LO`` or ``RES_HI`` while the result FIFO is empty, which
  returns zero,
- an access to an unmapped address, or a write to a read-only register, where
  a read returns zero,
- a write whose ``pstrb`` is not ``4'b1111``,
- a write to a ``WEIGHT`` register with a zero weight in any field,
- a write to ``WATCHDOG`` whose bits 23:0 are below 64,
- a write to ``UCODE`` while a command is running or INFIELD runs.

While the ``clk`` domain is in reset, ``pready`` is low and no transfer
completes. The host registers every transfer in its setup cycle, so a
transfer whose access phase is already under way when the reset ends takes
one more wait state than usual. ``penable`` is not checked.


Resets
------

``rst_n`` and ``por_n`` reach the units through a registered reset tree, so
both act ``RESET_DELAY`` (2) ``clk`` cycles late. The ``clk`` domain is in
reset from the first rising ``clk`` edge after the first edge that samples
``rst_n`` or ``por_n`` low, up to the first rising edge after the first edge
that samples both high, so each end comes exactly two cycles after the
port's own, and every unit of the domain enters and leaves reset
in the same cycle. Every rule of this page about the ``clk`` domain in reset,
or about a reset that ends, refers to that interval.

``rst_n`` resets every register of the ``clk`` domain except the repair
update registers of the collars, their segments of the repair chain and the
collars' save state. A chain sequence starts with a capture of the update
registers, so a segment's value left from before the reset is never seen. The command
queue, the result FIFO and every job are lost, and every collar returns to
functional mode. A collar that holds a word inverted by a transparent test
keeps ``func_busy`` high until it has written the saved word back, which it
does while the domain is in reset, and then lowers ``func_busy``. ``rst_n`` must
stay low for at least two ``clk`` cycles with ``clk`` running.

A reset of the ``clk`` domain does not reset the TAP. A JTAG command is pushed
at the rising ``tck`` edge that leaves Update-DR. A push whose edge comes while
the ``clk`` domain is in reset, or within one ``clk`` cycle after the reset
ends, is dropped and reported as not accepted. A later edge pushes the word as
usual, also when the TAP entered Update-DR before the reset. A capture of the
result register while the ``clk`` domain is in reset takes no record.

``por_n`` is the power-on reset. It must be low whenever power comes up. It
resets everything that ``rst_n`` resets, and also clears the repair update
registers, the chain segments and the collars' save state. Either of the two
puts the ``clk`` domain in reset, for the interval given above.

``trst_n``, or five ``tck`` cycles with ``tms`` high, resets the TAP to
Test-Logic-Reset with IDCODE selected. The ``clk`` domain is not affected. A
JTAG command whose push is still crossing to ``clk`` when the TAP is reset is
either pushed once or lost, never pushed twice. A lost command never produces a
completion record, so the tester sees it missing. No command is ever pushed
that was not written through Update-DR, also when ``tck`` stops with the TAP in
an arbitrary state. ``trst_n`` must be low at power-up, and what a TAP that
powers up without it can push is described under Rules for the tester.

After ``rst_n`` with ``por_n`` high, the repair already in the collars is
kept. After ``por_n``, the repair is loaded from the fuses (``FUSE LOAD``)
before any queued command runs. Both are described under FUSE LOAD.


Commands
--------

Issuing commands
~~~~~~~~~~~~~~~~

Write the lower half of a command word to ``CMD_LO`` and the upper half to
``CMD_HI``. The write to ``CMD_HI`` pushes ``{CMD_HI, CMD_LO}`` into the
command queue of 8 words. Through JTAG, shift the 64-bit word into the ``CMD``
data register, and Update-DR pushes it. When APB and JTAG push in the same
cycle, the APB word is queued first. A push into a full queue is refused: APB
answers ``pslverr``, and JTAG sets the sticky ``jtag_overflow`` status bit. The
bit is cleared by writing 1 to bit 3 of ``IRQ_STATUS`` or by a TAP reset.

Commands run one at a time in queue order. ABORT and STATUS with every other
bit clear bypass the queue and are accepted even when it is full. With any
other bit set they are queued like any other command and complete with
``INVALID``. The bypass works as follows:

- STATUS writes its completion record, which carries the status word, into the
  result FIFO without waiting for the running command.
- ABORT stops the running command. Every group is stopped, every collar returns
  to functional mode and every open job completes as aborted (the cycle-exact
  rules are under ABORT and faults meeting other work). The running command
  completes with ``ABORTED``, then ABORT completes with ``OK``, then every
  command that was in the queue when ABORT was pushed completes with
  ``ABORTED`` in queue order without running. Such a command has a zero payload
  and changes no register, ``RESULT`` entry or image entry. Commands pushed
  after ABORT run normally.

Every command produces exactly one completion record. DIAG, ANALYZE and REPAIR
SOFT put their data records ahead of their completion record. When the result
FIFO is full, the command engine waits, and no record is dropped.

Command word fields
~~~~~~~~~~~~~~~~~~~

Bits 63:60 hold the opcode. Every bit that a command does not use must be zero,
or the command completes with ``INVALID``.

====== ================= ====================================================
Opcode Command           Fields
====== ================= ====================================================
0x1    RUN               by_mem, alg, start, bg_all, bg, groups or mem, budget,
                         pause
0x2    DIAG              mem
0x3    ANALYZE           groups
0x4    REPAIR SOFT       none
0x5    FUSE PROGRAM      none
0x6    FUSE LOAD         none
0x7    INFIELD           alg, start, window, groups, period
0x8    STATUS            none
0x9    ABORT             none
0xA    CONFIG            reg, data
0xB    SIGNATURE         sig_mem, chunk, sig_data
====== ================= ====================================================

Opcodes 0x0 and 0xC to 0xF complete with ``INVALID``.

========= ======== ============================================================
Bits      Field    Meaning
========= ======== ============================================================
59        by_mem   RUN: 1 selects one memory by ``mem``, 0 selects groups
58:57     alg      Algorithm: 0 March C, 1 9N March, 2 transparent March C,
                   3 user microcode
56:52     start    First microcode entry of a user algorithm (alg 3), else zero
51        bg_all   RUN: run every background of the build
50:42     bg       RUN: background mask, bit k selects background k
51:42     window   INFIELD: operations per window
41:34     groups   Group mask, bit g selects group g. 0xFF selects every group
                   of the build
40:34     mem      Memory number (RUN with by_mem, DIAG)
33:26     budget   RUN: power budget, 0 takes the ``BUDGET`` register
25:2      pause    RUN: pause length in cycles, 0 takes the ``PAUSE`` register
25:2      period   INFIELD: window period in cycles
1         misr     RUN: run every selected memory in signature mode
59:48     reg      CONFIG: byte address of a configuration register
31:0      data     CONFIG: value written
56:55     chunk    SIGNATURE: chunk index, 3 for the setting key
54:48     sig_mem  SIGNATURE: memory number
47:0      sig_data SIGNATURE: chunk bits or setting key
========= ======== ============================================================

A command completes with ``INVALID`` and has no other effect when:

- the opcode is not listed, or a bit outside the command's fields is set,
- RUN, ANALYZE or INFIELD selects no group, or sets a group bit at or above
  the group count while the mask is not 0xFF,
- ``mem`` is at or above the memory count,
- RUN with alg 0, 1 or 3 has ``bg_all`` clear and a zero background mask, or
  sets a bit of the background mask at or above ``NUM_BG`` (also when
  ``bg_all`` is set, which otherwise makes the mask a don't-care),
- RUN with alg 2 has ``bg_all`` clear (its background mask is ignored),
- RUN or INFIELD with alg 3 starts at an entry that was never written, or no
  entry from ``start`` to entry 31 has the last flag, or an entry between
  ``start`` and the first last flag was never written,
- ``start`` is nonzero with an algorithm other than 3,
- RUN with alg 2 has the ``misr`` bit set,
- CONFIG names an address that is not a writable configuration register,
  writes a zero weight, or writes ``WATCHDOG`` with bits 23:0 below 64,
- SIGNATURE breaks one of its own rules, given under SIGNATURE.


Running tests
-------------

RUN
~~~

RUN tests the selected memories, each with the algorithm once per selected
background. By group mask, every memory of the selected groups is tested. By
memory number, one memory is tested. Each memory's test is a job of its group.
A group runs one job at a time, and the groups run in parallel.

Before a job starts, the memory's weight is reserved from the budget, and it is
released when the job result arrives. The sum of the weights of the memories
whose ``func_busy`` is high therefore never exceeds the budget. A memory whose
weight exceeds the budget is not tested.

When a group is free, the scheduler picks, among the free groups that have a
pending memory whose weight fits the free budget, the group with the most
remaining work (the sum of the word counts of its pending memories), and in it
the largest pending memory (by word count) whose weight fits. Ties go to the
lower group and the lower collar index.

A job starts with the collar's enter handshake. If the collar refuses because
the functional side stays busy, the memory is taken again after every other
pending memory of its group, at most twice. After the third refusal it is not
tested.

Every read is compared with its expected word. A job passes when no read fails.
At the start of every job, after the enter handshake, the collar's comparator
is checked with a forced mismatch that does not access the memory. A job whose
check fails is stopped, its memory is reported as not tested, and the check
raises a fault (see Safety).

The log of a group is cleared when the first job of a RUN starts in that group.

A memory counts as tested only if its collar stayed in test mode from the
grant to the end of its job. The collar tells its group, in the answer to the
job's exit, whether it was still in test mode. A job whose collar left test
mode before the exit ends as aborted, never as passed or failed. The rule
matters only where ``por_n`` reaches the collars alone, as in a group
testbench, because at ``nmb_top`` only a reset of the whole ``clk`` domain
takes a collar out of test mode in mid-job, and that reset ends the job anyway.

Algorithms
~~~~~~~~~~

An algorithm is a list of March elements. Each element has an address order (up
or down, and "either" runs as up), an address mode, a data pattern, one to four
operations each with read or write and a polarity, or it is a pause. The whole
algorithm runs once for each selected background, in ascending background
order.

===== ======================= ===============================================
alg   Name                    Elements
===== ======================= ===============================================
0     March C                 up(w0); up(r0,w1); up(r1,w0); down(r0,w1);
                              down(r1,w0); up(r0)
1     9N March with retention up(w0); up(r0,w1); up(r1,w0); down(r0,w1);
                              down(r1,w0); pause; up(r0,w1); pause; up(r1)
2     Transparent March C     up(r0,w1); up(r1,w0); down(r0,w1);
                              down(r1,w0); up(r0)
3     User                    from the microcode RAM, from ``start``
===== ======================= ===============================================

The ROM algorithms use the solid pattern and row-fast addressing without
complement. Algorithm 1 is the 9N March test of the reference chapter
*Finite State Machine Based Built In Self Test and Diagnosis* (section Memory
BIST, its 9N March test table) with the retention part as wait, read 0 and
write 1, wait, read 1.

Elements are numbered from 0 at the algorithm's first element, pause elements
included. A user algorithm runs from entry ``start`` to the first entry with
the last flag. The microcode entries are cleared by ``rst_n``.

Pauses
~~~~~~

A pause element of length P leaves the memory port without a test operation
for exactly max(P, 2) cycles, wherever it stands in the algorithm. P is the
RUN's ``pause`` field, or the ``PAUSE`` register when the field is 0, so a
length of 0 comes only from the register. At the memory port the first
operation after a pause follows the last operation before it by max(P, 2) + 1
cycles. This holds between two elements, between two backgrounds when the
pause ends or starts the algorithm, and for pauses in a row, whose lengths add
up. A pause that ends the algorithm's last background runs in full before the
job's exit, so ``func_busy`` falls max(P, 2) cycles later than after the same
algorithm without that pause, when every read of the job has returned before
its last operation.

Microcode entries
~~~~~~~~~~~~~~~~~

An entry of the ``UCODE`` registers holds one element in bits 17:0.

====== =========== ============================================================
Bits   Field       Meaning
====== =========== ============================================================
17     last        Last element of the algorithm
16     pause       Pause element: no operations, waits the pause length
15:14  order       0 up, 1 down, 2 either (runs as up), 3 up
13     col_fast    0 row-fast, 1 column-fast
12     complement  Address complement
11:10  pattern     0 solid, 1 checkerboard, 2 row stripe, 3 column stripe
9:8    op_count    Number of operations minus one
7:0    ops         Operation j in bits 2j+1:2j, first operation in bits 1:0:
                   bit 2j+1 write (1) or read (0), bit 2j polarity
====== =========== ============================================================

Address order
~~~~~~~~~~~~~

N is the number of valid words of a memory (rows x column mux x banks). In
row-fast mode the row changes fastest, then the column, then the bank. In
column-fast mode the column changes fastest, then the row, then the bank. With
address complement, the up order visits the address at linear index 0, then its
mirror, then index 1, then its mirror, and so on, where the mirror of
``{b, r, c}`` is ``{banks-1-b, rows-1-r, mux-1-c}`` (linear index N-1-i). Down
is the exact reverse of up in every mode.

Data
~~~~

Background 0 is all zeros. Background k (k from 1) sets data bit i to bit k-1
of i. The pattern then XORs every bit of the word with a value from the
address: solid 0, checkerboard ``row[0] ^ column[0]``, row stripe ``row[0]``,
column stripe ``column[0]``. Polarity 1 inverts the word. A read fails when
any bit of the read word within the memory's width differs from the expected
word. The fail map is expected XOR read, masked to the width.

Element cost
~~~~~~~~~~~~

An element of k operations holds each address for k cycles. At the memory port
every element costs at most N x k + 8 cycles per background, counted from the
first access of the element to the first access of the next element, on every
geometry, with reads and writes back to back.


Fail log and DIAG
-----------------

Each group has a fail log of 64 entries. An entry holds a memory and address,
the OR of the fail maps of every failing read at that address, a count of those
reads that saturates at 255, and the element and background of the first fail.
Entries are allocated in the order of their first fail, starting at index 0.
When the log is full, a fail at a new address is not stored, sets the
memory's overflow flag and is still counted in the memory's fail count. The
memory's fail count counts every failing read and saturates at 65535.

DIAG mem=N streams the log entries of memory N in increasing index order. Each
entry gives one DIAG_ENTRY record followed by ``MAP_CHUNKS`` DIAG_MAP
records. When the memory's last signature is valid, ``SIG_CHUNKS`` SIGNATURE
records follow the entries (see Signature mode), and the completion record
follows the last record.


In-field test
-------------

Transparent test
~~~~~~~~~~~~~~~~

A transparent test leaves every word as it found it. It runs word by word: for
each address, the first operation is a save read, which loads the word into the
collar's save register, and the engine waits for the saved word before the
first write. Every later operation of the algorithm is applied to the same
word, with data equal to the saved word XOR the operation's polarity, and every
read is compared with that value. The elements' address order and mode and the
backgrounds do not apply. Algorithm 2 on one word is r0, w1, r1, w0, r0, w1,
r1, w0, r0 (9 operations). A fail is logged like any other, with the element
and background fields of the operation that failed (background 0).

An algorithm can run transparently only if its first operation is a read, it
has no pause element, and its last write, if it has any, has polarity 0.
Algorithm 2 meets this. A user algorithm is checked when the command is decoded.

RUN with alg 2 tests each selected memory with one transparent pass over all
of its words, in the row-fast up order without complement, as one job. It is
scheduled, reserved and reported like any other RUN.

INFIELD
~~~~~~~

INFIELD alg=A start=S window=W groups=mask period=P starts a background mode
that runs until ABORT. The command writes its completion record with ``OK``
once every selected group has acknowledged its in-field frame, and the
``infield`` status bit stays high until the mode ends. If a selected group
becomes unreachable before it acknowledges its frame, INFIELD completes with
``NOT_TESTED`` once the other groups have acknowledged theirs, and the mode
runs on in those groups. While the mode runs, RUN, ANALYZE, REPAIR SOFT, FUSE
PROGRAM, FUSE LOAD, INFIELD and a CONFIG write to the microcode RAM complete
with ``BUSY``, and an APB write to ``UCODE`` is refused. STATUS, ABORT, DIAG
and the other CONFIG writes work as usual. A word is checked first, so an
invalid word completes with ``INVALID`` also while the mode runs.

Besides the checks under Command word fields, INFIELD completes with
``INVALID`` when:

- A is not 2 or 3, or A is 3 and the user algorithm cannot run transparently,
- W is smaller than the operations of one word (9 for algorithm 2),
- ``P >> log2(NUM_GROUPS)`` is smaller than the window bound
  ``W + ((W >> 1) << SAVE_WAIT_LOG2) + WINDOW_OVERHEAD`` cycles, with
  ``SAVE_WAIT_LOG2`` = 3 and ``WINDOW_OVERHEAD`` = 64.

Window times
^^^^^^^^^^^^

The central unit and every group count ``clk`` cycles in a 32-bit time base
that is zero in the first cycle after the reset of the ``clk`` domain ends and wraps at 2^32, so all
of them hold the same value in every cycle. When INFIELD is decoded at time t,
group g has its first window time at
``t + INFIELD_START_DELAY + g x (P >> log2(NUM_GROUPS))``, with
``INFIELD_START_DELAY`` = 4096, and a window time every P cycles after it. The
central unit sends each selected group an in-field frame that carries the
algorithm, W, the operations of one word, P and the group's first window time.
A frame that arrives late, because the link retried it, starts the group at a
later window time of its phase. A group that takes the frame in cycle c steps
past the window times it has missed at one period every three cycles, and
starts at the first window time ``first + k x P``
(k from 0 up) that is later than ``c + 3k + 6``. Windows of different groups
never overlap, because a window never lasts longer than the window bound and
the groups' window times are at least one bound apart.

Windows
^^^^^^^

Every INFIELD starts each memory of its groups at word 0, and its round robin
at memory 0. At each window time the group takes the next memory of its group,
round robin over the group's memories, through the collar's enter handshake. A
refusal ends the window with nothing tested, and the next window takes the
next memory. After a grant, the engine runs the comparator check of a
job start (no status read), then tests whole words in the order of RUN with
alg 2, starting where the memory's last window stopped. It starts a word only
while both of these hold:

- the window's remaining operations cover the operations of one word (each
  word started takes its operations from the window's count W, and the
  comparator check is not counted in W),
- at most ``B - 2 x word_ops - 40`` cycles have passed since the window time,
  where B is the window bound, in the cycle of the last operation of the word
  before. The first word of a window is always started.

The second rule keeps a window inside its bound when the save waits are long
compared with the operations, as they can be for a user algorithm with short
elements. For algorithm 2 it never ends a window before the first rule does, so
the words of a window follow from W alone. The window also ends after the
memory's last word, and the memory's next window starts again at its word 0.
When a window ends, the collar writes back any word left inverted and returns
to functional mode. A memory's weight is not reserved for in-field windows,
and no redundancy analysis runs.

A window never lasts longer than the window bound, from the cycle of its
window time to the cycle in which ``func_busy`` of its memory falls.

Events
^^^^^^

A fail during INFIELD is logged like a fail in a RUN. INFIELD does not clear
the log, and the next RUN does. The group also reports the fail as an in-field
event. It keeps one pending event per memory: the address, element and
background of the memory's first fail since its last event frame, and the
number of fails merged into it, saturating at 255. It sends one event frame at
a time and takes the memories with a pending event round robin. An event that
the group has offered to the link no longer merges, so a memory's later fails
open a new pending event while the frame waits or is on the ring. Pending
events of the group are kept when the mode ends and are still sent.

The centre always acknowledges an event frame. It keeps one pending event per
memory, adds the count of every frame into it, saturating at 255, and keeps
the address, element and background of its first frame. It writes the memory's
EVENT record when the result FIFO has room and no other record is being
written, in the order in which the memories' events became pending. So a full
FIFO never stalls the ring or makes a group unreachable. An EVENT record can
come between any two records of a command, and its kind identifies it.

An in-field fail also raises ``fault`` with the MEMORY code (see Safety),
within 64 cycles of the cycle in which the memory returns the failing read. It
is a fault of the memory, not of the subsystem, so INFIELD goes on and nothing
is aborted. A failing read whose data return after ABORT or a stop can be
dropped without an event or a fault, and it may or may not enter the fail
log, so a DIAG after such a stop can show it or not.

End of the mode
^^^^^^^^^^^^^^^

ABORT, a safety fault other than MEMORY, and ``rst_n`` end INFIELD. A window in
progress stops, its collar writes back a word left inverted, then returns to
functional mode. From 64 cycles after the ABORT command is pushed, no window
starts and no memory operation other than that write-back is issued. ABORT
between the read and the write of one operation issues no write. A group whose
stop line rises for another reason, such as the group becoming unreachable,
stops its windows, and the ``infield`` bit stays high until ABORT. Pending
events at the centre are kept and written after the mode ends.


Signature mode
--------------

Some memories have no compare data: their read data passes through logic that
the engine does not model, so no expected word exists for a read. Such a
memory is tested in signature mode. Every read answer of its job is folded
into a signature register (MISR), and at the end of the job the signature is
compared with an expected signature that you write beforehand with SIGNATURE
commands.

Compare flag
~~~~~~~~~~~~

Each memory of the build table has a compare flag (field ``compare`` of
``geom_t``). A memory whose flag is 0 has no compare data. The builds have
these memories without compare data, and the build of the fault-location
campaign has none:

========== ============ ==================================================
Build      Memory       Geometry
========== ============ ==================================================
Small      5 (group 0)  64 words x 8 bits, read latency 1
Small      14 (group 1) 80 words x 12 bits, read latency 3
Large      13 (group 0) 88 words x 48 bits, read latency 1
Large      37 (group 2) 1024 words x 144 bits, read latency 2
Large      90 (group 5) 256 words x 144 bits, read latency 1
========== ============ ==================================================

Jobs in signature mode
~~~~~~~~~~~~~~~~~~~~~~

A job runs in signature mode when its memory has no compare data, or when its
RUN has the ``misr`` bit set, which puts every selected memory in signature
mode. Signature mode is never transparent:

- RUN with the ``misr`` bit and alg 2 completes with ``INVALID``,
- a memory without compare data in a RUN with alg 2 is not tested, no job
  is started for it, and it counts as not tested,
- INFIELD never enters a memory without compare data. The round robin of its
  group passes over it.

A job in signature mode issues exactly the memory operations of the same job
in compare mode, with the same pauses, and meets the element cost target.
The collar's forced-mismatch check runs at its start as before. The collar
answers every read with the read word, masked to the memory's width, in place
of the fail map, and never reports a fail. The fail log and the analysis
therefore see nothing from the job, and the memory's fail count and overflow
flag in ``RESULT`` are zero after it. The log of the group is still cleared
when the first job of a RUN starts in that group, whatever its mode.

MISR
~~~~

Each group has one signature register of ``MISR_W`` bits, equal to
``MAX_WIDTH`` (144 in the large build, 72 in the small build). Bit i of the
register is the coefficient of x^i of a polynomial over GF(2). The feedback
polynomial is primitive:

============ ============================================================
Build        Polynomial
============ ============================================================
Large (144)  x^144 + x^143 + x^75 + x^74 + 1
Small (72)   x^72 + x^66 + x^25 + x^19 + 1
============ ============================================================

The register is cleared to zero when a signature job starts. Every read
answer of the job, over every element and background, is folded in the order
in which the reads were issued, which is the order in which they return. A
fold of answer A takes the signature S to S x x mod P + A, that is::

    S' = {S[MISR_W-2:0], 1'b0} ^ (S[MISR_W-1] ? T : 0) ^ A

where T has bit i set for every term x^i of P below x^MISR_W (bit 0
included). A is the read word masked to the memory's width, and its bits at
and above the width are zero. Writes, check operations and status reads are
not folded. The signature of the job is the register after the fold of its
last read answer.

Expected signatures and SIGNATURE
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every memory has an expected signature of ``SIG_CHUNKS`` chunks of 48 bits
(three in the large build, two in the small build) and a setting key, each
with a written flag. Chunk c holds signature bits 48c+47 to 48c. The key holds
the setting of the test that the expected signature belongs to:

========= ======== ====================================================
Key bits  Field    Meaning
========= ======== ====================================================
15:14     alg      Algorithm 0, 1 or 3
13:9      start    First microcode entry for alg 3, else zero
8:0       bg       Background mask, bit k for background k
========= ======== ====================================================

SIGNATURE sig_mem=N chunk=c sig_data=D writes chunk c of memory N's expected
signature with D, or its key with the low 16 bits of D when c is 3, and sets
that chunk's written flag. A chunk is written whole, so a chunk write needs no
write mask. SIGNATURE tests nothing and is accepted while INFIELD runs. It
completes with:

- ``OK`` when the memory's group has taken the chunk,
- ``NOT_TESTED`` when the memory's group is unreachable when the command
  starts, in which case nothing is written,
- ``INVALID`` when ``sig_mem`` is at or above the memory count, a data chunk
  index is at or above ``SIG_CHUNKS`` (so chunk 2 of the small build is
  invalid), a data chunk sets a bit at or above ``MAX_WIDTH``, or the key has
  alg 2, a nonzero ``start`` with alg 0 or 1, a zero background mask, a mask
  bit at or above ``NUM_BG``, or any of bits 47:16 set.

A group that becomes unreachable while it has not acknowledged the chunk
completes the command with ``NOT_TESTED``, and the chunk may or may not be
written. SIGNATURE has no payload.

``rst_n`` clears every written flag. A write to the microcode RAM (``UCODE``
by APB, or CONFIG) clears the key's written flag of every memory whose key has
alg 3, because the user algorithm may have changed. A key written by a
SIGNATURE command that is taken from the queue after the microcode write
completes is kept.

Outcome of a signature job
~~~~~~~~~~~~~~~~~~~~~~~~~~

The setting of a job is its RUN's algorithm, ``start`` and background mask.
With ``bg_all`` the mask has every bit below ``NUM_BG`` set, and alg 2 has no
setting because it never runs in signature mode. When the last read answer
of a signature job has been folded, the group compares the signature with the
memory's expected signature, if every chunk and the key are written and the
key equals the job's setting. The job's outcome is then:

================ ======================== ===================================
Outcome          Condition                Counted by RUN as
================ ======================== ===================================
pass             Expected signature equal tested
fail             Expected signature       tested and failed
                 differs in any bit
no expected      A chunk or the key not   not tested
signature        written, or the key
                 differs from the setting
================ ======================== ===================================

The ``RESULT`` outcome of the memory is pass, fail or not tested in these
three cases. RUN gives its code by the usual order, so a RUN with a memory
that has no expected signature completes with ``NOT_TESTED`` unless
``ABORTED`` or ``OVER_BUDGET`` applies.

In every case the group keeps the signature as the memory's last signature,
with a valid flag and whether it matched, until the memory's next signature
job. DIAG reads it (see DIAG). The job result that the group sends to the
centre carries only the outcome, so it still takes one link slot.

A signature job leaves the memory's analysis state unchanged: its allocation,
verdict, tested flag, analysed flag and failing settings. A memory's
signature-fail flag in the ``SIG`` registers is set by a signature job that
fails, and the register keeps that job's setting. The flag is cleared by a
later signature job of the memory that passes, whatever its setting, and, for
a memory with compare data, by a later compare job that passes or fails and
whose setting covers the failing one: the same algorithm and ``start``, and a
background mask that contains the failing mask. A failing setting of alg 3 is
covered only while the microcode RAM has not been written since the failing
signature job that set the flag, so after such a write only a passing
signature job clears the flag. A later failing signature job that finds the
flag set replaces the setting but keeps that mark. Such a compare job sees every
fail that a signature of its setting can, and its fails reach the analysis as
usual. A job with no expected signature changes neither the flag nor the
setting. ``rst_n`` clears the flags.

While the signature-fail flag of a memory is set:

- ANALYZE reports the memory in its VERDICT record with verdict unrepairable
  and the signature bit set, and counts it as unrepairable. The image entry
  keeps its own verdict.
- REPAIR SOFT lets an analysed memory take no part in the shift and re-test,
  and counts it as not repaired. Its VERDICT record after the command has the
  repaired flag clear and the signature bit set. A signature gives no fail
  address, so no allocation exists to confirm.

Compare check
~~~~~~~~~~~~~

In every signature job, after the last fold and before the compare, the
group safety unit drives the signature compare with the signature against its
own inverse. The difference must come back all ones over ``MISR_W`` bits. A
missing mismatch raises the comparator-check fault (``CHECK_MISSED``), the
job ends with its memory not tested, and its last signature is left not
valid. The check does not access the memory.

DIAG of a signature
~~~~~~~~~~~~~~~~~~~

DIAG mem=N fetches memory N's last signature from its group after the log
entries. When it is valid, DIAG writes one SIGNATURE record per chunk, chunk 0
first, ahead of the completion record. Bits 22 and 21 of the DIAG payload
tell whether a signature was streamed and whether it matched its expected
signature. A memory that has not run a signature job since ``rst_n``, or whose
last signature job was stopped before its end, streams no SIGNATURE record.

Stops and resets
~~~~~~~~~~~~~~~~

ABORT and a fault stop a signature job in any of its stages (folding, the
check and compare, and the store of the last signature) like any other job.
The job completes as aborted, and the memory's last signature is left not
valid. When the stop reaches the group after the group has handed the job's
result to the link, the job has ended at the group, and the last signature
is the whole signature of that job with its valid flag, while the centre may
still count the job as aborted. Which of the two happens is free, but DIAG
never streams chunks of two signatures. A stop never changes an expected
signature, its key or their written flags. The ``SIG`` register of the memory
changes only with a result that the centre takes.

ABORT or a fault during a SIGNATURE command completes it with ``ABORTED``. The
chunk is then either written whole, with its written flag, or not at all,
which of the two is free. ABORT or a fault during the signature fetch of a
DIAG completes the DIAG with ``ABORTED``, and the records already written stay
in the result FIFO.

``rst_n`` alone clears every written flag, every valid flag of a last
signature and every signature-fail flag, and ends every job and command like
any other. A command in the first cycle after the reset runs normally.

Requests on one memory's signature store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The expected signature of a memory is read only by the compare of its job,
and written only by SIGNATURE. The last signature is written only by the
store at the end of its job, and read only by a DIAG fetch. Commands run one
at a time, so at the ports a SIGNATURE or a DIAG never meets a job of its
memory, and the order of these requests is the command order. Inside a group
the following also holds, whatever the timing:

- a SIGNATURE chunk write that arrives while the compare of the same memory
  reads its expected signature waits until the compare has ended, so the
  compare sees the expected signature either whole before the write or whole
  after it,
- a fetch that arrives while the store of the same memory runs, in the same
  cycle as its start or later, answers not valid, because the valid flag
  falls in the first cycle of the store and rises in its last,
- a SIGNATURE write and a fetch in the same or the next cycle touch different
  signatures and do not affect each other.


Redundancy analysis and repair
------------------------------

Spares and the repair image
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A memory has ``SPARE_ROWS`` spare rows and ``SPARE_COLS`` spare columns. A
spare row replaces one row line ``{bank, row}``. A spare column replaces one
data bit in every word of the memory. A fail point is a pair (row line, data
bit): a failing read at ``{bank, row, column}`` with fail map bit ``b`` set
gives the point (``{bank, row}``, ``b``), so reads of one row line at different
columns that fail in one bit give one point. A point is covered by a spare row
on its row line or by a spare column on its bit. Wherever a row line is given
as a number (the repair port, the SPARE record and the fuse records), the row
is in the lower ``ROW_W`` bits and the bank in the ``BANK_W`` bits above it.

The repair unit keeps a repair image with one entry per memory. For every spare
the entry holds its line and six flags:

=================== ==========================================================
Flag                Meaning
=================== ==========================================================
``used``            The spare is allocated to its line
``defective``       The spare was found defective and is never enabled again
``chain_used``      The collar's repair register enables the spare
``chain_defective`` The collar's repair register marks the spare defective
``repair_burned``   A committed fuse segment holds the spare's repair
``retire_burned``   A committed fuse segment retires the spare
=================== ==========================================================

The entry also holds the memory's verdict, whether the memory was tested since
its last confirmed repair, whether ANALYZE has reported it, and the failing
settings, which are the settings of the RUN jobs that found a fail in the
memory since its last confirmed repair. The ``used`` and ``defective`` flags
are the allocation. A RUN starts each memory's analysis from it, so a fault
that a later, weaker RUN misses is still repaired.

The failing settings are kept in these fields, so that REPAIR SOFT can repeat
each of them:

=================== ==========================================================
Field               Contents
=================== ==========================================================
March C             A flag set by a failing job of alg 0, and the union of the
                    background masks of those jobs
Transparent         A flag set by a failing job of alg 2. Such a setting is
                    never re-tested.
Slot 0, slot 1      Each a setting of alg 1 or alg 3: a used flag, the
                    algorithm, ``start`` (zero for alg 1), the pause length,
                    the union of the background masks of the failing jobs
                    with that algorithm, ``start`` and pause length, and for
                    alg 3 a stale flag
Lost                A flag set by a failing job of alg 1 or 3 whose setting
                    found no slot, or by a write to the microcode RAM while
                    a slot of alg 3 is used
=================== ==========================================================

A failing job of alg 1 or 3 adds its background mask to the used slot whose
algorithm, ``start`` and pause length equal its own. If there is none, it takes
the unused slot with the lower index, and if both slots are used, it sets the
lost flag and its setting is not kept. The pause length of a setting is P of
the failing job as given under Pauses, so a RUN whose ``pause`` field is 0
keeps the ``PAUSE`` register's value. The settings of a RUN with alg 1 give
``start`` as zero, and two RUNs of alg 3 with the same ``start`` and different
pause lengths are two settings, whether or not the user algorithm has a pause
element.

A slot of alg 3 refers to the code that the microcode RAM held when its jobs
failed, and the image does not keep that code. A write to the microcode RAM
(``UCODE`` by APB, or CONFIG) therefore makes every used slot of alg 3 stale
and sets the lost flag of its memory, because that setting can no longer be
repeated. Any write counts, also one that leaves the entry unchanged or
writes an entry that the slot's algorithm does not reach. A stale slot stays
used and shows in the VERDICT record, but REPAIR SOFT does not re-test it. A
later failing job whose setting equals a stale slot's adds its background
mask to that slot, which stays stale. A slot taken by a failing job after the
write is not stale. A microcode write is refused while a command runs, so it
always falls between two commands.

Analysis during RUN
~~~~~~~~~~~~~~~~~~~

Every job of a RUN analyses the fails of its memory as they occur. At the
start of the job the analysis reads the collar's repair register, and takes the
memory's allocation from the image. Each spare then starts in one of four
states:

=============== ==============================================================
State           Condition at job start
=============== ==============================================================
Defective       Marked defective in the collar or in the image
Loaded          Enabled in the collar, so its line is replaced in the memory
Kept            Allocated in the image but not yet enabled in the collar
Free            None of the above
=============== ==============================================================

A fail point on the line of a kept spare, or of a spare allocated during the
job, is covered and takes no further part. A fail point on the line of a loaded
spare is an ordinary point, because the spare's own cells fail there. It can be
covered by a crossing spare, or by a free spare on the same line, and in that
case the loaded spare is marked defective in the new allocation. A loaded spare
is marked defective only when no solution covers its fails otherwise.

The job's verdict is one of:

=========== =================== ==============================================
Code        Verdict             Meaning
=========== =================== ==============================================
0           clean               No read of the job failed
1           repairable          The kept spares and the free spares cover
                                every fail point of the job
2           spares exhausted    They do not, but the memory's whole spare set,
                                with every spare free, would
3           unrepairable        No allocation of the whole spare set covers
                                the fail points
=========== =================== ==============================================

A row line with more distinct uncovered fail points than free spare columns
must take a spare row, and a bit with more distinct uncovered failing row lines
than free spare rows must take a spare column. The remaining points, at most
``2 x SPARE_ROWS x SPARE_COLS``, are solved over the free spares when the job
ends. More remaining points than that give unrepairable. With a verdict of
repairable the new allocation is the old one plus the spares chosen for the
job, with every loaded spare that had to be replaced marked defective. With any
other verdict the allocation is unchanged.

When several choices of spares cover the fail points, the analysis takes one
that replaces the fewest loaded spares, and among those one with the fewest new
spares. Which of these it takes is free, and so is which free spare of a kind
takes which new line.

When a RUN's job on a memory passes or fails, the image entry of the memory
takes the new allocation, and its verdict becomes the worse of its old verdict
and the job's, in the order clean, repairable, spares exhausted, unrepairable.
The job clears the memory's analysed flag, so REPAIR SOFT applies a new
allocation only after ANALYZE has reported it. A failing job adds its settings
to the entry as given above, and a RUN with alg 2 adds every background of the
build, which the VERDICT record shows. A job that is aborted, refused or not tested leaves the entry as
it was. The job of a memory that is not tested by a RUN has no verdict.

ANALYZE
~~~~~~~

ANALYZE groups=mask reports the analysis of every memory of the selected
groups, in memory order. For each memory it writes one VERDICT record, followed
by one SPARE record for each spare that is used or defective, and marks the
memory as analysed. Its completion payload counts the memories by verdict.
ANALYZE does not test anything, and a memory that no RUN has tested since its
last confirmed repair is reported clean with the tested flag clear.

REPAIR SOFT
~~~~~~~~~~~

REPAIR SOFT applies the allocation of every analysed memory whose verdict is
repairable and confirms it by a re-test:

1. The repair unit shifts the image into the repair chain. Every collar of an
   analysed memory with verdict repairable takes the memory's allocation, and
   every other collar takes its own repair register back unchanged. The bits
   that the chain returns are compared with the ``chain_used`` and
   ``chain_defective`` flags and lines of the image. A mismatch ends the
   command with ``CHAIN_ERROR``. The shift runs in every round that has a
   memory taking part, also when none of them has a setting to re-test.
2. Every memory that takes part is tested again under the budget of the
   ``BUDGET`` register, once with March C and the backgrounds of its March C
   field when that flag is set, and once for each used slot that is not stale
   with the slot's algorithm, ``start``, pause length and backgrounds.
3. A memory whose re-tests all pass is repaired. Its verdict becomes clean and
   its failing settings and analysed flag are cleared. A memory whose lost flag
   is set is never repaired, because one of its failing settings can't be
   repeated (it found no slot, or the microcode RAM was written after a job of
   alg 3 failed, so a slot of alg 3 would run other code): it counts as not
   run, like a memory with a re-test that was not tested, even when every
   re-test passes. A memory whose re-test fails takes the new verdict and
   allocation of that job (they are not merged with the old verdict) and keeps
   its analysed flag and its failing settings. If the new verdict is
   repairable, steps 1 to 3 are repeated for it, for at most ``REPAIR_ROUNDS``
   (3) rounds in all.

A memory is never reported repaired unless it passed every re-test of the
last round. After the command, one VERDICT record is written for every memory
that took part, with the repaired flag, ahead of the completion record.
Memories with verdict unrepairable or spares exhausted take no part and keep
their verdicts.

Fuse array and segments
~~~~~~~~~~~~~~~~~~~~~~~

The fuse array has 256 words of 16 bits. An unprogrammed bit reads 0, and
programming sets it to 1 for good. To program bit ``b`` of word ``a``, the
controller drives ``fuse_addr = a`` and ``fuse_bit = b``, raises ``fuse_prog``
for exactly ``FUSE_PROG`` cycles with both held stable, then lowers it for at
least one cycle. To read word ``a``, it drives ``fuse_addr = a``, raises
``fuse_sense`` for ``FUSE_SENSE`` cycles with the address held stable, and
samples ``fuse_rdata`` in the last cycle of the pulse. ``fuse_prog`` and
``fuse_sense`` are never high together. Every programmed bit is sensed again
to verify it.

The array holds a list of segments from word 0. A segment of R records starting
at word A takes ``2R + 3`` words:

=============== ==============================================================
Word            Contents
=============== ==============================================================
A               Header: bit 15 set, bits 6:0 the record count R
A+1 to A+2R     Records, two words each, the upper half first
A+2R+1          CRC-16 (polynomial 0x1021, initial value 0xFFFF, bits in from
                the most significant) over the header and record words
A+2R+2          Commit mark in bits 2:0
=============== ==============================================================

======= ========= ============================================================
Bits    Field     Record
======= ========= ============================================================
31:30   kind      1 repair (the spare replaces ``line``), 2 retire (the spare
                  is defective)
29      column    0 spare row, 1 spare column
28      spare     Spare index
27:21   mem       Memory number
13:0    line      Row line ``{bank, row}`` of a spare row, or the data bit of a
                  spare column
======= ========= ============================================================

Bits 20:14 are zero. The list ends at the first header position that reads
all zero. A header position that reads nonzero without bit 15 is a header whose
programming was cut short, and the next header position is the word after it.
A commit mark of ``000`` means the segment is not committed. Any other value
means it is, and its CRC is checked.

FUSE PROGRAM
~~~~~~~~~~~~

FUSE PROGRAM appends one segment after the last segment of the array, committed
or not. It holds, in memory order and spare rows before spare columns, a repair
record for every spare with ``chain_used`` set and ``repair_burned`` clear, and
a retire record for every spare with ``defective`` set and ``retire_burned``
clear. Spares of one kind go in index order, a spare's repair record comes
before its retire record, and both carry the spare's line from the image. When
there is nothing to burn, nothing is programmed and the command completes with
``OK``. When the segment does not fit in the array, nothing is programmed and
the command completes with ``FUSE_ERROR``.

The header is programmed first, its record count bits before bit 15, then the
records, then the CRC. Only programmed bits (ones) are pulsed, each verified by
a sense, and a bit that reads 0 is pulsed again, up to the pulse count in
``FUSE_RETRY`` bits 3:0 in all. The whole segment is then read back and its CRC
checked, and only then are the three commit bits programmed. A bit that never
verifies, or a CRC that does not read back, ends the command with
``FUSE_ERROR`` and leaves the segment uncommitted. ABORT lets the current pulse
end, completes the header word if it was started, and leaves the segment
uncommitted. Once the first commit bit has been pulsed, the command runs to its
end regardless of ABORT. On success the burned flags of the segment's spares
are set in the image. The completion payload gives the records burned and the
first free word.

FUSE LOAD
~~~~~~~~~

FUSE LOAD clears the repair image, walks the segment list and applies the
records of every committed segment in list order. A repair record sets
``used`` and ``repair_burned`` and the line of its spare. A retire record sets
``defective`` and ``retire_burned``. A record whose memory or spare does not
exist in the build, or whose kind is neither 1 nor 2, is ignored.

Every word is sensed twice, and a word whose two reads differ is read in pairs
again, at most ``FUSE_READ_TRIES`` (4) pairs, and then counts as a CRC failure.
A CRC failure, or a header that points past the array, clears the image and
starts the load again, up to the load count in ``FUSE_RETRY`` bits 7:4 in all.
After the last failed load the image stays clear and the load fails. The image
is then shifted into the chain, with every used spare that is not defective
enabled and every defective spare marked, and the verdicts, analysed flags and
failing settings are cleared. The completion payload gives the committed
segments applied, the uncommitted segments skipped, the loads made (saturating
at 3) and the first free word. A failed load completes with ``FUSE_ERROR``.

The same load runs by itself at the end of every reset of the ``clk`` domain
in which ``por_n`` was low. Commands queued
meanwhile wait. ``repair_ready`` rises when the load and its shift are done,
with ``repair_error`` high if the load failed. A FUSE LOAD command lowers
``repair_ready`` while it runs and sets ``repair_error`` from its own result.
The ``FUSE_STATUS`` register shows the outcome of the last load and program.

After ``rst_n`` alone, the repair unit reads the collars' repair registers
back through the chain, without changing them, and rebuilds the allocation
and chain flags of the image from them, keeping the burned flags. It runs no
FUSE LOAD. Verdicts, analysed flags and failing settings are cleared.
``repair_ready`` rises when this is done.

Repair chain
~~~~~~~~~~~~

The chain runs from the repair unit through the collars of memories 0 to
``NUM_MEMS - 1`` and back. Each collar's segment has ``REPAIR_W`` bits and
shifts towards bit 0. From its most significant bit down it holds the spare
rows from the highest index, each as used, defective and row line, then the
spare columns in the same way with the data bit. Each spare of a collar is
enabled at the repair port only while its ``used`` bit is set and its
``defective`` bit is clear.


Result records
--------------

Bits 63:60 give the record kind.

==== ============= ===========================================================
Kind Record        Contents
==== ============= ===========================================================
0x0  EMPTY         All zeros, returned by the JTAG result register when no
                   record is available
0x1  COMPLETION    One per command
0x2  DIAG_ENTRY    A log entry
0x3  DIAG_MAP      48 bits of a log entry's fail map
0x4  VERDICT       Redundancy verdict of one memory (ANALYZE, REPAIR SOFT)
0x5  EVENT         In-field fail event
0x6  SPARE         One spare of a memory (ANALYZE)
==== ============= ===========================================================

Completion record
~~~~~~~~~~~~~~~~~

======= =========== ===========================================================
Bits    Field       Meaning
======= =========== ===========================================================
63:60   kind        0x1
59:56   opcode      The command's opcode as written
55:52   code        Result code
51:0    payload     Depends on the command, zero where not listed
======= =========== ===========================================================

==== ================ ========================================================
Code Name             Meaning
==== ================ ========================================================
0x0  OK               Done, every memory tested passed
0x1  FAIL             Done, at least one memory failed
0x2  INVALID          Rejected by the command checks, no effect
0x3  BUSY             Refused because INFIELD is running
0x4  OVER_BUDGET      At least one memory's weight exceeds the budget
0x5  NOT_TESTED       At least one memory was not tested (refused three times,
                      or its group is unreachable)
0x6  ABORTED          Stopped by ABORT, or removed from the queue by ABORT
0x7  NOT_AVAILABLE    Reserved, never given
0x8  FUSE_ERROR       The fuse program or load failed
0x9  CHAIN_ERROR      The repair chain read back other bits than the image
==== ================ ========================================================

A RUN gives the first code that applies in the order ``ABORTED``,
``OVER_BUDGET``, ``NOT_TESTED``, ``FAIL``, ``OK``.

RUN payload:

======= =============================================
Bits    Field
======= =============================================
51:44   Memories tested
43:36   Memories that failed
35:28   Memories not tested (over budget, refused, unreachable, aborted
        before their job started)
======= =============================================

DIAG payload (code ``OK``, or ``NOT_TESTED`` when the group is unreachable,
``ABORTED`` after ABORT):

======= =============================================
Bits    Field
======= =============================================
51:44   Entries streamed
43      Overflow flag of the memory
42:27   Fail count of the memory
26:23   Outcome of the memory in the result table
22      SIGNATURE records streamed
21      The streamed signature matched its expected
        signature
======= =============================================

The overflow flag and the fail count are the log's own for the memory, so they
cover the fails since the group's log was last cleared. They are taken from
the log's last answer to the DIAG. The log answers at least once, with no
entry found when the memory has no entry left. A DIAG that ends before the
first answer (its group unreachable, or ABORT) reports zero for both.

STATUS payload: the status word in bits 51:20.

ANALYZE payload (code ``OK``, or ``FAIL`` when a memory is unrepairable or
has its spares exhausted):

======= =============================================
Bits    Field
======= =============================================
51:44   Memories clean
43:36   Memories repairable
35:28   Memories with spares exhausted
27:20   Memories unrepairable
======= =============================================

REPAIR SOFT payload. The code is the first that applies in the order
``ABORTED``, ``CHAIN_ERROR``, ``NOT_TESTED``, ``FAIL`` (a memory was not
repaired), ``OK``:

======= =============================================
Bits    Field
======= =============================================
51:44   Memories repaired
43:36   Memories not repaired
35:28   Memories whose re-test was not run
======= =============================================

FUSE PROGRAM payload: records burned in bits 51:44, first free word in bits
43:35. FUSE LOAD payload: committed segments applied in bits 51:44,
uncommitted segments skipped in bits 43:36, loads made in bits 35:34, first
free word in bits 33:25.

CONFIG, ABORT, INFIELD and SIGNATURE have no payload, and neither has a command that
completes with ``INVALID`` or ``BUSY`` or is removed from the queue by ABORT.

DIAG records
~~~~~~~~~~~~

======= =========== ============================================
Bits    Field       DIAG_ENTRY
======= =========== ============================================
63:60   kind        0x2
59:53   mem         Memory number
52:51   bank        Bank
50:39   row         Row
38:35   column      Column
34:30   element     Element of the first fail
29:26   bg          Background of the first fail
25:18   count       Failing reads at this address, saturating
17:12   index       Log index
======= =========== ============================================

======= =========== ============================================
Bits    Field       DIAG_MAP
======= =========== ============================================
63:60   kind        0x3
59:53   mem         Memory number
52:51   chunk       Chunk c holds fail map bits 48c+47 to 48c
47:0    map         Fail map bits, zero above the width
======= =========== ============================================

======= =========== ============================================
Bits    Field       SIGNATURE
======= =========== ============================================
63:60   kind        0x7
59:53   mem         Memory number
52:51   chunk       Chunk c holds signature bits 48c+47 to 48c
47:0    signature   Signature bits, zero above ``MISR_W``
======= =========== ============================================

VERDICT and SPARE records
~~~~~~~~~~~~~~~~~~~~~~~~~

======= =========== ==========================================================
Bits    Field       VERDICT
======= =========== ==========================================================
63:60   kind        0x4
59:53   mem         Memory number
52:51   verdict     0 clean, 1 repairable, 2 spares exhausted, 3 unrepairable
50      tested      A RUN tested the memory since its last confirmed repair
49      analysed    ANALYZE reported the memory since its last RUN job
48      repaired    REPAIR SOFT: the memory passed every re-test
47:44   algs        Algorithms of the failing settings, bit a for alg a
                    (the March C and transparent flags and the algorithm of
                    each used slot)
43:35   bg          Union of the background masks of the failing settings,
                    all ``NUM_BG`` backgrounds when the transparent flag is
                    set, zero above ``NUM_BG``
34      signature   The memory's signature-fail flag is set, and the
                    verdict field reads unrepairable
33      lost        The lost flag of the failing settings
======= =========== ==========================================================

======= ================= ====================================================
Bits    Field             SPARE
======= ================= ====================================================
63:60   kind              0x6
59:53   mem               Memory number
52      column            0 spare row, 1 spare column
51      spare             Spare index
50      used              As the image flags
49      defective
48      chain_used
47      chain_defective
46      repair_burned
45      retire_burned
13:0    line              Row line ``{bank, row}`` or data bit
======= ================= ====================================================

EVENT record
~~~~~~~~~~~~

An EVENT record reports an in-field fail. Its fields are those of DIAG_ENTRY in
bits 63:18 (kind 0x5), where count is the number of fails merged into the
event, saturating at 255. Bits 17:0 are zero.

Status word
~~~~~~~~~~~

The status word is read in the ``STATUS`` register, in the payload of a STATUS
completion and in the JTAG status register.

======= ================ ====================================================
Bits    Field            Meaning
======= ================ ====================================================
31:28   cmd_level        Words in the command queue
27:22   res_level        Records in the result FIFO
21      busy             A command is running
20      infield          INFIELD is running
19      repair_ready     As the port
18      repair_error     As the port
17      fault            As the port
16:13   fault_code       As the port
12      jtag_overflow    Sticky: a JTAG push was refused
11:8    opcode           Opcode of the running command, 0 when idle
7:0     unreachable      Groups marked unreachable by the link
======= ================ ====================================================


Registers
---------

All registers are 32 bits wide at byte addresses. The reset values are those
held while the ``clk`` domain is in reset. Bits that a register does not
list are ignored on a write and read as zero.

======= ============== ===== ============ ====================================
Address Name           Type  Reset        Description
======= ============== ===== ============ ====================================
0x000   ID             RO    0x4E4D4231   Block identifier
0x004   BUILD          RO    build        7:0 groups, 15:8 collars per group,
                                          23:16 ``MAX_WIDTH``, 27:24 spare
                                          rows, 31:28 spare columns
0x008   CMD_LO         RW    0            Lower half of the next command
0x00C   CMD_HI         RW    0            Upper half, a write pushes the word
0x010   RES_LO         RO    0            Lower half of the oldest record
0x014   RES_HI         RO    0            Upper half, a read removes the record
0x018   STATUS         RO    0            Status word
0x01C   IRQ_STATUS     W1C   0            Interrupt status
0x020   IRQ_ENABLE     RW    0            4:0 interrupt enables, as
                                          ``IRQ_STATUS``
0x024   BUDGET         RW    24           7:0 default power budget
0x028   PAUSE          RW    2000000      23:0 default pause length in cycles
0x02C   WATCHDOG       RW    65535        23:0 engine progress limit in cycles
0x030   FUSE_PROG      RW    2665         15:0 program pulse in cycles
0x034   FUSE_SENSE     RW    54           15:0 sense time in cycles
0x038   FUSE_RETRY     RW    0x33         3:0 pulse limit per fuse bit, 7:4
                                          load limit of a fuse load
0x03C   FAULT          W1C   0            0 fault latched, 7:4 fault code
                                          (read-only)
0x040   FUSE_STATUS    RO    0            7:0 segments applied, 15:8
                                          segments skipped, 17:16 loads, 18
                                          load failed, 19 last program failed,
                                          28:20 first free word
0x100   WEIGHT[w]      RW    table        Memory 8w+j in bits 4j+3:4j
0x200   RESULT[m]      RO    0            3:0 outcome, 4 overflow,
                                          31:16 fail count
0x400   UCODE[e]       RW    0            17:0 microcode entry e, 31 written
                                          (read-only)
0x600   SIG[m]         RO    0            8:0 background mask, 13:9 start,
                                          15:14 algorithm of the failing
                                          signature job, 16 signature-fail
                                          flag
======= ============== ===== ============ ====================================

``WEIGHT`` has ``NUM_MEMS / 8`` words, and ``RESULT`` and ``SIG`` have
``NUM_MEMS`` words, 4 bytes apart. ``UCODE`` has 32 words, and its bit 31 is set by any write to
the entry. ``BUILD`` reads the value given for each build under the build
table.

``CMD_LO`` and ``CMD_HI`` read back the last value written. A refused write
to ``CMD_HI`` leaves it as it was. ``RES_LO`` shows the lower half of the
oldest record without removing it, so read ``RES_LO`` first and ``RES_HI``
second.

``IRQ_STATUS`` bits: 0 result available (level, read-only), 1 a completion
record was written (sticky), 2 fault (level, read-only), 3 ``jtag_overflow``
(sticky), 4 result FIFO full (level, read-only). Write 1 to a sticky bit to
clear it. ``irq`` is a register that is high in the cycle after any bit is
set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``.

The reset weight of a memory is ``min(15, 1 + floor(words x width / 2^18))``.
The registers from ``0x024`` up, except ``FUSE_STATUS``, ``RESULT`` and ``SIG``, can
also be written by a CONFIG command. When an APB write and a CONFIG command
write one register in the same cycle, the CONFIG value is kept. Writes to two
different registers in one cycle both take effect.

The repair unit takes ``FUSE_PROG``, ``FUSE_SENSE`` and ``FUSE_RETRY`` when
each of its operations starts (a chain shift, a fuse program or a fuse load,
the one after a reset included), so a write applies from the next operation.
A zero in ``FUSE_PROG``, ``FUSE_SENSE`` or either field of ``FUSE_RETRY``
counts as 1.

Memory outcomes in ``RESULT``: 0 none, 1 pass, 2 fail, 3 not tested, 4 over
budget, 5 aborted. A RUN updates the entries of the memories it selects. An
entry whose outcome is not tested, over budget or aborted reads zero in its
overflow and fail count fields.


JTAG
----

The instruction register has 4 bits and captures ``0101``. After a TAP reset
IDCODE is selected.

====== ========== ======= =====================================================
Code   Name       Length  Data register
====== ========== ======= =====================================================
0x1    IDCODE     32      ``0x14E4D001`` (version 1, part 0x4E4D, manufacturer
                          field 0 to be set by the integrator)
0x8    CMD        64      Command word. Capture-DR loads the push flags (see
                          Pushing by JTAG), and Update-DR pushes the shifted
                          word
0x9    RESULT     64      Capture-DR loads the record taken by the previous
                          capture, or the EMPTY record, and takes the next
                          record from the FIFO
0xA    STATUS     64      Capture-DR loads the status word in bits 31:0
                          and zero in bits 63:32
0xF    BYPASS     1       Bypass, captures 0. Every other code selects
                          BYPASS too
====== ========== ======= =====================================================

Data registers shift least significant bit first. How ``RESULT`` and the APB
result registers share the FIFO is described under Reading results by JTAG.

Rules for the tester
~~~~~~~~~~~~~~~~~~~~

The crossing between ``tck`` and ``clk`` takes every push only when you keep
these rules:

- ``clk`` must run at least eight times as fast as ``tck``, which the
  specified 50 MHz ``tck`` keeps with ``clk`` at 533 MHz.
- Two Update-DR states of ``CMD`` must be at least 8 ``tck`` cycles apart,
  counted from the rising edge that leaves the first to the rising edge that
  leaves the second. A push that comes earlier can be dropped, and it then
  reads as not accepted. A scan that shifts all 64 bits of ``CMD`` takes 68
  cycles from one Update-DR to the next by the shortest path (Select-DR,
  Capture-DR, 64 cycles in Shift-DR, Exit1-DR), so whole-word scans back to
  back always keep this rule. Only a scan of fewer than four bits can break it.
- ``trst_n`` must be low when power comes up and stay low until at least one
  rising edge of ``tck`` has passed, as for any TAP. The TAP reset is
  synchronous, so it takes effect only at that edge.

A TAP that powers up without ``trst_n`` can start in Update-DR with ``CMD``
selected. Its first rising ``tck`` edge then pushes the random contents of the
``CMD`` data register, and a reset by ``tms`` cannot prevent this, because it
passes that edge too. If the ``clk`` domain is still in reset then, or the
crossing's request powered up high, the push is answered as not accepted and
nothing is queued. Otherwise the word is queued and checked like any pushed
word. It nearly always completes with ``INVALID`` and has no other effect, but
a word whose bits happen to form a valid command runs like one. Either way it
writes one completion record into the result FIFO.


Requests that meet
------------------

=============================================== ==============================
Case                                            Outcome
=============================================== ==============================
APB and JTAG push in the same cycle             APB word first, JTAG next
Push into a full queue in the cycle in which    Refused, because the queue
the scheduler takes a word from it              counts as full in that cycle
ABORT pushed while the queue is full            Accepted
STATUS while a command runs                     Its record is written ahead of
                                                the running command's records
                                                that are not yet written
APB write and CONFIG to one register            CONFIG value kept
A sticky ``IRQ_STATUS`` bit set and cleared in  The bit stays set
one cycle
Functional request in the cycle the collar      The collar waits for a cycle
is asked to enter test mode                     without a request
Functional request in the last cycle of a test  Served after ``func_busy``
                                                falls
ABORT between the read and the write of one     No write is issued, the next
operation                                       RUN starts clean
Weight written while a RUN runs                 Applies to later dispatches
=============================================== ==============================


ABORT and faults meeting other work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ABORT is pushed in the access cycle of its write to ``CMD_HI``, or in the
cycle in which a JTAG push reaches the command queue. It acts in the next
cycle, the abort cycle, in which the host and both scheduler copies see it
from their own registers. A fault other than MEMORY acts in the cycle after
``fault`` rises. A later fault, which finds ``fault`` already high, acts in
the cycle after the one in which it would have raised ``fault``. That cycle
counts as the fault's abort cycle. The rules below hold for both, except that
a fault writes no ABORT completion.

=============================================== ==============================
Case                                            Outcome
=============================================== ==============================
Command in the queue at the start of the abort  Completes with ``ABORTED``
cycle                                           without running, after the
                                                running command and ABORT
Command taken from the queue before the abort   Is the running command and
cycle, also in the push cycle                   completes with ``ABORTED``
CONFIG that is the running command              Writes its register and
                                                completes with ``OK`` when its
                                                record is ready by the abort
                                                cycle, else writes nothing and
                                                completes with ``ABORTED``
Command pushed by APB or JTAG in the abort      Stays in the queue and runs
cycle or later                                  normally after ABORT
JTAG push in the push cycle of an APB ABORT     Taken one cycle later, in the
                                                abort cycle, so it runs
Job handed to the link up to and including the  Stopped on the ring, counts in
abort cycle                                     no field, outcome aborted
Job held at the scheduler's down port in the    Withdrawn, never sent, counts
abort cycle and not taken by the link           as not tested, outcome aborted
Stop lines                                      High for one cycle, in the
                                                cycle after the abort cycle
Failing read of a stopped job whose data        May or may not enter the fail
return after the abort cycle                    log
Second ABORT or fault while a group's stop is   The group's quiet interval
still quiet                                     restarts, and everything the
                                                centre holds for the group and
                                                has not sent is dropped
=============================================== ==============================

A stop drops everything the link centre and the scheduler hold for that group
and have not yet sent: a job or DIAG request waiting at the down port, the
command waiting for its slot and the copy kept for a retry. Nothing of the old
epoch is sent after the stop. Every open job of a RUN is complete in the
scheduler's count once the abort cycle has passed, so the next RUN can start
as soon as the aborted RUN has written its completion.

Link protocol errors
~~~~~~~~~~~~~~~~~~~~

A frame counts as a protocol error when its check passes, its epoch is
the current epoch of its group at its last beat, it is not a duplicate by
epoch and sequence number, and no state of the receiver expects it. Examples
are an acknowledgement of a command that is not outstanding, or a fragment of
a kind that the receiver is not collecting. The receiver drops the frame, and
the link centre or the group's node reports LINK_PROTOCOL, which aborts like
the other faults. A frame that fails its check, a frame of an old epoch and a
duplicate are dropped silently, so the frames still on the ring after a stop
never raise a fault. While a group's stop line is high, and at a node that
has given up its retries, no epoch of the group is current, so its frames are
dropped silently too. An error pattern that the CRC-16 of the check beats
misses is what this check can catch. The Link chapter of the design notes
lists, under Protocol errors, which frames each end expects and the cycle in
which a stop changes the epoch.


Error handling
--------------

=============================================== ==============================
Case                                            Response
=============================================== ==============================
Unknown opcode, field out of range, empty       Completion with ``INVALID``
selection, undefined algorithm
A command that would disturb INFIELD            Completion with ``BUSY``
(see INFIELD)
Zero weight or ``WATCHDOG`` below its minimum,  APB ``pslverr``, CONFIG
written by APB or CONFIG                        ``INVALID``, register kept
Push into a full command queue                  APB ``pslverr``, JTAG
                                                ``jtag_overflow``
Read of an empty result FIFO                    APB zero with ``pslverr``,
                                                JTAG EMPTY record
Memory weight above the budget                  Not tested, ``OVER_BUDGET``
Link check error or lost frame                  Sent again ``TIMEOUT``
                                                cycles after the last send
                                                (see the build table), the
                                                group is unreachable when
                                                the eighth retry is not
                                                acknowledged
Memory busy before test mode                    Retried at most twice
Fail log full                                   Overflow flag, fails still
                                                counted
Group unreachable                               Its memories not tested, its
                                                weight held until its collars
                                                are functional or for at most
                                                ``STOP_BOUND`` cycles
RUN with the ``misr`` bit and alg 2             Completion with ``INVALID``
Signature job without a written expected        Signature kept, memory not
signature of its setting                        tested, ``NOT_TESTED``
SIGNATURE to an unreachable group               Nothing written,
                                                ``NOT_TESTED``
Lockstep mismatch, missed comparator or         ``fault`` raised, everything
signature compare check, watchdog time-out,     aborted, see Safety
link protocol error
=============================================== ==============================


Safety
------

Every group runs two copies of its March engine, and the central unit runs two
copies of the scheduler. Both copies of a pair take the same inputs in the same
cycle, and only the first drives anything. A safety unit in every group and
one in the central unit compare each pair every cycle and check that their own
comparators and the collars' comparators still work. When one of them detects
an error, the central unit raises ``fault`` with a code, aborts all work and
returns every collar to functional mode.

Fault codes
~~~~~~~~~~~

==== ======================= =================================================
Code Name                    Detected when
==== ======================= =================================================
0x0  NONE                    No fault is latched
0x1  LOCKSTEP_ENG            The two engine copies of a group differ in an
                             output or in their state, job step, epoch or
                             count of reads in flight
0x2  LOCKSTEP_SCHD           The two scheduler copies differ in an output
0x3  CHECK_MISSED            A forced mismatch was not seen, by a lockstep
                             comparator or by a collar's comparator
0x4  WATCHDOG                A group's engine made no progress for
                             ``WATCHDOG`` cycles during a job
0x5  MEMORY                  An in-field read failed. The group reports it
                             on its fault line for one cycle per failing
                             read. Nothing is aborted
0x6  LINK_PROTOCOL           The link centre or a group's link node received
                             a frame that no state expects (see Link
                             protocol errors)
==== ======================= =================================================

Forced mismatches
~~~~~~~~~~~~~~~~~

When a group's engine takes a job or opens an in-field window, the group safety
unit flips one bit of the second copy's side of its lockstep comparator for one
cycle. The bit moves on by one comparator lane at every job, so the whole
comparator is exercised over successive jobs. The comparator must report that
cycle as a mismatch, and the safety unit does not treat it as a fault. The
central safety unit does the same in the scheduler comparator whenever the
scheduler takes a command from the queue. A forced mismatch that the comparator
does not report raises CHECK_MISSED.

The collar's comparator is checked by the engine at the start of every job,
after the enter handshake (see RUN). A collar that does not return an all-ones
fail map over the memory width for the check also raises CHECK_MISSED. The
check does not access the memory and never reaches the fail log or the
redundancy analysis.

Watchdog
~~~~~~~~

Progress of an engine is a memory operation sent to a collar or one step of a
pause. While an engine has a job at its collar (from taking the job until its
exit answer, its refusal or a stop before the enter), the group safety unit
counts the cycles without progress. The wait for the redundancy analysis and
for the link to take the result is not counted. When
the count reaches the value of the ``WATCHDOG`` register, the group raises
WATCHDOG and the engine gives up what it waits for:

- waiting for the exit answer, it ends the job,
- in any other step, it sends the exit to its collar and waits for the exit
  answer.

Every job that gives up ends as aborted. The count starts again from zero, so
an engine whose collar never answers ends its job within 2 x ``WATCHDOG`` + 5
cycles of taking it: two give-ups, and the steps that set up the job and send
the enter and the exit. The same holds for every wait of the engine for a
collar answer (enter, status read, comparator check, reads in flight, exit), so
a collar that stops answering never holds its group for good. A new value
applies from the next cycle count.

``WATCHDOG`` refuses values below 64 (see APB and Command word fields), because
an enter answer can take ``ENTER_WAIT`` cycles plus the bus delays in normal
operation. A shorter limit could give up while the enter request is still
undecided, and a collar that granted afterwards would keep ``func_busy`` high.

Latching and clear
~~~~~~~~~~~~~~~~~~

A group sends its faults to the central unit on fault lines of its own, one
register per group on the way, never in link frames. The central unit latches
the first fault it receives: ``fault`` rises, ``fault_code`` takes the fault's
code, and both hold until software clears them. When several faults arrive in
one cycle, the lowest code other than MEMORY is latched, and MEMORY only when
it arrives alone. A fault detected while one is latched does not change the
code, but it aborts again as below. The one exception is MEMORY: a fault of
another code replaces a latched MEMORY code.

Software clears the fault by writing 1 to bit 0 of ``FAULT`` (the register is
W1C), or by a CONFIG command that writes 1 to that bit. ``fault`` and
``fault_code`` fall in the cycle after the write. A fault that arrives in the
cycle of the clear is latched after it, so it is never lost.

``fault`` and ``fault_code`` are registers. The status word (bits 17 and
16:13), bits 0 and 7:4 of ``FAULT`` and bit 2 of ``IRQ_STATUS`` show the same
values. ``fault`` rises within 16 cycles of the cycle in which two copies first
differ, a comparator misses a forced mismatch, or the watchdog count reaches
its limit.

What a fault aborts
~~~~~~~~~~~~~~~~~~~

Every fault other than MEMORY, the first and every later one, acts on the
command engine as ABORT does, except that no ABORT completion is written:

- every group is stopped, its job ends as aborted, and every collar in test
  mode writes back any saved word and returns to functional mode, so
  ``func_busy`` of every memory is low within ``STOP_BOUND`` (1024) cycles,
- the running command completes with ``ABORTED``,
- every command that was in the queue when the fault arrived completes with
  ``ABORTED`` in queue order without running.

Commands pushed after the fault run normally, also before the fault is
cleared, so you can read results, run STATUS and clear the fault by CONFIG.
A RUN after the clear runs normally. If the error persists, the next
detection raises the fault again. A difference between two copies is detected
again in every cycle while it lasts, so meanwhile no command is taken from the
queue. The queued commands wait there and complete with ``ABORTED`` once the
difference ends, and a push into the full queue is refused as usual. STATUS
and ABORT still complete, and the ``FAULT`` register still reads and clears
through APB.


Host implementation notes
-------------------------

The JTAG crossing
~~~~~~~~~~~~~~~~~

Pushes, result reads and the status register each cross between ``tck`` and
``clk`` with a level request and a four-phase handshake on two-flop
synchronizers. A push keeps its channel busy for at most 6 ``tck`` cycles when
``clk`` runs at least eight times as fast. The request passes two flops into
``clk`` and is answered within 5 ``clk`` cycles, inside one ``tck`` cycle, so
its answer passes two flops back into ``tck`` by the second edge and the
request falls at the third. The release takes three more edges the same way.
The rules for the tester under JTAG keep a margin of two cycles over this.
After ``rst_n`` the ``clk`` side acts on a request only once it has seen it
low. A request that is already high when the reset ends, for example from a
TAP that powered up with random state and a stopped ``tck``, is answered as not
accepted. It pushes nothing, takes no record and does not set
``jtag_overflow``. Each request carries a one-bit id that toggles from one
request to the next, and the answer comes back on a line of that id. An answer
given just before ``rst_n`` and the refusal of the same request just after it
are therefore never taken for the answer to a newer request.

Pushing by JTAG
~~~~~~~~~~~~~~~

Capture-DR of ``CMD`` loads three bits:

===== ==================================================================
Bit   Meaning
===== ==================================================================
0     The last push was accepted
1     ``jtag_overflow``
2     The last push is still crossing, and bit 0 reads 0
===== ==================================================================

Bits 0 and 2 are settled when the TAP stays in Run-Test/Idle for at least two
TCK cycles between Update-DR and the next Capture-DR. After a TAP reset both
read 0 until the next push. Bit 1 and the JTAG status
register show the ``clk`` side as it was at most 12 TCK cycles before
Capture-DR, and bit 1 always includes a refusal that bit 0 reports. Every scan
of ``CMD`` ends in Update-DR and pushes the word shifted in, so to read the
flags of your last push, shift in a STATUS command. It is never refused and
adds one STATUS completion.

A push made while the previous one is still crossing is dropped and reads as
not accepted. When you keep the rules for the tester, this happens only while
``rst_n`` is low, where the first push waits, reads as pending, and reads as
not accepted at a Capture-DR of ``CMD`` on the fifth or a later rising ``tck``
edge after ``rst_n`` rises.

Reading results by JTAG
~~~~~~~~~~~~~~~~~~~~~~~

A record leaves the result FIFO for JTAG only at a Capture-DR of ``RESULT``.
That capture asks the host for the oldest record, which the host takes out of
the FIFO and keeps in a slot for JTAG. The data register cannot wait for the
crossing, so the record is shifted out by the next Capture-DR of ``RESULT``,
which in turn takes the record after it. A capture whose request found the FIFO
empty leaves nothing in the slot, and the next capture loads EMPTY.

To read every waiting record, scan ``RESULT`` until it returns EMPTY, but
ignore an EMPTY from the first scan. From the second scan on, EMPTY means that
the FIFO was empty at the previous capture. A record that arrives later stays
in the FIFO until a capture takes it or APB reads it. The last scan of the loop
takes a record only if one arrived after the previous capture, and that record
is returned by the first scan of your next loop.

Between two captures of ``RESULT`` the TAP holds nothing in the FIFO, so APB
reads every record that JTAG has not taken, also while ``RESULT`` is selected
or ``tck`` is stopped. Each record reaches exactly one reader, and each reader
sees its records in FIFO order. ``res_level`` counts the records in the FIFO
and not the one in the slot, so the FIFO has 32 places besides the slot.

===================================== =========================================
Case                                  Outcome
===================================== =========================================
Capture less than eight TCK cycles    Can load EMPTY and take nothing. The
after the previous capture of         record that the earlier capture asked
``RESULT``                            for is then returned by the next capture
APB between a ``RES_LO`` and a        The request waits until the next APB
``RES_HI`` read                       transfer completes, then takes the head
Capture while ``clk`` is in reset     The slot is returned as usual. The
                                      request takes nothing, and the next
                                      capture loads EMPTY
TAP reset by ``tms``, or a change of  The slot keeps its record for the next
instruction                           capture of ``RESULT``
``trst_n``                            The record in the slot, or one still
                                      crossing, is lost
===================================== =========================================

A record in the slot is no longer in the FIFO, so ``rst_n`` does not clear it,
and the next capture returns it. A request that meets ``rst_n`` either
takes its record before the reset or takes nothing.

Scheduler implementation notes
------------------------------

These are the scheduler's choices where the rules above leave room.

RUN
~~~

- A memory is over budget when its weight, as it stands when the memory would
  be picked, exceeds the RUN's budget. A dispatch decided in the cycle of a
  weight write uses the old weight.
- A refused memory is taken only after every memory of its group that was
  never refused, and refused memories are taken in the order of their
  refusals. The first of them is offered only when it fits the free budget.
- A group is free when it has no job, no held weight and no microcode copy
  still to send. When the chosen group's link is not ready, the scheduler waits
  for it.
- A job that its group reports as aborted gives the outcome aborted and makes
  the RUN complete with ``ABORTED``. A failed comparator check, or a job that
  the group rejects, gives not tested.
- Memories tested counts the jobs that passed or failed. A job stopped by
  ABORT counts in no field of the payload, and its outcome is aborted.
  Memories still waiting at ABORT, including a job that had not yet left for
  its group, count as not tested, with the outcome aborted.
- A job that had left for its group when ABORT is taken counts in no field,
  also when its collar never entered test mode, because the stop reaches the
  group after the job. At most one such job is open per group. A job whose
  result the scheduler took before the abort cycle counts as tested. A job
  whose collar returned to functional mode less than 2 x ``TIMEOUT`` cycles
  before ABORT was pushed may have its result still on the ring, so it counts
  as tested or in no field.

INFIELD
~~~~~~~

- The decode time t is the value of the time base in the second cycle after
  the word is taken from the queue.
- The scheduler sends the frames in group order, one group at a time, and
  waits for each group's link to be ready. INFIELD completes once the link has
  received the acknowledgement of every frame.
- An EVENT record is taken from the pending events only in a cycle in which
  the result FIFO has room, and a STATUS record or a record of the running
  command goes first. Frames that arrive while the FIFO is full merge into the
  pending events.

Unreachable groups and stops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The scheduler acts when ``unreachable`` of a group rises. During a RUN it
  drops the group for the rest of the RUN, reports its open job and its
  waiting memories as not tested, and holds the weight of the open job. A
  job is open until its result reaches the scheduler, so a job whose result
  arrived before the group became unreachable counts as tested. During
  a DIAG of the group, DIAG completes with ``NOT_TESTED`` and the entries
  streamed so far.
- At the start of every RUN, DIAG, ANALYZE, REPAIR SOFT and INFIELD, the
  scheduler stops every group that is still unreachable, so that the link
  tries it again.
- A held weight is released when the group's ``idle`` is high 16 or more
  cycles after the stop, and at the latest ``STOP_BOUND`` cycles after it.

ABORT, STATUS and records
~~~~~~~~~~~~~~~~~~~~~~~~~

- Every record reaches the result FIFO through one output register. A record
  is written when it enters that register, and it moves on into the FIFO as
  soon as the FIFO has room, so at most one written record waits for room.
- A STATUS record goes ahead of every record not yet written, the completions
  of an earlier ABORT and of its killed words included. Only a record that is
  already waiting for room in the FIFO goes first. The status word is taken
  in the cycle the record is written, so ``res_level`` does not count it, and
  a STATUS record that waits for room keeps that word.
- ABORT in a DIAG drops the records not yet written. The entry count of the
  completion counts the DIAG_ENTRY records written, and the last of them may
  lack some of its DIAG_MAP records.
- A command whose completion record is ready to be written by the abort
  cycle is complete and keeps its own code. A ready record is written in the
  next cycle, unless a written record waits for room or STATUS records are
  counted, and it then waits behind them with its code kept. So when nothing
  waits, a command keeps its own code exactly when its record is written by
  the cycle after the abort cycle. A RUN whose last job result was taken
  before the abort cycle, but whose record is ready later, is still the
  running command, so it completes with ``ABORTED`` and counts that job as
  tested.
- The STATUS requests whose records are not yet written are counted up to
  255, and a STATUS request that comes while 255 are counted gives no record.
  The ABORT completions not yet written are counted the same way, and an
  ABORT that comes while 255 are counted aborts as any other but gives no
  completion record. A record that already waits for room in the FIFO is not
  counted, so a burst of STATUS requests with nothing else running and the
  FIFO full and never read leaves 32 records in the FIFO, one waiting and 255
  counted.
- ``busy`` and ``opcode`` show a command from its pop until its completion
  record is written, and ABORT while its own completion is counted, that is,
  not yet written.

Repair commands
~~~~~~~~~~~~~~~

- No command is taken from the queue while the repair unit is not ready (after
  ``por_n`` or ``rst_n``). STATUS and ABORT are served meanwhile.
- A RUN reads the memory's image entry when the memory's job is picked and
  sends its allocation with the job. The image entry is updated when the job
  result arrives, before the RUN completes.
- The SPARE records of a memory follow its VERDICT record, spare rows first,
  each in spare index order. The records show the entry as it was before
  ANALYZE set its ``analysed`` flag. ABORT drops the records not yet written,
  and the completion counts the memories whose VERDICT record was written.
- REPAIR SOFT takes part in a round with every analysed memory whose verdict is
  repairable (in later rounds, every memory whose re-test in the round before
  gave repairable). Each of them is re-tested, whether or not the shift changed
  its repair. A memory whose failing settings hold neither the March C flag nor
  a used slot that is not stale takes part in the shift without a re-test and
  counts as not run. The re-tests of a round run as three passes, in the order
  March C, slot 0, slot 1, each over the memories of the round that hold that
  setting, so the jobs of one slot pass can run different algorithms. A pass is
  dispatched like a RUN under the ``BUDGET`` register, updates the ``RESULT``
  entries of its memories and clears the fail logs like a RUN. The algorithm,
  backgrounds, ``start`` and pause length of each job are those of its memory's
  setting for the pass. A memory whose re-test fails takes no further re-test
  in that round.
- The three REPAIR SOFT counts do not overlap. A memory counts as not run when
  one of its re-tests was not tested (over budget, refused three times, its
  group unreachable), when its lost flag is set and no re-test failed, or when
  it has no setting to re-test, and as not repaired when a re-test failed, also
  when the
  last round ends with it repairable. After a shift with ``CHAIN_ERROR`` no
  re-test of that round runs, and its memories count as not run.
- ABORT in REPAIR SOFT waits for the step under way (a shift, or the sweep of a
  re-test pass) and completes with ``ABORTED`` and a zero payload. Before the
  VERDICT records no memory is marked repaired, and the results of the re-tests
  already run stay in the image as they are. Once the records have begun, a
  memory takes its final state together with its VERDICT record, so the
  memories whose record was not written are left as they were.
- The FUSE PROGRAM and FUSE LOAD payloads in bits 51:20 are given by the repair
  unit. ABORT is passed to the repair unit in FUSE PROGRAM only. In FUSE LOAD
  the scheduler waits for the load to end. Either command then completes with
  ``ABORTED`` and the payload that the repair unit gives.

Microcode copies
~~~~~~~~~~~~~~~~

Every microcode write is copied to every group, lowest entry first, with the
value that the entry holds when the copy leaves. A group gets no job until it
holds every copy. A microcode write holds back the next command for two
cycles, so that the checks of a user algorithm always see the entries as
written.
A SIGNATURE chunk is sent to a group only once the group holds every copy,
so a key that follows a microcode write always reaches the group after that
write's copy.

Signature mode
~~~~~~~~~~~~~~

- A memory without compare data in a RUN with alg 2 counts as not tested and
  never as over budget, whatever its weight.
- Bits 15:0 of ``SIG`` keep the setting of the last failing signature job
  after the flag is cleared.
- REPAIR SOFT writes a VERDICT record for every analysed memory whose
  signature-fail flag is set, whatever the verdict of its image entry, and
  counts it as not repaired.
- Bit 22 of the DIAG payload is set once the first SIGNATURE record is
  written, also when DIAG then completes with ``NOT_TESTED`` or ``ABORTED``.
  Bit 21 is the matched flag of the answer to chunk 0 and is set only with
  bit 22.
- SIGNATURE does not stop an unreachable group, so it does not make the link
  try the group again.
