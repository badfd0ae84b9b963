RAM wrappers
============

Every RAM of the design is placed behind one of two wrappers.
``nmb_ram_1r1w`` has one read port and one write port, and ``nmb_ram_1rw`` has
one port that reads or writes. Both read synchronously, with the word on
``rd_data`` one cycle after the read. Each wrapper has two bodies. The flop
body builds every array from flops and serves simulation. The macro body, which
synthesis uses, builds an array of up to 4,096 bits from flops and tiles a
larger one from the register files and single-port RAMs of the ASAP7 platform,
because synthesis refuses a memory over 4,096 bits. The wrappers behave the
same at their ports with either body. The command queue, the result FIFO, the
user microcode store and the CAMs of the redundancy analysis are registers of
their units and use no wrapper.

Ports
-----

Both wrappers take the parameters ``DEPTH`` (words), ``WIDTH`` (bits) and
``ADDR_W``, which defaults to ``$clog2(DEPTH)``, or 1 for a depth of 1.

================ ====================== ===========================================
Port             Wrapper                Description
================ ====================== ===========================================
``clk``          both                   Clock, rising edge
``wr_en``        ``nmb_ram_1r1w``       Write ``wr_data`` to ``wr_addr``
``wr_addr``      ``nmb_ram_1r1w``       Write address
``rd_en``        ``nmb_ram_1r1w``       Read ``rd_addr``
``rd_addr``      ``nmb_ram_1r1w``       Read address
``en``           ``nmb_ram_1rw``        Access ``addr``
``we``           ``nmb_ram_1rw``        With ``en``, write ``wr_data``, else read
``addr``         ``nmb_ram_1rw``        Address
``wr_data``      both                   Write data
``rd_data``      both                   Read data
================ ====================== ===========================================

Behavior
--------

======================================== =====================================
Case at a rising edge                    ``rd_data`` after the edge
======================================== =====================================
Read                                     The word at the read address
No read, or a write of ``nmb_ram_1rw``   Unchanged
Read and write of one address            The old word. A caller that needs the
(``nmb_ram_1r1w``)                       new one must forward it.
Read of a word never written             Undefined
======================================== =====================================

``rd_data`` is undefined until the first read. Addresses at or above ``DEPTH``
are not supported. The wrappers have no reset. They hold data only, and the
read flag of the macro body is loaded again at every edge.

Macro mapping
-------------

When ``DEPTH`` x ``WIDTH`` is over 4,096 bits, the wrapper tiles one kind of
macro in depth and in width. It picks the kind whose tiles take the least
area, counting each macro's LEF outline grown by a 2 um placement halo on every
side, so that one large macro is preferred to several small ones of the same
capacity. The choice is made at elaboration.

========================== ======= ===== ============================
Macro                      Words   Bits  Wrapper
========================== ======= ===== ============================
``fakeregfile_64x64``      64      64    ``nmb_ram_1r1w``
``fakeregfile_128x64``     128     64    ``nmb_ram_1r1w``
``fakeregfile_32x46``      32      46    ``nmb_ram_1r1w``
``fakeram_512x8``          512     8     ``nmb_ram_1rw``
``fakeram7_256x32``        256     32    ``nmb_ram_1rw``
``fakeram7_128x64``        128     64    ``nmb_ram_1rw``
``fakeram_256x64``         256     64    ``nmb_ram_1rw``
``fakeram_256x128``        256     128   ``nmb_ram_1rw``
``fakeram7_256x256``       256     256   ``nmb_ram_1rw``
``fakeram7_64x256``        64      256   ``nmb_ram_1rw``
``fakeram7_2048x39``       2048    39    ``nmb_ram_1rw``
========================== ======= ===== ============================

The single-port list holds the platform's general sizes. Its other single-port
RAMs, whose widths of 20 to 46 bits suit particular designs, are left out. The
upper address bits select a row of macros and the lower bits the word inside
them. The last column of macros is padded with zeros when ``WIDTH`` is not a
multiple of the macro width, and a write mask, where the macro has one, is
driven to all ones.

The read data leave the macro from a register, so the wrapper registers the row
that was read and a flag that a read took place, and selects the row one cycle
later. The Liberty gives the macro output no value after an edge without a
read, so the wrapper keeps its own copy of the last word read (``WIDTH`` flops)
and drives it when there was no read. A read and a write of one address at the
same edge return the old word, as the flop body does.

Macros by build
---------------

The table lists every array of the design that the macro body maps, with the
macros that synthesis places for it.

=============================== ============== ================================
Array                           Size           Macros
=============================== ============== ================================
Fail log record, small build    64 x 89        2 x ``fakeregfile_64x64``, twice
                                               per group
Fail log record, large build    64 x 161       3 x ``fakeregfile_64x64``, twice
                                               per group
Repair image, large build       128 x 164      3 x ``fakeregfile_128x64``
Repair image, small build       16 x 124       none (1,984 bits of flops)
Signature store, large build    128 x 48       1 x ``fakeregfile_128x64`` per
                                               group
Signature store, small build    32 x 48        none (1,536 bits of flops)
=============================== ============== ================================

The fail log keeps two copies of its record RAM, one read by the fail pipeline
and one by the read-out (see Fail log). The small build therefore places 8
``fakeregfile_64x64`` in all (two groups), and the large build places 48
``fakeregfile_64x64`` (eight groups) and 11 ``fakeregfile_128x64``, 3 for the
repair image and one for the signature store of each group. Neither build places an ``nmb_ram_1rw``, so no ``fakeram`` macro
is placed in either build.

Choosing the body
-----------------

The flop body is the default. The macro body is selected by the define
``NMB_RAM_MACROS``. Synthesis always sets it and takes the macros from the
platform's Liberty and LEF files, which are never copied into the repository.
A simulation or lint run of the macro body adds ``rtl/asap7_models.f`` after
the build's file list. That list defines ``NMB_RAM_MACROS`` and names the
simulation models:

.. code-block:: sh

   verilator --lint-only -Wall lint/waivers.vlt -f rtl/small.f -f rtl/asap7_models.f --top-module nmb_top

``make lint`` checks both bodies of both builds in this way.

Simulation models
-----------------

``dv/models/asap7/`` holds one simulation model for every macro in the first
table, written from the pin lists of the platform's LEF files and the timing
arcs of its Liberty files. They are used in simulation only.

- A write takes place at the rising edge of the write clock (``wclk`` or
  ``clk``) when the write enable is high. The register files write the bits
  whose ``wmask_in`` bit is 1. The Liberty does not give the mask polarity, and
  the wrapper drives all ones.
- The read data are registered at the rising edge of the read clock, which
  matches the Liberty's ``rising_edge`` arc from the clock to the read data.
  Its 218 ps clock-to-output delay and 50 ps setup time are left to synthesis.
- After an edge without a read, including a write of a single-port RAM, the
  read data are X.
- A read and a write of one word at the same edge of a register file return the
  old word. The Liberty does not describe this case.
- An X on an enable is taken as low, as in the flop body.

Verification
------------

The ``ram`` and ``ram_macro`` tests (``dv/unit/ram/``) run 21 wrapper
instances side by side, each against its own reference array, with the flop
body and with the macro body. Ten are two-port and eleven are single-port. They
cover both fail log sizes, both repair image sizes, arrays at and below 4,096
bits, and every macro of the first table in depth, width and both together,
including depths and widths that do not fill the last row or column of macros.
Each instance first checks that the wrapper chose the body, and with the macro
body the macro, that the test expects from its own area calculation. It then
writes every word and runs 3,000 random cycles, with a quarter of the addresses
at the first word, the last word and either side of a macro row boundary, and
finally reads every word. The two-port instances read and write one address at
the same edge in about one cycle in eight, and both kinds read the last written
word and leave the read data idle for whole cycles, so that the hold of
``rd_data`` is checked.

Every other test runs the flop body. The fail log's own tests can run the
macro body through the models with ``RAM_MACROS=1`` (see Fail log).
