Memory collar
=============

Every memory has its own collar (``nmb_collar``). It sits between the SoC's
functional port and the memory's test port and contains the functional/test
multiplexer, the registered test access, the expected-data pipeline with its
data generator (``nmb_dgen``), the comparator, the save register for
transparent test and the memory's segment of the repair chain. The collar is
placed with the parameter ``MEM``, the memory number. It takes its geometry
from ``nmb_cfg::GEOM[MEM]`` and answers to the collar index
``MEM % COLLARS_PER_GROUP`` on its group's forward bus.


Ports
-----

============================ ===== ================================================
Port                         Dir   Description
============================ ===== ================================================
``clk``                      in    Clock of the collar and the memory
``rst_n``                    in    Synchronous active-low reset
``por_n``                    in    Synchronous active-low power-on reset
``tbus``                     in    Forward bus (``nmb_tbus_if.collar``)
``rbus``                     out   Return bus of this collar (``nmb_rbus_if.collar``)
``func_req``                 in    Functional access request
``func_we``                  in    Functional write enable
``func_addr[ADDR_W]``        in    Functional address
``func_wdata[MAX_WIDTH]``    in    Functional write data
``func_rdata[MAX_WIDTH]``    out   Functional read data, a wire from ``mem_rdata``
``func_busy``                out   Test mode, the functional master must wait
``mem_ce``                   out   Memory chip enable
``mem_we``                   out   Memory write enable
``mem_addr[ADDR_W]``         out   Memory address
``mem_wdata[MAX_WIDTH]``     out   Memory write data
``mem_rdata[MAX_WIDTH]``     in    Memory read data
``rep_row_en[SPARE_ROWS]``   out   Spare row enabled
``rep_row_addr[SPARE_ROWS]`` out   ``{bank, row}`` replaced by the spare row
``rep_col_en[SPARE_COLS]``   out   Spare column enabled
``rep_col_bit[SPARE_COLS]``  out   Data bit replaced by the spare column
``chain_capture``            in    Copy the repair register into the chain segment
``chain_shift``              in    Shift the chain segment by one bit
``chain_update``             in    Copy the chain segment into the repair register
``chain_in``                 in    Serial input of the segment
``chain_out``                out   Serial output of the segment
============================ ===== ================================================


Memory and functional port
--------------------------

The memory address is ``{bank, row, column}`` packed at the least significant
bits with the memory's own field widths (``bank_bits``, ``ceil(log2(rows))``
and ``col_bits``). The collar builds it from the bus address fields and drives
the bits above it to zero. Data bits at and above the memory's width are driven
zero on every write and are masked out of every comparison. The collar applies
both masks to the functional path as well, so a functional address or data bit
outside the memory never reaches it.

The memory samples ``mem_ce``, ``mem_we``, ``mem_addr`` and ``mem_wdata`` at a
rising edge. A write updates the array at that edge. The data of a read sampled
at edge E is sampled by the collar at edge E + L, where L is the memory's read
latency (1, 2 or 3).

Outside test mode ``func_req``, ``func_we``, ``func_addr`` and ``func_wdata``
pass to the memory port through the multiplexer with no register. A functional
access takes place in every cycle where ``func_req`` is high and ``func_busy``
is low. ``func_busy`` is a register output, and the same register selects the
multiplexer, so the memory port is owned by exactly one side in every cycle.
While ``func_busy`` is high the functional master must hold its request, which
is served in the first cycle after ``func_busy`` falls.


Forward and return bus
----------------------

The group drives one operation per cycle on the forward bus. The collar
registers the bus at its input and acts only on ``valid`` with ``target`` equal
to its own index. Every operation that returns a result returns exactly one,
in issue order, carrying the operation's tag unchanged. The group never needs
to know the collar's latency.

=============== ===================== ============== =============================
Operation       Memory access         Result         Effect
=============== ===================== ============== =============================
``TOP_IDLE``    none                  none           none
``TOP_READ``    read at ``addr``      ``RK_READ``    fail map against the expected
                                                     word, or the read word in
                                                     signature mode
``TOP_WRITE``   write at ``addr``     none           a transparent write at the
                                                     save address moves the
                                                     dirty flag
``TOP_SAVE``    read at ``addr``      ``RK_SAVED``   loads the save register and
                                                     save address, refused while
                                                     the dirty flag is set
``TOP_CHECK``   none                  ``RK_CHECK``   compares the generated word
                                                     with its inverse
``TOP_STATUS``  none                  ``RK_STATUS``  returns the repair register
``TOP_ENTER``   none                  ``RK_GRANT``   enter handshake
                                      or
                                      ``RK_REFUSE``
``TOP_EXIT``    write-back when dirty ``RK_EXITED``  leaves test mode
=============== ===================== ============== =============================

A write writes the word that the data generator gives for the operation (see
Expected data), and a read is compared with the same word.

The collar drives its return bus from a register and drives every field to
zero in a cycle without a result, so the group can OR the collars together.

=========== ==========================================================
Field       Content of a result
=========== ==========================================================
``valid``   High for one cycle per result
``source``  The collar index
``kind``    The result kind from the table above
``fail``    ``RK_READ`` and ``RK_CHECK``: the fail map is not zero,
            and always zero for a read in signature mode.
            ``RK_SAVED``: the save register was not loaded (outside
            test mode, or the save read was refused).
            ``RK_EXITED``: the collar was not in test mode when the
            exit reached it. Zero for every other kind
``map``     ``RK_READ``: expected XOR read data, masked to the width,
            or in signature mode the read data masked to the width.
            ``RK_CHECK``: all ones over the width.
            ``RK_STATUS``: the repair register in bits ``REPAIR_W-1:0``.
            Zero for every other kind
``tag``     The tag of the operation
=========== ==========================================================

Outside test mode the collar never touches the memory. ``TOP_READ`` then
returns ``RK_READ`` with a zero fail map, ``TOP_SAVE`` returns ``RK_SAVED``
with ``fail`` set and loads nothing, and ``TOP_WRITE`` does nothing.
``TOP_EXIT`` returns ``RK_EXITED`` with ``fail`` set. ``TOP_CHECK`` and
``TOP_STATUS`` behave as in test mode, so you can run the comparator check and
read the repair state of a memory that stays functional.


Expected data
-------------

``nmb_dgen`` is combinational. It expands a descriptor and the least
significant row and column bits to a word of the memory's width. Background 0
is all zeros and background k (k from 1) sets data bit i to bit k-1 of i. The
pattern XORs every bit with ``row[0] ^ col[0]`` (checkerboard), ``row[0]``
(row stripe), ``col[0]`` (column stripe) or 0 (solid), and polarity 1 inverts
the word. With ``desc.transparent`` the word is the save register XOR the
polarity instead. The collar has two generators, one for the background of
the write data at the decode stage and one for the expected word at the
compare stage. The collar folds the pattern bit and the polarity into one
inversion flag from the bus fields as it captures the operation. The expected
word generator gets that flag as the polarity, with the solid pattern and zero
address bits, and the write data are the background or the save register
XORed with the flag, so the address bits do not fan out to every data bit in
either stage.

A read whose descriptor has the ``signature`` bit set runs in signature mode.
The generator then gives a zero word, so the fail map stage passes the read
word, masked to the width, unchanged, and the collar clears ``fail`` for that
read. The answer leaves in the same cycle as a compared read of the same
latency. The write generator always gets the bit cleared, so a write in
signature mode writes the same word as in compare mode. A ``TOP_CHECK`` with
the bit set compares zero with its inverse and still returns all ones with
``fail`` set, so the forced-mismatch check at job start works in both modes.


Pipeline
--------

In the table, cycle 0 is the cycle in which an operation is on the collar's
forward bus inputs, and a stage is named by the cycle in which its register
holds the operation.

===== ======================================================================
Cycle Stage
===== ======================================================================
0     Forward bus at the collar input
1     Input register, decode, write data generated, enter decision
2     Access register drives the memory port, the memory samples at the end
2+L   Read data valid, expected word generated, compare, fail map registered
      at the end
3+L   Fail map register, ``fail`` reduced from it
4+L   Return register, the result is on ``rbus``
===== ======================================================================

The input register also holds the decoded memory access (read, write or save),
whether it is a write and whether it is an exit, so that the access register
takes its selects from flops. Every slice of 16 bits of the write data, and the
address, take these selects, the transparent flag and the inversion flag from
copies of their own, marked ``keep``, so that no select net reaches the whole
word. The operation field is the same in every collar of a group, and its
register is marked ``keep`` so that synthesis does not share one copy between
collars that are placed at memories far apart. The descriptor, the inversion
flag and the tag travel through L + 1 delay registers beside the memory, so
they reach the compare stage with the read data. The fail flag is an OR over
up to 144 bits and follows the fail map by one register to meet 533 MHz.

======= ============= ================= =================== ===============
Latency Memory access Read data sampled Fail map registered Result on rbus
======= ============= ================= =================== ===============
1       cycle 2       end of cycle 3    end of cycle 3      cycle 5
2       cycle 2       end of cycle 4    end of cycle 4      cycle 6
3       cycle 2       end of cycle 5    end of cycle 5      cycle 7
======= ============= ================= =================== ===============

Every operation takes the same path, so results leave in issue order and a
result is never delayed by another. Reads and writes can follow each other at
one address in consecutive cycles, because each reaches the memory one cycle
after the previous one and the memory completes a write at its own edge.


Entering and leaving test mode
------------------------------

The collar decides when test mode starts. A ``TOP_ENTER`` in its input
register in cycle 1 opens the handshake, and the collar examines ``func_req``
in cycles 1 to ``ENTER_WAIT`` (16). In the first of these cycles with
``func_req`` low (cycle c), it grants. ``func_busy`` is high from cycle c + 1,
and ``RK_GRANT`` is on the return bus in cycle c + 3 + L. If ``func_req`` is
high in all 16 cycles, the collar refuses in cycle 16, ``func_busy`` stays low
and ``RK_REFUSE`` is on the return bus in cycle 19 + L. A ``TOP_ENTER`` to a
collar that is already in test mode is granted in cycle 1. The group must not
send the collar any other operation before the answer arrives.

A ``TOP_EXIT`` in the input register in cycle 1 leaves test mode. When the
dirty flag is clear, ``func_busy`` is low from cycle 2. When it is set, the
saved word is written back at the save address in cycle 2, ``func_busy`` is
high in that cycle and low from cycle 3. ``RK_EXITED`` follows in cycle 4 + L.
Test reads issued before the exit still return their results after
``func_busy`` falls.

Test mode ends only with ``TOP_EXIT``, ``rst_n`` or ``por_n``, and the group
sends one enter and one exit per job. ``fail`` of the ``RK_EXITED`` answer
therefore tells the group whether the collar held test mode from its grant to
the exit. When a reset reached the collar alone in between, the reads after it
were answered clean without touching the memory, and the exit answer is the
group's only sign of it. The collar decides ``fail`` from its test mode at the
decode stage of the exit, before the exit clears it.


Save register and dirty flag
----------------------------

Transparent test works word by word. ``TOP_SAVE`` records the memory address
at the decode stage, and the read data loads the save register at the compare
stage, before ``RK_SAVED`` leaves. The group must wait for ``RK_SAVED`` before
the first transparent write of the word. A transparent write to the save
address with polarity 1 sets the dirty flag and one with polarity 0 clears it.
A transparent write to any other address leaves the flag alone, so the flag is
set while the word at the save address differs from the save register.

A save read while the dirty flag is set is refused, because it would lose the
only copy of the inverted word. The collar then does not access the memory,
keeps the save register, the save address and the flag, and returns
``RK_SAVED`` with ``fail`` set. The inverted word is still restored by a
polarity-0 write at the save address, by the exit or while ``rst_n`` is low.
Every transparent algorithm must therefore end each word with a polarity-0
write, as the engine's transparent pass does, or the next word cannot be
saved. Note that transparent writes after a refused save still take their data
from the save register, so they write the earlier word's value at their own
address.

The dirty flag, the save register and the save address are reset only by
``por_n``. While ``rst_n`` is low, a collar whose dirty flag is set writes the
saved word back:

====================== ========================================================
Edge or cycle          Action
====================== ========================================================
First edge with        Operations in the input and access registers are
``rst_n`` low          dropped, the write-back is loaded into the access
                       register, the dirty flag is cleared
Next cycle             The write-back is on the memory port, ``func_busy`` is
                       high
Second edge with       The memory performs the write-back, ``func_busy`` falls
``rst_n`` low
====================== ========================================================

``rst_n`` must therefore stay low for at least two cycles with ``clk``
running. A collar with a clear dirty flag lowers ``func_busy`` at the first
edge with ``rst_n`` low, and its functional port works while ``rst_n`` stays
low. A write that had reached the access register before the first reset edge
is still performed, and the dirty flag accounts for it.


Repair register and chain
-------------------------

The repair register holds a ``repair_t`` from ``nmb_pkg`` and drives the
repair port. A spare is enabled when it is used and not marked defective.
Spare rows come first in the register, spare columns at the least significant
bits, and the highest-numbered spare of each kind is more significant.

====================== ============ ============
Field                  Large build  Small build
====================== ============ ============
``rows[1].used``       51           none
``rows[1].defective``  50           none
``rows[1].row``        49:36        none
``rows[0].used``       35           22
``rows[0].defective``  34           21
``rows[0].row``        33:20        20:9
``cols[1].used``       19           none
``cols[1].defective``  18           none
``cols[1].bit_index``  17:10        none
``cols[0].used``       9            8
``cols[0].defective``  8            7
``cols[0].bit_index``  7:0          6:0
``REPAIR_W``           52           23
====================== ============ ============

The chain segment has ``REPAIR_W`` bits beside the register. ``chain_shift``
moves it towards bit 0: ``chain_in`` enters at bit ``REPAIR_W-1`` and bit 0
leaves on ``chain_out``. A segment is therefore loaded and read back least
significant bit first. In a chain of several collars the first bit shifted in
ends at bit 0 of the last collar. ``chain_capture`` copies the repair register
into the segment, and ``chain_update`` copies the segment into the register.
At most one of the three commands may be high in a cycle. The repair port
changes only in the cycle after ``chain_update`` or after ``por_n``, never
while the chain shifts. ``TOP_STATUS`` returns the register in the fail map.


Resets
------

=================== ======================================== ==============================
State               ``rst_n`` low                            ``por_n`` low
=================== ======================================== ==============================
Test mode, enter    Cleared, the collar is functional        Cleared
handshake, pipeline
and return bus
Dirty flag          Write-back when set, then cleared        Cleared with no write-back
Save register and   Kept                                     Cleared
save address
Repair register     Kept                                     Cleared, every spare disabled
and chain segment
=================== ======================================== ==============================

No operation is accepted while either reset is low, and results in flight are
lost. An operation on the forward bus in the first cycle after reset is taken
normally. ``por_n`` must be low whenever power comes up. Because it also
resets the control state, it works alone as well as together with ``rst_n``.

In ``nmb_top`` every collar takes ``rst_n`` and ``por_n`` from two leaf flops
of its own in the reset tree, placed near it. Each leaf is two flops from the
reset ports of ``nmb_top``, so every collar sees both resets ``RESET_DELAY``
(2) cycles after the ports, in the same cycle as every other unit, and the
two-cycle rule above holds at the ports too.


Verification
------------

The testbench ``dv/unit/collar/tb_collar.sv`` places the collars of four
memories of group 0 on one forward bus: the first memory of each read latency
and the narrowest of the others. Each memory is a behavioral model with a read
pipeline of its latency that returns random data outside the valid cycle and
can corrupt the read data of one address. A functional master at every memory
requests at random or in every cycle, holds its request while ``func_busy`` is
high and checks every read against a shadow of the memory. The expected words
and results come from a model written from this page, and every result is
checked in its exact cycle.

The tests cover every operation at every latency, back-to-back reads and
writes at one address, every pattern and background at both polarities,
injected corruption with its exact fail map, signature reads at every latency
(the read word of the memory model, corrupted or not, with no fail, back to
back with compared reads and checks, and clean outside test mode), a grant at
each of the 16 possible cycles and a refusal, the write-back at exit,
transparent writes to a word other than the saved one (which must leave the
dirty flag alone), save reads refused while the saved word is inverted (at a
new word and at the saved word) followed by the exit or by a restoring write,
``rst_n`` at each cycle of a transparent word with an access from both sides
in the first cycle after reset, ``rst_n`` during traffic, ``por_n`` alone in
test mode followed by operations and the marked exit, the repair chain and
``por_n``. Random descriptors set the signature bit in one operation of four.
The checker ``nmb_collar_chk`` is bound to every collar and asserts the
handshake timing, the exclusive use of the memory port, one result per
operation with its tag at its fixed latency, the zero return bus, a signature
read that never fails, the marked exit, the write-back at exit and in reset,
the saved word and address kept while the flag is set, and the stability of
the repair port.

Run the tests with ``make test-collar`` (small build, seeds 1 to 3) and
``make test-collar_large`` (large build, seeds 4 and 5). ``make formal`` proves
the ownership of the memory port, ``func_busy``, the write-back, the
answer timing and the answer of a signature read (the read word, no fail)
for memories 9 and 14 of the small build (see Formal proofs).
