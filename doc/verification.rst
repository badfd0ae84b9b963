Verification
============

Models
------

The testbenches check Neapolis-MBIST against models written from the interface
specification, and none of them is derived from the RTL. ``nmb_sram_model``
stands in for every memory at its test port and repair port, with injected
faults, and ``nmb_efuse_model`` stands in for the fuse array. ``nmb_ref_pkg``
is the transaction-level reference model, which predicts every operation, fail,
log entry, command record and repair. ``nmb_fault_pkg`` holds the fault
descriptors, the storage of both device models and the pieces of the
fault-location campaign. All of them are in ``dv/models/``.

Memory model
~~~~~~~~~~~~

You place one ``nmb_sram_model`` per memory and connect it to that memory's
slice of the ``mem_*`` and ``rep_*`` ports of ``nmb_top``. It takes its
geometry from the build's table, and a testbench can override any field.

============== ======= ==================================================
Parameter      Default Meaning
============== ======= ==================================================
``MEM``        0       Memory number, selects the entry of ``nmb_cfg::GEOM``
``ID``         ``MEM`` Key under which the model registers its storage
``ROWS``       -1      Rows, -1 takes the build's value
``COL_BITS``   -1      log2 of the column mux
``BANK_BITS``  -1      log2 of the banks
``WIDTH``      -1      Data bits
``LATENCY``    -1      Read latency, 1 to 3
``SCRAMBLE``   0       Read port returns the stored word XOR the scramble
                       of its address
============== ======= ==================================================

The model samples the port at each rising edge of ``clk`` as the interface
specification describes. Read data of a read sampled at edge E is driven from
edge E + L - 1 and is sampled at edge E + L. In every other cycle
``mem_rdata`` is X, or random bits in Verilator, so a capture in the wrong
cycle fails the compare. Bits at and above the width read as zero.

A spare row replaces every word of its ``{bank, row}`` and has its own cells.
A spare column replaces its bit in every word, including the words of a row
that a spare row replaces. The column has cells of its own on every spare row,
so in a word that a spare row replaces its bit comes from the column's cell on
that spare row, not from its cell on the replaced row. A spare is used only
while its enable is high, and faults on spare cells never touch the main
array. The model reports an error for an access to an
unused address (a row at or above the row count), an unknown write enable,
address or write data bit, two enabled spare rows on the row being accessed,
two enabled spare columns on one bit, and an enabled spare column outside the
width. Cycles where ``mem_ce`` is X are counted, not reported, because the
collar outputs are unknown before the first reset edge.

With ``SCRAMBLE`` set the model stands in for a memory without compare data,
whose read data passes through logic that the engine does not model. Every
read at the port, functional or test, returns the stored word XOR
``read_scramble(address)`` masked to the width, and writes store the word as
written. ``read_scramble`` in ``nmb_fault_pkg`` is the testbench's own
function: the word that ``init_word`` gives for the seed
``0x5CA3B1E50DD5EED5``, the address as the index and salt 3. A comparing test
of such a memory therefore fails at nearly every read, and only a model that
knows the scramble predicts its reads and its signature. ``tb_top`` sets
``SCRAMBLE`` for every memory whose compare flag in ``nmb_cfg::GEOM`` is 0,
and ``peek``, ``poke`` and the fault rules see the stored word.

The storage of each instance registers itself in ``nmb_fault_pkg::sram_registry``
under its ``ID``, so a testbench reaches every memory by number.

=========================== ====================================================
Member                      Use
=========================== ====================================================
``fill(seed)``              Random contents in every cell and spare, the same
                            contents as ``ref_memory.fill`` gives for the seed
``inject(fault)``           Adds a fault, refusing one that does not fit
``clear_faults()``          Removes every fault
``peek(a)``, ``poke(a,d)``  Reads or writes a word as the port would, with the
                            faults and the repair port of the last edge
``raw_read``, ``raw_write`` A main array word, with no fault and no repair
``quiet``                   When set, errors are counted but not reported
``errors``                  Errors found so far
``unknown_enables``         Edges where ``mem_ce`` was X or Z
``repair``                  Repair port value of the last edge
=========================== ====================================================

Fault rules
~~~~~~~~~~~

A fault is a ``fault_t`` record built by one of the functions below. Addresses
are the memory's packed address, and a cell is a bit of a word in the main
array.

=========================== =================================================
Function                    Behaviour
=========================== =================================================
``stuck_at``                The cell always holds the value
``transition_fault``        The cell cannot rise (0 to 1), or cannot fall
``coupling_invert``         When the aggressor cell rises (or falls), the
                            victim cell inverts
``coupling_idempotent``     When the aggressor cell rises (or falls), the
                            victim cell takes the given value
``coupling_state``          While the aggressor cell holds the given value, the
                            victim cell is forced to the other given value
``decoder_remap``           Address A reaches the word of address B. A's own
                            word is never reached
``decoder_none``            Address A reaches no word. Reads return all zeros
                            or all ones and writes are lost
``decoder_multi``           Address A reaches its own word and B's word. Writes
                            go to both and reads return their AND
``spare_row_stuck``         A cell of a spare row is stuck
``spare_col_stuck``         A cell of a spare column is stuck (its cell on a
                            main array address)
``spare_row_dead``          Every cell of a spare row is stuck at the value
``spare_col_dead``          Every cell of a spare column is stuck at the value,
                            its cells on the spare rows included
``retention``               A read of the cell more than ``hold`` cycles after
                            the last write of its word returns the decayed
                            value, and the cell keeps it
=========================== =================================================

The aggressor and victim of a coupling can be in one word or in two words.
Decoder faults act only on the main array, so an address whose row a spare row
replaces reaches the spare row. A write is applied in this order:

#. Every written bit takes its new value.
#. A cell with a transition fault keeps its old value if the change is the one
   it cannot make.
#. Stuck cells keep their values.
#. Every edge coupling whose aggressor changed in its direction inverts or sets
   its victim.
#. Every state coupling whose aggressor holds its value sets its victim, in
   the order the faults were injected, and stuck cells are restored after each.

A retention fault counts cycles from the last write of its word, with the
cycle count that both models keep (``now``). A victim change is not a
transition, so faults never cascade. In a word that
is written as a whole, the coupling acts after the write, which is what makes
couplings within a word visible to the word backgrounds. When two stuck-at
faults name one cell, the later one applies.

eFuse array model
~~~~~~~~~~~~~~~~~

``nmb_efuse_model`` stands in for the fuse array at the ``fuse_*`` ports of
``nmb_top``. It holds 256 words of 16 bits that start unprogrammed and are
never reset, so their contents survive ``por_n`` within one simulation. Its
storage registers itself as ``nmb_fault_pkg::efuse_registry``.

A bit is programmed at the end of a pulse of ``fuse_prog`` that lasted at least
``prog_cycles``. A sense of ``sense_cycles`` cycles drives the word on
``fuse_rdata`` in its last cycle only, and X (random bits in Verilator) in
every other cycle. The testbench keeps both counts equal to the ``FUSE_PROG``
and ``FUSE_SENSE`` registers. The model reports an error for:

- a pulse or a sense that is shorter or longer than its count (a short pulse
  programs nothing),
- a change of ``fuse_addr`` or ``fuse_bit`` during a pulse, or of
  ``fuse_addr`` during a sense,
- ``fuse_prog`` and ``fuse_sense`` high together, or either of them unknown,
- a pulse that follows a pulse with no sense of the first one's word between
  them,
- any fuse access while ``allowed`` is clear. The testbench sets it during
  FUSE PROGRAM, FUSE LOAD and the load that follows ``por_n``.

A weak bit (``weak_bit``) reads the wrong value in the states it names
(programmed, unprogrammed or both). It is wrong on exactly its first
``wrong_senses`` reads, or on each read with the given percentage. At 100% a
programmed weak bit never verifies.

============================ ===================================================
Member                       Use
============================ ===================================================
``cells``                    Word contents as programmed
``add_weak``, ``clear_weak`` Add a weak bit, remove every weak bit
``steady(a)``                Word as a read returns it when only the weak bits
                             at 100% act
``pulse_address``,           Every completed pulse in order, which the
``pulse_bit``                testbench uses to check the programming order
``pulses_on(a, b, from)``    Pulses on one bit from an index of the pulse list
``errors``, ``quiet``        As in the memory model
============================ ===================================================

Reference model
~~~~~~~~~~~~~~~

``nmb_ref_pkg`` follows the interface specification, sections Algorithms,
Address order, Data, Fail log and DIAG, and Result records. It contains its
own faulty memory, ``ref_memory``, which applies the fault rules above in code
written apart from the memory model. The self-test compares the two on random
traffic with random faults and repairs, so a slip in either shows up.

================================================ ===============================
Prediction                                       Class or function
================================================ ===============================
ROM algorithms and user algorithms from the      ``rom_algorithm``,
microcode, undefined user algorithms             ``user_algorithm``
Address of each step of an element               ``element_address``
Write data and expected read data                ``background_word``,
                                                 ``data_word``
Operation stream of a job, with element,         ``job_stream``
background and operation index
Failing reads (address, fail map, element,       ``run_job``
background), fail count and PASS or FAIL
Log entries with merged maps, saturating counts, ``fail_log``
first element and background, overflow
Cycles of an element and its limit N x k + 8     ``element_cycles``,
                                                 ``element_limit``
Completion and DIAG records, RESULT and WEIGHT   ``ref_block``
registers
Drawn power against the budget, mean use         ``budget_monitor``
Verdict and the allowed allocations of one job   ``analyse_job``
Repair image with its failing settings, collar   ``repair_model``
repair registers, ANALYZE and REPAIR SOFT
records, re-test rounds
Fuse segment words, CRC-16 and records, list     ``repair_model.segment_words``,
walk, FUSE LOAD and the rebuild after ``rst_n``  ``fuse_crc``, ``walk_segments``,
                                                 ``repair_model.load``,
                                                 ``repair_model.rebuild``
================================================ ===============================

The engine, group and group review testbenches take their algorithms, job
streams and fail logs from this package. The top-level testbench takes
``ref_memory``, ``analyse_job``, ``repair_model`` and the fuse functions, and
predicts commands with its own model.

``ref_block.execute`` takes a command word and appends the records it expects
to ``expected``, with the bits to compare in ``expected_mask``. It covers RUN,
DIAG, STATUS, ABORT, CONFIG and the command side of INFIELD, and runs a RUN job
by job on the ``ref_memory`` of each selected memory. A word completes with
INVALID when it breaks a rule of the interface specification, section Command
word fields, or one of the algorithm, window and window bound rules of section
INFIELD. A valid INFIELD completes with OK and starts the in-field mode, which
ABORT and ``reset`` end. While the mode runs, RUN, ANALYZE, REPAIR SOFT, FUSE
PROGRAM, FUSE LOAD, INFIELD and CONFIG writes to ``UCODE`` complete with BUSY,
and the other commands are served as usual. The windows and their events are
not predicted. A CONFIG write to ``FAULT`` is accepted and changes nothing in
the block, which holds no fault. It answers NOT_AVAILABLE for RUN with alg 2,
whose transparent pass it does not predict, and for every other command it
does not model. The ``transparent_built`` flag, which would let RUN with alg 2
through, is never set, because the block would then run algorithm 2 as an
ordinary March over every background. Only the self-test runs it. The block
writes no expected signature, so a memory that a RUN runs in signature mode is
predicted not tested, and SIGNATURE and a DIAG of a memory with a valid last
signature are answered NOT_AVAILABLE. The top-level testbench checks every
INVALID rule in its own command-level model (Top-level testbench, below).

Give each memory under test a ``ref_memory`` with the same seed and faults as
its memory model, or the block creates a fault-free one with zero contents.
It predicts each command as if it ran to its end, so aborts, refusals and
unreachable groups are for the testbench to account for. Log indices depend on
the order in which a group's jobs start. The model assumes size order (the
largest memory first, the lower collar on a tie) unless you put the observed
order in ``dispatch_order``. The payload of a STATUS record is not predicted.

``analyse_job`` takes the distinct fail points of a job (row line and data
bit), the collar's repair register and the image's allocation at job start. It
sorts the spares into defective, loaded, kept and free as the specification
does, drops the points that kept spares cover, and searches every cover of
the rest by branching on the first uncovered point, which a row or a column
must take. The spare counts are at most two, so the search is exhaustive. It
keeps the covers from which no line can be dropped, and among them those that
mark the fewest loaded spares defective, placed on the free spares in every
order. The verdict is repairable when such a cover exists. Otherwise it is
unrepairable when more than ``2 x SPARE_ROWS x SPARE_COLS`` points are left
after must-repair allocation over the free spares, spares exhausted when the
whole spare set covers every point of the job, and unrepairable when it does
not.

``repair_model`` keeps the image and the register of every collar. It takes
the first allowed allocation of a job and switches to the design's allocation
when ANALYZE reports another allowed one. A RUN job combines its verdict with
the old one, and a failing job adds its setting to the fields of the
specification: the March C flag and backgrounds, the transparent flag, two
slots for settings of alg 1 and 3, and the lost flag (``add_setting``). The
VERDICT record takes its algorithms and backgrounds from these fields.
Microcode writes are counted in command order, an APB write when it is made
and a CONFIG when it is pushed, and a CONFIG that completes ABORTED is taken
back. A slot of alg 3 keeps the count of its first failing job and is stale
once the count has moved on (``stale``). The lost flag reads set while a slot
is stale (``lost``), and the re-test passes leave a stale slot out
(``retest_slot``).
REPAIR SOFT shifts the allocations of the analysed repairable memories, also
of a memory with no setting to re-test, and the testbench reports each re-test
job to it until the rounds end. The testbench runs the re-tests of a round as
three passes, March C, slot 0 and slot 1 (``retest_setting``), and each job of
a pass takes the algorithm, start, pause length and backgrounds of its own
memory's setting, so one pass can run different algorithms. FUSE PROGRAM gives the words of the next
segment, and FUSE LOAD applies the words as they will be read, given the
number of loads that fail their CRC through weak bits that are wrong only for
a while.

In-field windows are modelled in the top-level testbench (In-field model,
below). Redundancy analysis also has a model of its own in the unit testbench,
described under Redundancy analysis testbench below.

Fault-location campaign
~~~~~~~~~~~~~~~~~~~~~~~

``fault_generator`` draws one fault per memory and run. Each draw has its own
generator seeded from the campaign seed, the memory number and the run, so a
memory's fault does not depend on which other memories take part, and Verilator
and the simulator place the same faults. The five classes are equally likely.
A coupling within a word is drawn as a coupling between words for a memory one
bit wide. One fault in ten is placed at the first or the last address, where
the March direction turns.

``fault_scorer`` compares each fault with the DIAG entries of its memory
(address and fail map) and counts it as located as follows.

=============================== ==============================================
Class                           Located when
=============================== ==============================================
Stuck-at, transition            An entry at the cell's address has the cell's
                                bit set
Coupling in a word or between   An entry at the victim's address has the
words                           victim's bit set
Address decoder                 An entry at address A or B has a nonzero map
                                (at A, for an address that reaches no word)
=============================== ==============================================

``report`` prints the count per class, the total rate and every miss grouped
by class.

The signature campaign (``sig_campaign`` in ``test_targets.svh``) places the
same faults, run by run, in RUNs with the misr bit (RUN groups=0xFF alg=0
bg=ALL misr), so every fault of the fault-location campaign is also run in
signature mode. The fault-free signature of every memory is written once by
SIGNATURE, because March C writes every word before its first read. Before
each RUN, ``sig_campaign_walk`` runs March C on a copy of each memory's
reference memory with its fault, folds every read into the model's signature
and compares it with its expected word as a compare job would. A fault counts
as detected when the design's RESULT outcome is a fail. The test also checks
that the outcome is a fail exactly when the walked signature differs from the
fault-free one, that the walk equals the signature folded by the memory agent
during the job, and that DIAG streams that signature. Every fault whose walk
fails by compare but keeps the fault-free signature is printed and fails the
test. Functional traffic is off, so that the walk starts from the contents
that the job finds.

Self-test
~~~~~~~~~

``tb_models`` checks the memory model at its port against hand-computed
cases at every latency, each fault rule and the spares, the memory model
against ``ref_memory``, the address orders, data words and operation streams
against hand-written sequences on small geometries, the fail log, the command
records and the campaign pieces. Every INVALID rule of sections Command word
fields and INFIELD has directed cases that break it and cases that just meet
it, among them the window bound at its least period and one cycle below. The
group, memory number and background ranges can be broken only in the small
build. Every BUSY rule has a case during a running INFIELD, and so has the end
of the mode by ABORT and by ``reset``. The expected codes and register values
are written from the specification, not taken from ``ref_block``. A word that
passes the checks but whose effect the block does not predict, such as a RUN
with alg 2, is checked with ``command_valid`` alone. The self-test also runs a
campaign of 400 faults on the reference model alone and requires 98% of them
located. You run it with ``make test-models_small`` and
``make test-models_large``. The analysis cases, CRC values and segment walks
worked out by hand run against the reference model in
``make test-top_repair_model``.

Redundancy analysis testbench
-----------------------------

``tb_bira`` drives one ``nmb_bira`` through ``nmb_fail_if`` and
``nmb_bira_if`` and checks every job against two predictions written from the
interface specification (Redundancy analysis and repair, Analysis during RUN).
Neither looks at the RTL.

============================== ================================================
File                           Contents
============================== ================================================
``dv/unit/bira/tb_bira.sv``    Stimulus, port timing checks, directed cases,
                               random jobs and the verdict target
``dv/unit/bira/``              ``bira_model``, the reference model of one job
``nmb_bira_model_pkg.sv``
``scripts/bira_maps.py``       Draws the fail maps of the target from a seed
``scripts/bira_search.py``     Exhaustive search, one verdict per map
============================== ================================================

Reference model
~~~~~~~~~~~~~~~

``bira_model`` takes the start state of every spare from ``loaded`` and
``kept``, collects the distinct fail points of the job, and at the end gives
the verdict and an allocation. It solves by branching on the row or the bit of
the first uncovered point, so it tries every useful placement of the spares.
It also applies the must-repair rule and the CAM limit of the specification,
which can only turn spares exhausted into unrepairable when some spares are not
free. An allocation from the design is not compared bit for bit, because the
specification lets several allocations be equally good. ``check_alloc``
accepts it when all of the following hold:

- With any verdict but repairable, it equals the start allocation.
- Kept and defective spares keep their flags and lines, and a loaded spare
  keeps its line.
- No two enabled spares of one kind share a line.
- Every fail point of the job is covered by a kept spare or a new spare, and
  every new spare covers at least one point.
- A loaded spare is marked defective exactly when a new spare of its kind takes
  its line, and no more loaded spares are marked than the best solution needs.
- Among the solutions that mark fewest loaded spares, it uses the fewest new
  spares.

Exhaustive search
~~~~~~~~~~~~~~~~~

``bira_search.py`` reads the maps written by ``bira_maps.py`` and writes one
verdict per map. For each map it builds, with NumPy, every placement of the
free spares on the rows and bits that hold fail points, and then every
placement of the whole spare set, and checks each against every point. A map
is clean when it has no point, repairable when a placement of the free spares
covers every point not on a kept line, spares exhausted when only the whole
spare set covers all points, and unrepairable otherwise. The script stops with
an error when NumPy is missing.

Each line of the maps file is one map, as integers separated by spaces: the map
index, the spare rows and spare columns, then a state (0 free, 1 loaded, 2
kept, 3 defective) and a line for every spare, rows first, then the point count
and a row line and a bit for each point. A loaded spare is driven as used in
both ``loaded`` and ``kept``, and a defective spare as defective in
both, because the repair image and the collar agree outside a repair.

Port checks
~~~~~~~~~~~

Every job checks the port timing that the Redundancy analysis document gives
under Protocol:

- ``done`` is low after reset and in the cycle after every ``start``.
- ``done`` rises at most ``2 x (SPARE_ROWS + SPARE_COLS) + SPARE_COLS + 8``
  cycles after ``finish`` (18 in the large build, 13 in the small build), or
  the bound given by ``+solve_cycles=<n>``.
- ``done``, ``verdict`` and ``alloc`` do not change until the next ``start``.

``collar``, ``loaded`` and ``kept`` carry random values outside the cycle of
``start``, and ``fail_in.fail`` carries random values while ``valid`` is low.

Fail streams
~~~~~~~~~~~~

A job's points become failing reads as follows. The bits of each row line are
split over one to three words at random columns, a bit can appear in two
words, and the words are shuffled. About one word in ten is repeated in the
next cycle at the same address, with part of its map. Words go back to back,
with random gaps, or in bursts, and ``finish`` comes in the cycle after the
last fail or a few cycles later.

Running the tests
~~~~~~~~~~~~~~~~~

``+test=<name>`` selects what runs: the directed cases and 400 random jobs
(the default, ``+jobs=<n>`` changes the count), ``outside`` for fails outside a
job, or ``target``. Each job prints its name, verdict and allocation, and a
mismatch prints the start state and every point, so you can replay it.

The target test runs the 5,000 maps of seed 1 in Verilator and in the
simulator, each fed back to back, and compares every verdict with the search.
It prints one line ``TARGET bira_verdicts: N of 5000 agree (P%), at least 98%
required`` and the misses by expected and seen verdict, and fails below 98%. It
also prints on how many maps the reference model differs from the search, and
on how many the allocation breaks the rules above. Make draws the maps and runs
the search into ``build/bira_target`` before either simulator starts. In this
version ``make test-bira_target`` measured 5,000 of 5,000 in agreement.

Top-level testbench
-------------------

The top-level testbench ``tb_top`` drives and checks ``nmb_top`` through its
ports, as an integrator sees it. The exceptions are few and named where they
occur: the safety tests force errors into an engine, a scheduler copy, a
collar's comparator or a group's signature compare, the link tests drop or forge frames at the ring hops, and
the border tests watch the scheduler's ports inside the block. It is written
from the interface specification, and every expected value comes from its own
model or from the reference memory, never from the design. One testbench serves
every top-level test, and the plusarg ``+test=<scenario>`` picks the scenario.

Structure
~~~~~~~~~

======================== ======================================================
File                     Contents
======================== ======================================================
``tb_top.sv``            Clocks, resets, ``nmb_top``, one SRAM model per memory,
                         the per-cycle sampling of every memory and the output
                         monitors
``tb_top_model_pkg.sv``  Command-level model: command words, result records,
                         the ROM algorithms, address order, data words and the
                         fail log of a group
``tb_top_env_pkg.sv``    APB master, JTAG host, memory agents, scoreboard,
                         power monitor and the INVALID rules
``tb_top_infield.svh``   In-field model, included in the environment package
``tb_apb_if.sv``,        Interfaces of the APB master and the JTAG host
``tb_jtag_if.sv``
``tests/*.svh``          One task per scenario
``campaign/``            Build configuration and file list of the fault
                         campaign
``test.mk``              Registration of every top-level test
======================== ======================================================

The command-level model is the testbench's own. It decides what each command
must return (including every INVALID rule), which memories a RUN tests, the
order in which a group must start them, and the completion record, the RESULT
registers and the DIAG records that follow. The reference memory of the models
package (``ref_memory``) predicts what every read returns from a faulty memory.

Memory agents
~~~~~~~~~~~~~

Each memory has an agent that samples its ports just before every rising edge
of ``clk``. The agent holds a functional master, a copy of the reference memory
that sees every access reaching the memory, and the expected operation stream of
the job under test.

Outside test mode the agent checks that the memory port equals the functional
port, and it checks every functional read against the reference memory. In
test mode it compares each operation with the next operation of the algorithm
(read or write, address and write data), and that the idle cycles in front of
the first operation after pause elements equal their lengths by the
specification's rule. It compares the read data that the collar samples at the
read's latency with the reference memory. It then
computes the fail map (expected XOR read, masked to the width) and adds every
failing read to the model log of its group, which the scoreboard compares with
DIAG and RESULT.

The functional master has these modes.

============ ==================================================================
Mode         Behaviour
============ ==================================================================
idle         No requests
random       Requests at a given rate to a few hot addresses, writing an
             address before it first reads it
hold         A request in every cycle, so that the collar can never enter test
             mode and refuses
busy only    Raises a request only while ``func_busy`` is high, so that the
             request waits for the end of the test
============ ==================================================================

Every request is held while ``func_busy`` is high, as the specification
requires.

Scoreboard
~~~~~~~~~~

Records are read by a background reader, through APB (``IRQ_STATUS`` bit 0,
then ``RES_LO`` and ``RES_HI``) or through the JTAG ``RESULT`` register. Tests
stop the reader to build backpressure. The scoreboard matches each completion
with the oldest outstanding command, except that STATUS records may come at any
time after their push and an ABORT completion may come ahead of commands that
were queued before it. Commands queued before an ABORT must then complete as
ABORTED.

The power monitor adds the weight of every memory whose ``func_busy`` is high,
taken when its job started, and compares the sum with the budget of the running
RUN in every cycle.

Aborts
~~~~~~

The model predicts the completion of the RUN that an ABORT stops from what each
of its memories did before the ABORT was pushed:

=============================================== ==============================
Memory                                          Counts as, and its outcome
=============================================== ==============================
Its job ended at least 2 x ``TIMEOUT`` cycles   Tested (and failed if a read
before the ABORT                                failed), pass or fail
Its job was in test mode at the ABORT, or       In no field, aborted
entered test mode after it
It never entered test mode                      Not tested, aborted
=============================================== ==============================

The specification lets two cases count either way, and the ports do not show
which applies. A job whose collar returned to functional mode less than
2 x ``TIMEOUT`` cycles (400 in the small build) before the ABORT may still have
its result on the ring, so it counts as tested or in no field. A job that had
left for its group counts in no field even when its collar never entered test
mode, so the next job of a group that had no memory in test mode at the ABORT
counts as not tested or in no field. The payload must lie in the range that
these cases allow, which is a single value when neither occurs, and a RUN whose
jobs had all ended must not complete as ABORTED. The RESULT outcome of every
memory whose class is certain is compared.

The border tests (``top_abort_border`` and the tests of that section of the
test plan) also watch, without driving them, the scheduler's down and up ports
(``ring_bus`` in ``nmb_top``), its stop lines, the queue level that the host
gives the scheduler, and the APB command pushes. The abort cycle is the cycle
after the ABORT push, or the cycle after the one in which ``fault`` rises, and
the stop lines must rise in the cycle after it. The model then counts each
memory exactly:

=============================================== ==============================
Memory                                          Counts as, and its outcome
=============================================== ==============================
The scheduler took its result before the abort  Tested, pass or fail
cycle
Its job was handed to the link up to and        In no field, aborted
including the abort cycle, and the scheduler
took no result before that cycle
Its job was never handed over                   Not tested, aborted
=============================================== ==============================

The monitor reads the memory of a job and of a result from the low bits of
``dn_payload`` and ``up_payload``, as ``job_t`` and ``jres_t`` of ``nmb_pkg``.
A job handed over after the abort cycle is an error. The JTAG push of a RUN
enters the queue in the cycle before the queue level rises, and a JTAG ABORT
is pushed two cycles before its stop lines. A RUN that entered the queue in or
before the ABORT's push cycle must complete as ABORTED after the ABORT
completion, and every later one must run. Link frames for
``top_protocol_error`` are copies of frames seen on the ring with a field
changed and new check beats, written into an empty slot by forcing the ring
hop. The link checkers' ``a_protocol`` stays on in that test, because it
requires only that a protocol error follows a frame that passed its check in
its group's current epoch, and every forged frame is such a frame.

``top_result_border`` aims ABORT at the scheduler's take of a failing job's
result, from 3 cycles before to 3 cycles after it, in each group. The ring's
slots move the take against the RUN's push, so the test first measures the
cycles from the result frame leaving its node to the take and then aims from
that frame. The other memories of the group are over the budget, so the RUN
always has memories that count as not tested. The test then sweeps a RUN of
the failing memory alone, which has nothing left to do once its result is
taken, so ABORT meets the RUN's completion record. For both RUNs it also aims
the abort cycle at one cycle before, in and after the cycle in which the
scheduler offers that record to the host, which the testbench watches at the
scheduler's record port.

A RUN keeps its own code under ABORT only when its completion record was
ready by the abort cycle, because until then it is the running command. The
testbench takes the first cycle in which the scheduler's own record port
offers the record, where the record can still wait behind STATUS records or
for room. A RUN whose last result was taken before the abort cycle and whose
record is ready later completes ABORTED and counts that job as tested. The specification gives no time from the last result's take to the
record, so when every result was taken before the abort cycle the model
accepts either code, each checked against the cycle of the record's offer.

Every command removed from the queue by ABORT must complete as ABORTED with a
zero payload, and the RESULT entries of a removed RUN keep their values. The
entry count of a DIAG stopped by ABORT must equal the
DIAG_ENTRY records written, which must be the first records of the expected
stream. Once one entry was written the log has answered, so the overflow flag
and the fail count must be the log's.

Unreachable groups
~~~~~~~~~~~~~~~~~~

``top_link_errors`` drops every acknowledgement frame of one group in mid-RUN
at the ring hop signals and polls the status word for the group's
``unreachable`` bit. A job result is one frame, so the centre takes the result
of the job that was open at the drops at its first send, and the group gives it
up after nine sends, ``TIMEOUT`` cycles apart. The bit must therefore rise
between 8 x ``TIMEOUT`` and 9 x ``TIMEOUT`` + 2 x ``LAP`` + 64 cycles after
that job ended. The RUN must complete with NOT_TESTED and no failed memory.
Every memory of the other groups is tested, and a memory of the lost group is
tested when its job ended at least 2 x ``TIMEOUT`` cycles before the bit rose
and not tested when its job ended after the bit rose or never ran. The RESULT
outcomes (pass or not tested) are compared, and the bit must still be set after
the RUN. The next RUN must reach the group again and clear the bit.

Pauses and JTAG pushes
~~~~~~~~~~~~~~~~~~~~~~

``top_pause_length`` runs user algorithms with pauses in the middle, two in a
row, at the start and at the end, on a memory of read latency 1 and one of
latency 3, with pause lengths 0 to 3 and two backgrounds. It records the cycle
of every test operation at the memory port and compares the idle gaps with the
gaps that the model's operation stream gives. A pause that ends the last
background leaves no operation behind it, so the test compares the cycles from
the last operation to the fall of ``func_busy`` with those of the same memory
after an algorithm without the closing pause. The difference must equal the
closing pauses' lengths. The last element before the closing pause only writes,
so no read holds up the exit. The test then resets ``clk`` alone and checks
that the microcode reads zero and that RUN and INFIELD with a user algorithm
complete with INVALID.

``top_jtag_back_to_back`` shifts twelve whole commands into ``CMD`` with the
shortest TAP path between them (Update-DR, Select-DR, Capture-DR, 64 cycles in
Shift-DR, Exit1-DR, Update-DR), three times at 50 MHz and a random phase of
``clk``. The commands are RUNs, CONFIG writes and STATUS, and every one of them
must complete as the model predicts, with the CONFIG values read back at the
end. It then pushes STATUS by 4-bit scans, eight TCK cycles apart, the
specification's minimum, at 50 MHz and 62.5 MHz. After each batch the capture
of ``CMD`` must show the last push accepted and ``jtag_overflow`` clear. A
monitor counts the TCK cycles until the crossing is idle after each push,
which must not exceed the 6 cycles that the interface specification gives
under Host implementation notes, The JTAG crossing.
Last, the test leaves the TAP in Update-DR with a CONFIG word, resets ``clk``
alone and gives the push edge during the reset or 0.5 to 7.5 cycles after the
edge that releases ``rst_n``. The units leave reset three edges after that
edge, so a push edge up to 3.5 cycles after it comes in the reset or within
one ``clk`` cycle after it. The next capture of ``CMD`` must read not accepted
for those and accepted for the later ones, and the register must show the
CONFIG value only when the push was taken.

``top_jtag_rules`` breaks the rules for the tester. It first shifts a CONFIG
word into ``CMD`` and at once a scan of 1 to 3 bits, so that the two Update-DR
states are 5 to 7 TCK cycles apart, at 50 MHz and 66 MHz. The second word is
STATUS over the captured flags. The CONFIG word must be taken whole and the
second push must either give its one record or read as not accepted at the
next capture of ``CMD`` and give none.

The same test then stands in for a TAP that powers up in Update-DR with
``CMD`` selected and ``trst_n`` high. No port sets the TAP's power-up state,
so the test shifts a word into ``CMD``, stops ``tck`` in Update-DR and then
powers the block up with ``por_n``, with ``trst_n`` kept high. The first
``tck`` edge comes during ``por_n``, during the fuse load after it, or after
the load. The next capture of ``CMD`` must read not accepted for the first and
accepted for the others, and an accepted word must give exactly the completion
record that the model predicts. Six random words, three of them with the RUN
opcode, must each leave every memory word as it was, and a CONFIG word and two
RUN words must run as commands. A crossing request that powers up high cannot
be set from the ports, so that case of the specification is not tested.

Order of STATUS records
~~~~~~~~~~~~~~~~~~~~~~~

A STATUS record may come at any time after its push, except where the
specification fixes its place. ``top_status`` checks that a STATUS pushed
during a RUN is written before the RUN completes, and it stops the reader until
the result FIFO holds 32 records, once behind a DIAG stream and once behind a
RUN stopped by ABORT with two CONFIG words killed, and then pushes STATUS. The
STATUS record must follow the 32 records of the full FIFO with at most one
record in between, the one that was already waiting for room (a DIAG record,
or the stopped RUN's completion), and so it goes ahead of the rest of the DIAG
stream, the ABORT completion and the killed words. Its status word must show
31 records, because it is written as soon as the reader makes room. EVENT
records are matched by memory, because their place among other records is
free.

While a test holds the results unread with nothing else running,
``bypass_path`` in ``dv/models/nmb_ref_pkg.sv`` places every STATUS and ABORT
record exactly: the 32 places of the FIFO, the one written record that waits
for room, and the STATUS and ABORT counts that stop at 255. Each record keeps
the status word of the cycle it was written in, and ``busy`` stays set while
an ABORT completion is counted. ``top_status_flood`` uses it for bursts of
some 300 STATUS, 300 ABORT and a mix of both with JTAG pushes, checks every
drained record and the ``STATUS`` register against it, and ends with a RUN.
Without the hold, the environment fails a test that leaves 255 records of
one kind outstanding, because it cannot tell whether the next one is written.

In-field model
~~~~~~~~~~~~~~

``tb_top_infield.svh`` follows the specification's In-field test section. The
decode time of an INFIELD is not visible at the ports, so the model bounds it
by the push and the completion and narrows the bound with every window it
sees. It checks each group's window times against that range, the memory of
every window (round robin, a refusal only after a functional request held for
the enter wait), the words of every window with the progress of each memory,
the operations of each word (a save read, then the algorithm on the saved word
XOR the polarity), that no two groups are in test mode in one cycle, and that
every window ends within its bound. EVENT records are compared
with merged counts and the fields of the first fail, and the MEMORY fault must
come within 64 cycles of the failing read. A fail whose read data return after
a stop may raise the fault and may give an EVENT record. Once the mode
has ended and its records have been read, a test calls ``close_events``, and
such a fail is no longer awaited. An ABORT pushed through JTAG ends the mode in
the model at its Update-DR, because windows go on while it is shifted in.
After every window, ABORT and
``rst_n``, every word of every memory must equal what the functional side
wrote. Commands pushed while the mode runs, also those queued right behind
INFIELD, must complete with BUSY, INVALID or their usual result as the
specification lists them.

The words of a window are counted at the memory port, one for each address
that the window's operations reach, and a window that was not stopped must end
after whole words. The model predicts their number as the window's operation
count W divided by the operations of one word, rounded down, with no word past
the memory's last word (``window_words`` in ``tb_top_model_pkg``). A window of
algorithm 2 must hold exactly that number. A window of a user algorithm may
hold fewer, but at least one, only where the time rule of the specification
could have ended it (see Where the specification leaves a choice). Each test
prints how many windows were counted and how many of them ended on their time.

A test can tell the model in which cycles a group took its in-field frame.
``infield_late_frame`` reads them at the ring hop into the group's node, where
it also drops the first in-field frames of each group, and allows the frame's
slot and check beats after it. The model then applies the late-frame rule: the
group starts at the first window time first + k x P later than c + 3k + 6,
with memory 0, and opens no window before it. When the decode range and the
frame's cycles leave k open, the memory of the first window decides. The test
also loses the first send and the first acknowledgement of every event frame,
with single bit errors on every hop, and every in-field fail must still be
reported exactly once by the EVENT records, with no group unreachable. A group
whose frame never arrived must open no window, INFIELD must complete with
NOT_TESTED and the group's ``unreachable`` bit must be set until the next
INFIELD tries it again. In the small build the link cannot hold a frame past
the first window time (a microcode copy and the frame, each sent nine times,
take about 3,450 cycles in ``make sim-top_infield_late_frame/1`` against the
start delay of 4,096), so this test sees k = 0 only, and a later start is
checked in ``group_infield``.

The scenarios are ``infield_traffic``, ``infield_edges`` (DR-3),
``infield_abort``, ``infield_reset`` (DR-9), ``infield_bound`` (DR-10),
``infield_events`` (R2-6), ``infield_busy``, ``infield_repair_reset`` (R2-1),
``infield_late_frame``, ``infield_large``, ``infield_large_run`` (RUN alg 2 on
the large build), the random scenario ``random_infield`` and the in-field
safety scenarios ``safety_infield_*``.

Repair and fuse checks
~~~~~~~~~~~~~~~~~~~~~~

The testbench samples the repair ports at every rising edge, before the memory
accesses of that edge, and gives them to the reference memory of each agent,
so every read of a repaired memory is predicted with its spares. A repair port
may change only while REPAIR SOFT, FUSE LOAD or the load after ``por_n`` runs,
and never while its memory is in test mode. It is compared with the model's
collar register at the start of every job, after every repair command, after
the power-up load and after ``rst_n``. The agents collect the distinct fail
points of every job and give them to the model when the job's last read has
been checked.

``repair_ready`` must be high and ``repair_error`` must equal the model's load
outcome, except while a repair command runs and until ``repair_ready`` rises
after a reset. ``rst_n`` alone makes the model rebuild its image from the
collars, and the repair ports must not change and no fuse may be accessed.

ANALYZE and REPAIR SOFT records are compared with the model when the command
completes, and so are their completion payloads.

The re-test tests (``test_retest.svh``) also compare what the scenario is
built for without the model. Each pushes its command words as fixed values,
checks every completion record, the VERDICT records and the repair port of
the spares that ANALYZE reported, and records the operations of the memories
under test during REPAIR SOFT, to check the number of re-test jobs, the first
write of each job and the cycles around its pauses. ``retest_start`` and
``retest_pause`` repeat an alg 3 setting from its own start and a 9N March
setting with its own pause, and ``retest_pause_register`` a 9N March setting
whose pause came from the ``PAUSE`` register, which is written again before
REPAIR SOFT. ``retest_slots`` fills both slots of two memories,
``retest_lost`` merges a setting into its slot and then loses one, and
``retest_shift`` shifts a memory that has only a transparent setting.
``retest_ucode`` writes the microcode between the failing RUN of alg 3 and
REPAIR SOFT, and then runs the same input with no write.
``retest_ucode_unterminated`` drops the last flag of the failing code before
REPAIR SOFT. ``retest_ucode_slots`` writes an entry with the value it holds,
then fills slots after the write and merges a failing job into the stale
slot. ``retest_ucode_march`` writes an entry outside the code by CONFIG while
two memories also hold March C, one of them with a bad spare row, and
``retest_ucode_kept`` makes writes that are refused (during a RUN, INFIELD
and REPAIR SOFT), removed by ABORT or BUSY during INFIELD, and one while no
slot of alg 3 is used. These tests also compare the model's stale and lost
marks with the scenario. After FUSE PROGRAM the
segment is compared word by word with the model, and the pulse list must show
the header first with bit 15 after its count bits, the words in address order,
only bits that are ones, and the commit bits last. After FUSE LOAD the payload
and ``FUSE_STATUS`` are compared with the model. The model predicts these
commands from the state in which they are pushed, so a test pushes them with
no other command outstanding.

The repair checks are on in a test that sets ``env.repair_built``, as the task
``repair_setup`` of the repair tests does, and the in-field model is on in a
test that sets ``env.infield_built``, as ``infield_setup`` does. With either
flag clear the model expects NOT_AVAILABLE for those commands, a code that the
specification reserves and the design never gives, so a test that pushes
ANALYZE, REPAIR SOFT, a fuse command or INFIELD must set the flag.

Checkers under injected faults
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bound checkers of ``dv/sva`` run in every top-level test, also while a
safety test forces a fault. A forced fault can break an assertion that exists
to catch exactly that fault, so the checker instance has a bit that excuses
that assertion alone. The bit is read in the assertion's ``disable iff``, and
the test sets it by hierarchical reference when it injects the fault and
clears it when the fault has been handled. Every other assertion of that
instance, and every assertion of the other instances, stays on. The tests do
not use ``$assertoff``, because Verilator turns every assertion off with it,
not just the one named.

=========================== ================================= ===========================
Bit                         Assertions excused                Set by
=========================== ================================= ===========================
``excuse_check_all_ones``   ``a_check_all_ones`` of one       ``top_safety_check_missed``,
(``nmb_collar_chk``)        collar, while its comparator is   ``top_safety_infield_check``
                            held at zero
``excuse_op_each_cycle``    ``a_op_each_cycle`` of both       ``top_safety_watchdog``
(``nmb_march_chk``)         engines of group 0, while their
                            element sequencers are stalled
``excuse_inflight``         ``a_inflight_low`` and            ``top_safety_infield_engine``,
(``nmb_march_chk``)         ``a_inflight_high`` of the second ``top_safety_infield_memory``
                            engine of one group, from the
                            flip of its reads in flight until
                            the mode has ended
=========================== ================================= ===========================

``top_safety_infield_watchdog`` stalls both engines of a group too, but it
excuses nothing, because ``a_op_each_cycle`` leaves out transparent elements.
The other safety tests and ``top_protocol_error`` excuse nothing.

``top_safety_watchdog`` shows that the excuse leaves the rest of the checker
on. Each engine checker counts the passes of ``a_plan_issue`` (``plan_checks``),
which holds in every cycle out of reset, and the test requires one pass for
every excused cycle but the last, whose pass can come after the test reads the
count. At the end of every test, ``finish`` fails the test when any excuse bit
is still set.

Resets
~~~~~~

The testbench keeps its own copy of the reset tree that the interface
specification gives under Resets: ``rst_n`` and ``por_n`` pass two flops each
(``RESET_DELAY`` in ``tb_top.sv``), and the outputs of the second flops mark
the edges at which the units are in reset. The model loses every command at
the first of those edges, and every check that depends on the reset uses
them, never ``rst_n`` as sampled: ``pready`` low, a functional request that
may or may not reach the memory, and the fault and ``repair_ready`` checks,
which resume at the second edge out of reset. A test that starts an access in
the first cycle after a reset waits ``RESET_DELAY`` edges after it releases
the reset input.

After ``rst_n`` alone the model rebuilds its repair image from the collars.
When ``rst_n`` stopped REPAIR SOFT, a collar may hold the allocation of before
the command or the one that the shift carried, because the specification gives
no cycle for the update. The model takes whichever of the two the repair port
shows, and any other value fails. After ``por_n`` alone the repair ports
clear, the model loads its image from the fuse contents, and when
``repair_ready`` rises every port must equal it. A repair that ``por_n``
clears or the load restores moves words between a spare and the memory's own
cells, whose contents no write of the test defined. The reference memory takes
those words from the SRAM model, and the functional shadows and the in-field
contents drop them. The word that a transparent test holds at ``por_n`` keeps
its last write, so the in-field contents drop it too.

``top_reset_traffic`` pulses ``rst_n`` and ``por_n`` in turn, each for 2 to 6
cycles. It places ten pulses at random points of a RUN of every group, ten
around a JTAG push of a RUN whose Update-DR edge comes from 12 ``clk`` cycles
before the fall of the reset input to the last cycle of the reset, six in
REPAIR SOFT of a row in a fresh memory, and ten at random points of an
in-field window. The pulses in REPAIR SOFT fall from its push to 4 cycles
after the change of the repair port, which a REPAIR SOFT without a reset
measures first. After every pulse the ``fault`` output and ``FAULT`` must be
clear, and a RUN of one memory of at most 512 words must pass. A memory whose
collar lost its repair is repaired again first. After an in-field window the
RUN is transparent, and every memory must hold its functional contents. The
RUN pushed by JTAG is lost with the queue or dropped, so it must give no
record.

``top_reset_edges`` resets for 6 cycles while a RUN of every group runs with
functional traffic. An APB access, a read of ``ID`` or a write of ``CMD_HI``
that pushes STATUS, has its setup phase sampled at one of the edges from two
before to three after the first edge that samples the reset input high, or at
one of the two edges after the first edge that samples it low. Memories 1, 8
and 13 each place one functional request in the same cycle. Every case runs
for ``rst_n`` and for ``por_n``. The transfer must complete at the edge after
its setup edge, but not before the third edge after the first edge that
samples the input high. The units leave reset at the second, and a transfer
whose access phase is under way then takes one more wait state. In the first
cycle after the reset the three functional requests must reach their memories,
and a pushed STATUS must give exactly one record.

``top_reset_jtag_pending`` pushes a CONFIG word by JTAG while ``rst_n`` is
low, at TCK of 66.6, 50, 40 and 25 MHz and at random phases of ``clk``. In
half of the trials a capture of ``CMD`` while ``rst_n`` is still low must read
the push as pending, and the push of that scan is dropped. ``rst_n`` is then
released 2 to 40 ``clk`` cycles after the push while TCK runs in
Run-Test/Idle, and the capture of ``CMD`` on the fifth rising TCK edge after
``rst_n`` rises must read not accepted and not pending. The STATUS pushed by
that scan must be taken, and ``PAUSE`` must keep its reset value.

Running a test
~~~~~~~~~~~~~~

You run a registered test with ``make test-top_<scenario>``, which runs it in
the simulator and in Verilator on the seeds listed in ``dv/top/test.mk``.
``make sim-top_<scenario>/<seed>`` and ``make vl-top_<scenario>/<seed>`` run
one seed in one simulator. Every test prints its steps as it goes and ends
with ``PASS: <scenario>`` or with ``FAIL`` and a nonzero exit status. A test
stops after 20 errors.

A known issue is marked per run, by test, simulator and seed, with its reason
as the value: ``NAME_KNOWN_ISSUE_sim_2`` marks seed 2 in the simulator, and
``NAME_KNOWN_ISSUE_vl_SEED`` marks a Verilator run. No run is marked today. Make
reports a failure of a marked run with its reason and does not count it, while
every other run of the test fails ``make test`` as usual. ``make coverage``
requires the coverage file of every Verilator run that is not marked, and
uses the file of a marked run only when it exists. Each marking is also listed
with its reason under Known issues in the README.

The five tests of the large build (``top_keyon``, ``top_fuse_retire``,
``top_infield_large``, ``top_infield_large_run`` and ``top_sig_groups_large``)
and the eight campaign
parts (``top_campaign_0``, ``_32``, ``_63`` and ``_94``, and
``top_sig_campaign_0``, ``_32``, ``_63`` and ``_94``) run in the simulator
alone, because Verilator takes over 20 minutes to compile the large build and
the campaign build, far longer than the simulator takes to run them. Every
other top-level test runs in both, and its Verilator run writes the coverage
file that ``make coverage`` merges.

``top_keyon`` issues the key-on command of the requirements (RUN groups=0xFF
alg=0 bg=ALL budget=24) to the large build in light mode. The testbench then
follows test mode and the drawn power of every memory and compares the drawn
power with the budget in every cycle, but it does not check the memory
operations, which the small-build tests cover. The run takes about 1.6 million
cycles (``make test-top_keyon``), because memory 0 (16K words) alone needs
10 x 16,384 x 9 = 1.47 million. It is the longest run of ``make test`` (see
Build and run time).

Memories 13, 37 and 90 of the large build have no compare data, so the key-on
test first writes their expected signatures of March C with every background,
each computed by ``predict_signature`` on the fault-free reference memory. The
measurement starts at the RUN, as before. Light mode folds no read, so the
model takes the signature of those three jobs from ``predict_signature`` too
(Signature mode model, below). The RUN must count them as passed, and DIAG of
each must stream exactly that signature.

============================ ==================================================
Plusarg                      Meaning
============================ ==================================================
``+test=<scenario>``         Scenario to run, ``smoke`` by default
``+timeout=<cycles>``        Limit in ``clk`` cycles, 20,000,000 by default
``+first_run=<n>``           Campaign: first RUN number
``+runs=<n>``                Campaign: number of RUNs
``+campaign_seed=<n>``       Campaign: seed of the fault generator, 1 by default
``+light``                   Key-on: follow test mode and the drawn power only,
                             without checking each memory operation
============================ ==================================================

The testbench starts the design from random register values where the simulator
supports it (``+verilator+rand+reset+2`` in Verilator), and the SRAM models stay
quiet about accesses during the power-on reset, when the design's registers are
still random.

Signature mode model
~~~~~~~~~~~~~~~~~~~~

The command-level model follows the specification's Signature mode section
with a MISR of its own in ``tb_top_model_pkg``. ``signature_fold`` multiplies
the signature by x modulo the build's polynomial and adds the read word,
``feedback_terms`` holds the terms below x^MISR_W as the polynomial table gives
them, and the register starts at zero. It does not call the package's fold. A
job runs in signature mode when its memory's compare flag is 0 or its RUN has
the misr bit. The memory agent then folds the reference memory's word of every
test read, scramble included and masked to the width, in the order of the
reads, and adds nothing to the fail log, so the signature never comes from the
design.

================================================ ============================
Prediction                                       Where
================================================ ============================
Expected chunks and keys with their written      ``signature_store``,
flags, as every command pushed so far leaves      ``tb_env.sig_pushed``
them, the keys of alg 3 dropped by a microcode
write, and the INVALID rules of SIGNATURE
The outcome of a signature job: pass, fail or    ``signature_store.outcome``
no expected signature, against the expected
signatures the RUN found at its push
RUN code and counts, RESULT outcome and fail     ``check_run``,
count zero, memories without compare data left   ``check_aborted_run``
untested by alg 2
SIG registers: the flag set by a failing         ``signature_job_ended``,
signature job with its setting, cleared by a     ``compare_job_ended``,
passing one or by a compare job whose setting    ``check_signature_registers``
covers it, for alg 3 only with the microcode
write count of the job that set the flag
SIGNATURE records of DIAG, chunk 0 first, and    ``prepare_diag``
payload bits 22 and 21
VERDICT signature bit, unrepairable count of     ``analyze_completion``,
ANALYZE, and REPAIR SOFT counting a flagged      ``soft_completion``
memory as not repaired with no re-test
INFIELD round robin passing over the memories    ``infield_model.round_robin``
without compare data, which it never enters
================================================ ============================

Commands run in push order, so a SIGNATURE and a microcode write change the
expected signatures when they are pushed, and a RUN takes a copy of them at
its push. ``rst_n`` clears every written flag, last signature and
signature-fail flag. ABORT or a fault leaves the chunk of a SIGNATURE still
outstanding, and the key of a memory whose key has alg 3 behind an
outstanding microcode CONFIG, open until the next SIGNATURE writes it. A
signature job that meets such an open chunk is a testbench error, so a test
writes the chunk again first. A complete signature job of an aborted RUN
leaves the memory's last signature and SIG register open, because the group
may have stored it and the centre may not have taken its result. DIAG then
accepts every chunk of that job's signature or none, never a part, and ANALYZE
and REPAIR SOFT refuse to predict while a flag is open. A flag of alg 3 that
is taken from the register after such a stop has no known write count, so a
compare job that would cover it leaves it open again.

``predict_signature`` gives the signature that a job of a setting will have,
from a copy of the memory's reference memory (``ref_memory.copy``), with or
without its faults. ``sign_run`` writes it by SIGNATURE for every memory that a
RUN will run in signature mode, and ``signed_run_and_check`` then runs the RUN.
The copy's clock does not advance, so a retention fault is not predicted by
it. In light mode the agents follow no operation, so the model takes the
signature of each job from ``predict_signature``, and ``top_keyon`` writes the
expected signatures before its RUN.

The signature tests (``test_signature.svh``) each end with a RUN that passes.
``sig_latency`` runs memories with compare data of every read latency and
several widths by misr, and ``sig_groups`` mixes memories with and without
compare data in group RUNs, with alg 2 leaving the latter untested.
``sig_not_tested`` covers S-1 and the INVALID rules of SIGNATURE,
``sig_element_cost`` S-2 with its TARGET line and the link's retry time of the
build table, ``sig_check_stuck`` S-3 and ``sig_fail_repair`` S-4.
``sig_ucode`` writes the microcode between a failing signature RUN of alg 3
and a compare RUN of its setting, and ``sig_ucode_second_fail`` fails the
same setting again after the write. ``sig_ucode_fresh`` writes it between a
failing signature RUN of March C and its compare RUN, runs a signature RUN of
alg 3 whose key the write dropped, and sets a flag of alg 3 again after a
write and a passing signature RUN.
``sig_abort``, ``sig_reset``, ``sig_unreachable`` and ``sig_infield`` cover
the stops and resets, an unreachable group and INFIELD. ``sig_check_stuck``
forces the group's signature compare by the hierarchical name in the define
``NMB_SIG_COMPARE_PATH`` at the top of the file, and without it the test
fails.

The random tests draw signature work too. ``top_random_commands`` pushes
SIGNATURE words of random chunks and keys, words that break each SIGNATURE
rule, and gives one RUN in four the misr bit. Ahead of most RUNs that put a
memory in signature mode it writes, for each such memory, the model's signature
of the memory as it stands, the fault-free one, one with a bit flipped, all
chunks but the last, or the key of another setting. A chunk or key that a stop
left open is written again with its last value before the next RUN of that
memory. Before ANALYZE, with no command outstanding, the test reads the SIG
register of every memory whose flag a stop left open and takes its value,
because whether the centre took that job's result is free. ``top_random_hosts``
draws SIGNATURE words and RUNs by memory with the misr bit from both hosts, and
puts two signature RUNs in three behind their expected signature. A JTAG
SIGNATURE push that the full queue refuses is undone in the model, and the APB
host pushes no ABORT while the JTAG host shifts in a signature RUN, because
that RUN was drawn on the expected signatures as they stood.

Where the specification leaves a choice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench takes these readings, and a test that depends on them says so.

- In test mode the memory port carries only the operations of the algorithm,
  in order.
- Every ``func_busy`` falls within 256 cycles of an ABORT, and within 512 cycles
  of two ABORTs.
- A job of an unreachable group that ended less than 2 x ``TIMEOUT`` cycles
  before its ``unreachable`` bit rose can count as tested or not tested,
  because its result may still be on the ring.
- The time rule of an in-field window counts cycles from the window time to
  the last operation of a word in the engine, and neither is visible at the
  ports. The model takes the earliest window time that the decode range
  allows and the memory port cycle of the last operation, which can only
  overstate the time. A window of a user algorithm that holds fewer words than
  W gives is accepted when that time is above ``B - 2 x word_ops - 40``
  cycles, so the model predicts the words of such a window exactly only where
  its time cannot run out.
- Functional requests may or may not reach the memory while the ``clk``
  domain is in reset. The agent follows whichever happens.
- The flags of the JTAG ``CMD`` register are read while the next command is
  pushed, because every way out of Shift-DR passes Update-DR.
- Only one port reads results at a time, because a JTAG capture between the APB
  reads of ``RES_LO`` and ``RES_HI`` would split a record.
- Must-repair allocation for the CAM limit takes one line at a time, rows
  first, and a run out of spares on the way is not an overflow.
- Where several allocations repair a job, the design may pick any of them
  whose lines are all needed and that marks the fewest loaded spares
  defective. The repair port lines of disabled spares are not compared.
- In a VERDICT record of REPAIR SOFT, the tested flag is not compared, and
  neither is the analysed flag of a memory that was not repaired.
- The pause length of a failing setting is the one that its job ran, the RUN's
  ``pause`` field or the ``PAUSE`` register when the field is 0.
- A memory whose lost flag is set and whose re-tests of a round all pass
  counts as not run, also after a round whose re-test failed, and it keeps
  its verdict, allocation and failing settings.
- REPAIR SOFT writes the VERDICT records of the analysed memories whose
  signature-fail flag is set in memory order among those of its members.
- The first free word in ``FUSE_STATUS`` is that of the last load or program.
  After a failed load it is not compared, and the last-program-failed bit is
  not compared after an aborted FUSE PROGRAM until the next one ends.

Build and run time
------------------

Verilator builds
~~~~~~~~~~~~~~~~

Every Verilator binary compiles its model at -O1 and its start-up code at -O0
(``VL_CFLAGS`` in the ``Makefile``), unless its ``test.mk`` sets
``NAME_VL_CFLAGS``. At -O0 a run takes three to six times as long and the
build a quarter to a half less, so -O0 pays only for a binary whose runs take
a few seconds in all. The choice was made per binary by the sum of its build and
of the runs of all its tests and seeds, measured with ``make vl-NAME`` for
each of its tests, once with the default ``VL_CFLAGS`` and once with
``VL_CFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0"``, on a shared machine whose load of 10
to 16 on 8 cores makes each figure uncertain by about a fifth:

=============================== ============== ============== ============
Binary                          -O1, CPU s     -O0, CPU s     Choice
                                build + runs   build + runs
=============================== ============== ============== ============
``tb_collar``, small build      145 + 0.5      102 + 3        -O0
``nmb_link_tb``, small build    74 + 2         54 + 7         -O0
``tb_march``, large build       188 + 15       112 + 92       -O1
``nmb_sched_tb``, small build   187 + 5        115 + 23       -O0
``nmb_sched_tb``, large build   194 + 19       117 + 101      -O1
``tb_review_group``             484 + 158      230 + over 600 -O1
=============================== ============== ============== ============

The review figures are for ``review_group`` alone, whose -O0 run was stopped
after 600 s. The other binaries of the collar and link tests, and those of
``misr``, ``rbus_merge``, ``repair``, ``safe_group`` and ``safe_central``, run
for under a second in all, so they take -O0 as well. ``bira`` compiles at -O0 for the
reason given in its ``test.mk``. Every other binary keeps -O1.

Each binary also compiles the same objects of Verilator's run-time library,
about 17 CPU seconds. These go through ccache when it is installed, with its
cache in ``build/vl/ccache``, so only the first build of a run compiles them.
The build of ``nmb_safe_central_tb`` (``make vl-safe_central``) took 25 CPU
seconds with them cached and 44 s without.

Simulator cache
~~~~~~~~~~~~~~~

The simulator keeps the compiled design in ``build/sim_cache``, one folder per
testbench, top and build, shared by all runs of those. The simulator checks
the sources against the cache, recompiles when they differ, and writes a cache
file whole before it replaces the old one. Two runs side by side, one from
an empty cache and one from a cache that a ``top_budget`` run had filled, gave
these CPU times (``make sim-top_registers/1`` and ``make sim-top_status/1``):

=================== ================= =================
Test, seed 1        Empty cache, s    Filled cache, s
=================== ================= =================
``top_registers``   10.6 and 9.5      1.7 and 1.6
``top_status``      44.7              43.9
=================== ================= =================

A short run therefore saves about 8 s, while a run of 20 s or more saves
nothing measurable. Two ``top_budget`` runs from a cache that other tests had
filled even took 62 and 64 s against 58 and 61 s from an empty one, which is
within the noise of the shared machine. Note that a simulator run at one
thread still takes about two cores of CPU time for its wall time. Runs that
start together, such as the four campaign parts, each compile their own.

Large build and the key-on run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the simulator's times on the large build, for the key-on run on an
idle machine with the simulator's default threads, before it was set to one
thread, and for the in-field run on one thread on the shared machine
(``make sim-top_keyon/1`` and ``make sim-top_infield_large/1``):

=================================== ===========================================
Step                                Time
=================================== ===========================================
Compile of the large build          About 10 s, kept in ``build/sim_cache``
``top_keyon`` run                   About 2,000 cycles per second on about 2.4
                                    cores, so about 14 minutes in all
``top_infield_large`` run           121 CPU seconds for 33,165 cycles
=================================== ===========================================

In Verilator the same build took about 6 minutes to translate and 14 minutes of
CPU time to compile at -O1, and the key-on run reached about 1,250 cycles per
second on one core, so the two together took over 45 minutes.

``top_keyon`` takes one simulator thread, like every other run. Most of its
work is done by the simulator's main thread while the others wait, so more
threads cost far more CPU time than they save in wall time. These runs of
``make sim-top_keyon/1`` gave the choice:

- The first 100,000 cycles, two runs side by side at a niceness of -10, took
  188 s of wall time and 168 CPU seconds on one thread, and 174 s and 316 CPU
  seconds on four.
- The whole run took 1,039 s of wall time and 1,434 CPU seconds on one thread
  at a load of about 7, against 1,094 s and 1,602 CPU seconds on four threads
  at -10 and a load of about 10.
- An earlier measurement at the default niceness, 283 CPU seconds for the
  first 150,000 cycles on one thread, had favoured four threads.

``top_keyon`` also runs at a niceness of -10 (``top_keyon_NICE``), so that on
a full machine it goes ahead of every other job. Its run is the longest
chain of ``make -j``, and most of its time is spent in one thread of the
simulator, which no other core can take over. Two runs of the first 80,000
cycles side by side, on the shared machine at a load of about 16, took 236 s
of wall time at -10 and 554 s at the default niceness. The whole run on four
threads took 2,090 s of wall time and 1,963 CPU seconds at -10 with the
machine at a load of 10 to 17, against 1,982 s and 2,111 CPU seconds at the
default niceness in an earlier CI run. A niceness below zero needs root.
Without it, the run goes on at the default niceness after a warning from
``nice``.

In the CI run of version 1.0, on an otherwise idle machine, ``top_keyon``
took 594 s of wall time and 805 CPU seconds, and the whole ``.ci/run`` took
1,296 s.

In version 1.1 the key-on test writes the expected signatures of memories 13,
37 and 90 first. The three walks of ``predict_signature`` took well under a
second of the simulator's time, and their SIGNATURE commands 1,071 cycles
before the RUN. ``make sim-top_keyon/1`` then took 496 s of wall time and 684
CPU seconds, at a load of about 5, for a RUN of 1,621,524 cycles.

Campaign runs
~~~~~~~~~~~~~

Each campaign part runs about 3.8 million cycles, and the signature parts also
walk every job in the model and read every signature back with DIAG. These
are the times of ``make sim-top_campaign_N/1`` and
``make sim-top_sig_campaign_N/1`` in version 1.1 on the shared machine, at a
load of 4 to 7 with up to three runs side by side:

======================= ======= ======= =======
Part                    Faults  Wall, s CPU, s
======================= ======= ======= =======
``top_campaign_0``      512     108     123
``top_campaign_32``     496     109     111
``top_campaign_63``     496     98      110
``top_campaign_94``     496     98      110
``top_sig_campaign_0``  512     117     120
``top_sig_campaign_32`` 496     114     115
``top_sig_campaign_63`` 496     98      106
``top_sig_campaign_94`` 496     98      113
======================= ======= ======= =======

The eight parts take about 15 CPU minutes in all and start with the key-on
run, so on eight cores they end well before it.

Order of the jobs
~~~~~~~~~~~~~~~~~

Make starts prerequisites in their order, so ``make test`` lists the longest
runs first (``FIRST_TESTS`` in the ``Makefile``: ``top_keyon``,
``top_fuse_retire`` and the eight campaign parts), then every Verilator build,
then the review and group tests (``EARLY_TESTS``), and then the rest. The
review and group tests go ahead of the other unit tests because their
Verilator builds and runs are the longest of the unit tests. In the earlier
order the Verilator run of ``review_group`` (249 s) started late and ended
after the key-on run, among the last jobs of the CI run.
