Neapolis-MBIST interface specification
======================================

Neapolis-MBIST tests, diagnoses and repairs the embedded SRAMs of a SoC. You
drive it with 64-bit command words written through APB or JTAG, and it answers
each command with 64-bit result records in a result FIFO. Every memory is
reached through a collar that sits between the SoC's functional port and the
memory's test port. This page describes everything you see at the ports of
``nmb_top``: the port timing, the registers, the command words, the result
records and what each reset does. It is the reference for integration and for
verification.

Two builds share one RTL source. The build is chosen by its file list
(``rtl/small.f`` or ``rtl/large.f``).

============================== ================= =================
Build parameter                Large build       Small build
============================== ================= =================
Groups x collars per group     8 x 16 = 128      2 x 8 = 16
Largest memory                 16K x 144         4K x 72
``ADDR_W``                     14                12
``MAX_WIDTH``                  144               72
Spare rows, spare columns      2, 2              1, 1
Word backgrounds (``NUM_BG``)  9                 8
============================== ================= =================

Memory ``m`` is collar ``m % COLLARS_PER_GROUP`` of group
``m / COLLARS_PER_GROUP``. The geometry of every memory (rows, column mux,
banks, width, read latency) is a constant of the build, listed in the build
configuration package ``nmb_cfg``.


Ports
-----

All ports except the JTAG ports are synchronous to ``clk``. Per-memory ports
are packed arrays indexed by the memory number.

Clock, resets and SoC signals
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================ ===== ====================================================
Port             Dir   Description
================ ===== ====================================================
``clk``          in    533 MHz clock of the controllers, collars and memories
``rst_n``        in    Synchronous active-low reset of the ``clk`` domain
``por_n``        in    Synchronous active-low power-on reset, ``clk`` domain
``irq``          out   Interrupt, level, active high
``fault``        out   Latched safety fault to the SoC fault collector
``fault_code``   out   Code of the latched fault (4 bits)
``repair_ready`` out   The memories carry their repair
``repair_error`` out   Qualifies ``repair_ready``: the fuse load failed
================ ===== ====================================================

APB
~~~

An APB4 slave with a 12-bit byte address (``paddr``), 32-bit data and the
usual signals ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
``pprot``, ``prdata``, ``pready`` and ``pslverr``. ``pprot`` is ignored.

JTAG
~~~~

============ ===== ===================================================
Port         Dir   Description
============ ===== ===================================================
``tck``      in    Test clock, up to 50 MHz, asynchronous to ``clk``
``trst_n``   in    Synchronous active-low TAP reset (needs ``tck`` edges)
``tms``      in    Test mode select
``tdi``      in    Test data in
``tdo``      out   Test data out, changes on the falling edge of ``tck``
``tdo_en``   out   High while ``tdo`` carries data (Shift-IR, Shift-DR)
============ ===== ===================================================

eFuse array
~~~~~~~~~~~

============== ===== ================================================
Port           Dir   Description
============== ===== ================================================
``fuse_addr``  out   Word address (8 bits, 256 words of 16 bits)
``fuse_bit``   out   Bit to program within the word (4 bits)
``fuse_prog``  out   Program pulse for the addressed bit
``fuse_sense`` out   Sense enable for the addressed word
``fuse_rdata`` in    Sensed word, valid at the end of the sense time
============== ===== ================================================

The fuse controller is not yet built. The fuse outputs are held low.

Per memory
~~~~~~~~~~

====================== ===== =================================================
Port                   Dir   Description
====================== ===== =================================================
``func_req[m]``        in    Functional access request
``func_we[m]``         in    Functional write enable
``func_addr[m]``       in    Functional address (``ADDR_W`` bits)
``func_wdata[m]``      in    Functional write data (``MAX_WIDTH`` bits)
``func_rdata[m]``      out   Functional read data, equal to ``mem_rdata[m]``
``func_busy[m]``       out   The memory is in test mode
``mem_ce[m]``          out   Memory chip enable
``mem_we[m]``          out   Memory write enable
``mem_addr[m]``        out   Memory address
``mem_wdata[m]``       out   Memory write data
``mem_rdata[m]``       in    Memory read data
``rep_row_en[m][s]``   out   Spare row ``s`` enabled
``rep_row_addr[m][s]`` out   Row replaced by spare row ``s``
``rep_col_en[m][s]``   out   Spare column ``s`` enabled
``rep_col_bit[m][s]``  out   Data bit replaced by spare column ``s``
====================== ===== =================================================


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
rising edge of ``clk``. A write updates the array at that edge, so a read at the
next edge returns the new word. Read data of a read sampled at edge E is sampled
by the collar at edge E + L, where L is the memory's read latency (1, 2 or 3).
Data bits at and above the memory's width are not used. They are driven zero on
writes and masked in every comparison.

Outside test mode the collar passes ``func_req``, ``func_we``, ``func_addr``
and ``func_wdata`` to the memory port through a multiplexer with no register,
and ``func_rdata`` is the memory's read data. ``func_busy`` is a registered
output. A functional access takes place in a cycle where ``func_req`` is high
and ``func_busy`` is low. While ``func_busy`` is high the functional master
must hold its request, which is served in the first cycle after ``func_busy``
falls.

A collar enters test mode only in a cycle where ``func_req`` is low, and
``func_busy`` is high from the next cycle. If the functional side keeps
``func_req`` high for ``ENTER_WAIT`` (16) cycles after the collar is asked to
enter, the collar refuses and the memory stays functional. When the test of a
memory ends, the collar restores any word that a transparent test left
inverted, then lowers ``func_busy``.

Repair port
~~~~~~~~~~~

A spare row replaces every word of one row, given as ``{bank, row}`` with the
bank in the upper ``BANK_W`` bits and the row in the lower ``ROW_W`` bits of
``rep_row_addr``. A spare column replaces one data bit, given by
``rep_col_bit``, in every word. The repair port is driven by the collars'
repair update registers. It changes only when a repair is applied, never while
the repair chain shifts. A spare that is marked defective is never enabled.

APB
~~~

Accesses to the host registers (``0x000`` to ``0x020``) and configuration
writes complete with no wait state. Configuration reads (``0x024`` and up) take
one wait state. ``pslverr`` is asserted, and a write has no effect, in these
cases:

- a write to ``CMD_HI`` that would push into a full command queue (ABORT and
  STATUS are never refused),
- a read of ``RES_LO`` or ``RES_HI`` while the result FIFO is empty, which
  returns zero,
- an access to an unmapped address, or a write to a read-only register, where
  a read returns zero,
- a write whose ``pstrb`` is not ``4'b1111``,
- a write to a ``WEIGHT`` register with a zero weight in any field,
- a write to ``UCODE`` while a command is running.

While ``rst_n`` is low, ``pready`` is low and no transfer completes.


Resets
------

``rst_n`` resets every register of the ``clk`` domain except the repair
update registers of the collars and the collars' save state. The command
queue, the result FIFO and every job are lost, and every collar returns to
functional mode. A collar that holds a word inverted by a transparent test
keeps ``func_busy`` high until it has written the saved word back, which it
does while ``rst_n`` is low, and then lowers ``func_busy``. ``rst_n`` must stay low for at least two ``clk``
cycles with ``clk`` running. The TAP is not affected. A JTAG command written
while ``rst_n`` is low is dropped and reported as not accepted, and a capture of
the result register returns the empty marker.

``por_n`` is the power-on reset. It must be low whenever power comes up. It
resets everything that ``rst_n`` resets, and also clears the repair update
registers and the collars' save state. The ``clk`` domain is in reset while
either of the two is low.

``trst_n``, or five ``tck`` cycles with ``tms`` high, resets the TAP to
Test-Logic-Reset with IDCODE selected. The ``clk`` domain is not affected. A
JTAG command whose push is still crossing to ``clk`` when the TAP is reset is
either pushed once or lost, never pushed twice. A lost command never produces a
completion record, so the tester sees it missing. No command is ever pushed that
was not written through Update-DR, also when ``tck`` stops with the TAP in an
arbitrary state.

After ``rst_n`` with ``por_n`` high, the repair already in the collars is
kept. After ``por_n``, the repair is loaded from the fuses (``FUSE LOAD``)
before any queued command runs. Neither is built yet. ``repair_ready`` is
asserted in the first cycle after reset, and ``repair_error`` is low.


Commands
--------

Issuing commands
~~~~~~~~~~~~~~~~

Write the lower half of a command word to ``CMD_LO`` and the upper half to
``CMD_HI``. The write to ``CMD_HI`` pushes ``{CMD_HI, CMD_LO}`` into the command
queue of 8 words. Through JTAG, shift the 64-bit word into the ``CMD`` data
register, and Update-DR pushes it. When APB and JTAG push in the same cycle, the
APB word is queued first. A push into a full queue is refused: APB answers
``pslverr``, and JTAG sets the sticky ``jtag_overflow`` status bit. The bit is
cleared by writing 1 to bit 3 of ``IRQ_STATUS`` or by a TAP reset.

Commands run one at a time in queue order. ABORT and STATUS with every other
bit clear bypass the queue and are accepted even when it is full. With any other
bit set they are queued like any other command and complete with ``INVALID``.
The bypass works as follows:

- STATUS writes its completion record, which carries the status word, into the
  result FIFO without waiting for the running command.
- ABORT stops the running command within a few cycles. Every group is stopped,
  every collar returns to functional mode and every open job completes as
  aborted. The running command completes with ``ABORTED``, then ABORT completes
  with ``OK``, then every command that was in the queue when ABORT was pushed
  completes with ``ABORTED`` in queue order without running. Commands pushed
  after ABORT run normally.

Every command produces exactly one completion record. DIAG puts its data records
ahead of its completion record. When the result FIFO is full, the command
engine waits, and no record is dropped.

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
====== ================= ====================================================

Opcodes 0x0 and 0xB to 0xF complete with ``INVALID``.

========= ======= ============================================================
Bits      Field   Meaning
========= ======= ============================================================
59        by_mem  RUN: 1 selects one memory by ``mem``, 0 selects groups
58:57     alg     Algorithm: 0 March C, 1 9N March, 2 transparent March C,
                  3 user microcode
56:52     start   First microcode entry of a user algorithm (alg 3), else zero
51        bg_all  RUN: run every background of the build
50:42     bg      RUN: background mask, bit k selects background k
51:42     window  INFIELD: operations per window
41:34     groups  Group mask, bit g selects group g. 0xFF selects every group
                  of the build
40:34     mem     Memory number (RUN with by_mem, DIAG)
33:26     budget  RUN: power budget, 0 takes the ``BUDGET`` register
25:2      pause   RUN: pause length in cycles, 0 takes the ``PAUSE`` register
25:2      period  INFIELD: window period in cycles
59:48     reg     CONFIG: byte address of a configuration register
31:0      data    CONFIG: value written
========= ======= ============================================================

A command completes with ``INVALID`` and has no other effect when:

- the opcode is not listed, or a bit outside the command's fields is set,
- RUN or ANALYZE selects no group, or sets a group bit at or above the group
  count while the mask is not 0xFF,
- ``mem`` is at or above the memory count,
- RUN has ``bg_all`` clear and a zero background mask, or sets a bit of the
  background mask at or above ``NUM_BG`` (also when ``bg_all`` is set, which
  otherwise makes the mask a don't-care),
- RUN with alg 3 starts at an entry that was never written, or no entry from
  ``start`` to entry 31 has the last flag, or an entry between ``start`` and
  the first last flag was never written,
- ``start`` is nonzero with an algorithm other than 3,
- CONFIG names an address that is not a writable configuration register, or
  writes a zero weight.

A command whose unit is not yet built (ANALYZE, REPAIR SOFT, FUSE PROGRAM, FUSE
LOAD, INFIELD, and RUN with alg 2) is checked as above and then completes with
``NOT_AVAILABLE``.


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
check fails is stopped, and its memory is reported as not tested.
The log of a group is cleared when the first job of a RUN starts in that group.

Algorithms
~~~~~~~~~~

An algorithm is a list of March elements. Each element has an address order (up
or down; "either" runs as up), an address mode, a data pattern, one to four
operations each with read or write and a polarity, or it is a pause. The whole
algorithm runs once for each selected background, in ascending background
order.

===== =============================== =============================================
alg   Name                            Elements
===== =============================== =============================================
0     March C                         up(w0); up(r0,w1); up(r1,w0); down(r0,w1);
                                      down(r1,w0); up(r0)
1     9N March with retention         up(w0); up(r0,w1); up(r1,w0); down(r0,w1);
                                      down(r1,w0); pause; up(r0,w1); pause; up(r1)
2     Transparent March C             up(r0,w1); up(r1,w0); down(r0,w1);
                                      down(r1,w0); up(r0)
3     User                            from the microcode RAM, from ``start``
===== =============================== =============================================

The ROM algorithms use the solid pattern and row-fast addressing without
complement. Algorithm 1 is the 9N March test of the reference chapter
*Finite State Machine Based Built In Self Test and Diagnosis* (section Memory
BIST, its 9N March test table) with the retention part as wait, read 0 and
write 1, wait, read 1. A pause waits the RUN's pause length in cycles.

Elements are numbered from 0 at the algorithm's first element, pause elements
included. A user algorithm runs from entry ``start`` to the first entry with
the last flag, and entry 31 always ends it. A pause lasts at least two cycles.
The microcode entries are cleared by ``rst_n``.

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
entry gives one DIAG_ENTRY record followed by ``MAP_CHUNKS`` DIAG_MAP records
(3 in the large build, 2 in the small build), then the completion record
follows.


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
0x4  VERDICT       Redundancy verdict of one memory (ANALYZE, not yet built)
0x5  EVENT         In-field fail event (not yet built)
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
0x2  INVALID          Rejected by the checks above, no effect
0x3  BUSY             Refused because INFIELD is running
0x4  OVER_BUDGET      At least one memory's weight exceeds the budget
0x5  NOT_TESTED       At least one memory was not tested (refused three times,
                      or its group is unreachable)
0x6  ABORTED          Stopped by ABORT, or removed from the queue by ABORT
0x7  NOT_AVAILABLE    The command's unit is not built
0x8  FUSE_ERROR       The fuse program or load failed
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
``ABORTED`` after ABORT). The overflow flag and the fail count are the log's, so
they describe the memory's last test since its group's log was cleared:

======= =============================================
Bits    Field
======= =============================================
51:44   Entries streamed
43      Overflow flag of the memory
42:27   Fail count of the memory
26:23   Outcome of the memory in the result table
======= =============================================

STATUS payload: the status word in bits 51:20.

CONFIG, ABORT and the commands not yet built have no payload.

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

All registers are 32 bits wide at byte addresses. Reset values apply at the
end of ``rst_n``.

======= ============== ===== ============ ====================================
Address Name           Type  Reset        Description
======= ============== ===== ============ ====================================
0x000   ID             RO    0x4E4D4231   Block identifier
0x004   BUILD          RO    build        7:0 groups, 15:8 collars per group,
                                          23:16 ``MAX_WIDTH``, 27:24 spare
                                          rows, 31:28 spare columns
0x008   CMD_LO         RW    0            Lower half of the next command
0x00C   CMD_HI         RW    0            Upper half, a write pushes
0x010   RES_LO         RO    0            Lower half of the oldest record
0x014   RES_HI         RO    0            Upper half, a read removes the record
0x018   STATUS         RO    0            Status word
0x01C   IRQ_STATUS     W1C   0            Interrupt status
0x020   IRQ_ENABLE     RW    0            Interrupt enables, as IRQ_STATUS
0x024   BUDGET         RW    24           7:0 default power budget
0x028   PAUSE          RW    2000000      23:0 default pause length in cycles
0x02C   WATCHDOG       RW    65535        23:0 engine progress limit in cycles
0x030   FUSE_PROG      RW    2665         15:0 program pulse in cycles
0x034   FUSE_SENSE     RW    54           15:0 sense time in cycles
0x038   FUSE_RETRY     RW    3            3:0 program retries per bit
0x03C   FAULT          W1C   0            0 fault latched, 7:4 fault code
0x100   WEIGHT[w]      RW    table        Memory 8w+j in bits 4j+3:4j
0x200   RESULT[m]      RO    0            3:0 outcome, 4 overflow,
                                          31:16 fail count
0x400   UCODE[e]       RW    0            17:0 microcode entry e, 31 written
======= ============== ===== ============ ====================================

``WEIGHT`` has ``NUM_MEMS / 8`` words and ``RESULT`` has ``NUM_MEMS`` words,
4 bytes apart. ``UCODE`` has 32 words. Bit 31 of ``UCODE`` is read-only and
set by any write to the entry.

``IRQ_STATUS`` bits: 0 result available (level, read-only), 1 a completion
record was written (sticky), 2 fault (level, read-only), 3 ``jtag_overflow``
(sticky), 4 result FIFO full (level, read-only). Write 1 to a sticky bit to
clear it. ``irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``.

The reset weight of a memory is ``min(15, 1 + floor(words x width / 2^18))``.
A weight change takes effect for jobs dispatched after it. The registers from
``0x024`` up, except ``RESULT``, can also be written by a CONFIG command, so
a CONFIG write of 1 to bit 0 of ``FAULT`` clears a latched fault. When an APB write and a
CONFIG command write one register in the same cycle, the CONFIG value is kept.

Memory outcomes in ``RESULT``: 0 none, 1 pass, 2 fail, 3 not tested, 4 over
budget, 5 aborted. A RUN updates the entries of the memories it selects.


JTAG
----

The instruction register has 4 bits and captures ``0101``. After a TAP reset
IDCODE is selected.

====== ========== ======= =====================================================
Code   Name       Length  Data register
====== ========== ======= =====================================================
0x1    IDCODE     32      ``0x14E4D001`` (version 1, part 0x4E4D, manufacturer
                          field 0 to be set by the integrator)
0x8    CMD        64      Command word. Capture-DR loads bit 0 = the last push
                          was accepted, bit 1 = ``jtag_overflow``, bit 2 = the
                          last push is still crossing. Update-DR pushes the
                          shifted word
0x9    RESULT     64      Capture-DR loads the oldest record and removes it
                          from the FIFO, or the EMPTY record
0xA    STATUS     64      Capture-DR loads the status word in bits 31:0
0xF    BYPASS     1       Bypass. Every other code selects BYPASS too
====== ========== ======= =====================================================

Data registers shift least significant bit first. Reset the TAP with
``trst_n`` before the first scan after power-up, because a TAP that powers up
in Update-DR with CMD selected would push its data register at the first
``tck`` edge, and a reset by ``tms`` passes that edge. Each record reaches exactly
one reader. If APB and JTAG both read results, each of them sees its records
in FIFO order.


Requests that meet
------------------

=============================================== ==============================
Case                                            Outcome
=============================================== ==============================
APB and JTAG push in the same cycle             APB word first, JTAG next
ABORT pushed while the queue is full            Accepted
STATUS while a command runs                     Its record is written ahead of
                                                the running command's records
                                                that are not yet written
APB write and CONFIG to one register            CONFIG value kept
Functional request in the cycle the collar      The collar waits for a cycle
is asked to enter test mode                     without a request
Functional request in the last cycle of a test  Served after ``func_busy``
                                                falls
ABORT between the read and the write of one     No write is issued, the next
operation                                       RUN starts clean
Weight written while a RUN runs                 Applies to later dispatches
=============================================== ==============================


Error handling
--------------

=============================================== ==============================
Case                                            Response
=============================================== ==============================
Unknown opcode, field out of range, empty       Completion with ``INVALID``
selection, undefined algorithm
RUN, ANALYZE, REPAIR or FUSE during INFIELD     Completion with ``BUSY``
Push into a full command queue                  APB ``pslverr``, JTAG
                                                ``jtag_overflow``
Read of an empty result FIFO                    APB zero with ``pslverr``,
                                                JTAG EMPTY record
Memory weight above the budget                  Not tested, ``OVER_BUDGET``
Link parity error or lost frame                 Retried, the group is
                                                unreachable after eight
Memory busy before test mode                    Retried at most twice
Fail log full                                   Overflow flag, fails still
                                                counted
Group unreachable                               Its memories not tested, its
                                                weight held until its collars
                                                are functional or for at most
                                                ``STOP_BOUND`` (1024) cycles
=============================================== ==============================


Rules for units not yet built
-----------------------------

These rules are fixed now and apply when the units are built.

- Repair across resets. The collars' repair update registers are reset only by
  ``por_n``. After ``rst_n`` alone, the repair unit rebuilds its repair image
  by reading the chain back and does not run FUSE LOAD, so soft repairs that
  are not yet burned survive a functional reset.
- Redundancy state across RUNs. Each memory keeps its analysis state and the
  settings (algorithm, backgrounds, pause) of every RUN that found a fail until
  it is repaired. A later RUN starts its analysis from that state, and REPAIR
  SOFT repeats every setting that found a fail.
- Fails on a replaced line. A fail on a line that a spare loaded at job start
  replaces is an ordinary fail point that a crossing spare can cover. The
  loaded spare is marked defective only if the solution must replace that line
  again.
- Commit mark. A fuse segment's commit mark is three bits. Only all three clear
  means uncommitted. Any other value makes FUSE LOAD check the segment's CRC,
  with the usual reloads and error.
- In-field events. The centre always acknowledges an event frame. It keeps one
  pending event per memory, merges repeats into it, and writes the EVENT record
  when the result FIFO has room.


Host implementation notes
-------------------------

APB
~~~

The host registers every transfer in its setup cycle. A transfer whose access
phase is already under way when ``rst_n`` rises completes with one wait state.
An address with ``paddr[1:0]`` not zero is unmapped and is not passed to the
configuration registers. ``irq`` is a register, so it follows ``IRQ_STATUS`` and
``IRQ_ENABLE`` one cycle later.

The JTAG crossing
~~~~~~~~~~~~~~~~~

Pushes, result reads and the status register each cross between ``tck`` and
``clk`` with a level request and a four-phase handshake on two-flop
synchronizers. The crossing relies on ``clk`` running at least eight times as
fast as ``tck``. After ``rst_n`` the ``clk`` side acts on a request only once it
has seen it low. A request that is already high when ``rst_n`` rises, for
example from a TAP that powered up with random state and a stopped ``tck``, is
answered as not accepted. It pushes nothing, takes no record and does not set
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
TCK cycles between Update-DR and the next Capture-DR. Bit 1 and the JTAG status
register show the ``clk`` side as it was at most 12 TCK cycles before
Capture-DR, and bit 1 always includes a refusal that bit 0 reports. Because
every DR scan ends in Update-DR, you read the outcome of your last push by
pushing STATUS, which is never refused and adds one STATUS completion.

A push made while the previous one is still crossing is dropped and reads as
not accepted. With 64-bit scans this happens only while ``rst_n`` is low, where
the first push waits, reads as pending, and reads as not accepted once
``rst_n`` rises.

Reading results by JTAG
~~~~~~~~~~~~~~~~~~~~~~~

While the instruction register holds ``RESULT``, the TAP asks for the oldest
record, and the host takes it out of the FIFO and holds it for JTAG. Capture-DR
of ``RESULT`` takes the held record, which is then gone, and asks for the next
one. A record is ready for Capture-DR when the TAP stays in Run-Test/Idle for at
least two TCK cycles after the Update-IR that selects ``RESULT``, and eight TCK
cycles after the previous Capture-DR of ``RESULT``, which every 64-bit scan
meets. An earlier capture, or one while APB is between a ``RES_LO`` and a
``RES_HI`` read, captures EMPTY and loses nothing.

While a record is held for JTAG, APB sees no record. ``RES_LO`` and ``RES_HI``
answer as for an empty FIFO, bit 0 of ``IRQ_STATUS`` is clear, and ``res_level``
still counts the held record. When the instruction register leaves ``RESULT``
without a capture, by Update-IR or by a TAP reset, the record goes back to the
head of the FIFO and APB reads it next. In this way each reader sees its
records in FIFO order. A read of ``RES_LO`` keeps the head for APB until the
next APB transfer completes, so ``RES_LO`` followed directly by ``RES_HI``
always returns one record. The 32 places of the FIFO include the held record.

A TAP reset gives a held record back. After Capture-DR the record is gone, so a
capture cut short by a TAP reset loses its record, unless the reset comes in the
next TCK cycle, which may still give it back. ``rst_n`` clears the held record
with the FIFO. The TAP learns of ``rst_n`` through its synchronizer, so a
Capture-DR up to three TCK cycles after ``rst_n`` falls can still return the
record held before it.