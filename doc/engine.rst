March engine
============

Every group controller has one March engine, ``nmb_march``. It takes one job
at a time, brings the job's collar into test mode, runs the algorithm once for
every selected background and issues one operation per cycle on the forward
bus. It follows the answers on the return bus, forwards every failing read to
the fail log and reports the job result when the collar is back in functional
mode.

The engine has three parts. The job sequencer in ``nmb_march`` talks to the
collar and owns the forward bus register. The element sequencer
``nmb_march_elem`` walks the algorithm and its background loop, reads the
instructions from the ROM ``nmb_march_rom`` or the user microcode store
``nmb_march_ucode``, and counts the operations and pauses of the current
element. The address generator ``nmb_agen`` steps through the addresses of the
current element and holds the first and terminal addresses of the next one.

Ports
-----

``nmb_march`` takes the parameters ``GROUP`` (the group index) and
``GEOM_TABLE``, which defaults to ``nmb_cfg::GEOM``. Memory
``GROUP * COLLARS_PER_GROUP + collar`` of the table is the memory of a job's
collar. Only testbenches set ``GEOM_TABLE``.

================ ======================= ======================================
Port             Type                    Description
================ ======================= ======================================
``clk``          in                      Clock
``rst_n``        in                      Synchronous active-low reset
``job_valid``    in                      A job is offered
``job``          in ``job_t``            The job
``job_ready``    out                     The job is taken at this edge
``res_valid``    out                     The job result is ready, held until
                                         taken
``res``          out ``jres_t``          The job result
``res_ready``    in                      The result is taken at this edge
``stop``         in                      Abort the job, sampled every cycle
``idle``         out                     No collar is held in test mode
``ucode_valid``  in                      Write one microcode entry
``ucode``        in ``ucode_wr_t``       Entry index and instruction
``tbus``         ``nmb_tbus_if.group``   Forward bus, registered
``rbus``         ``nmb_rbus_if.group``   Merged return bus
``fail``         ``nmb_fail_if.engine``  Fail stream and log clear, registered
``bira``         ``nmb_bira_if.engine``  Start, finish and result of the job's
                                         redundancy analysis
``progress``     out                     An operation was issued or a pause
                                         cycle counted, for the watchdog
``check_error``  out                     One-cycle pulse: the comparator check
                                         came back wrong
================ ======================= ======================================

``job_ready`` is high only while the engine is idle, has no result waiting and
``stop`` is low. ``idle`` is high before a job is taken and while its result
waits, so it tells that the job's collar is functional again.

``nmb_agen`` has the same two parameters.

=================== ====================== ====================================
Port                Type                   Description
=================== ====================== ====================================
``clk``, ``rst_n``  in                     Clock and reset
``geom_load``       in                     Take the geometry of ``collar``
``collar``          in ``COLLAR_W``        Collar of the job
``width_mask``      out ``word_t``         Ones over the memory's data width
``next_load``       in                     Prepare the next element
``next_down``       in                     Next element runs down
``next_col_fast``   in                     Next element is column-fast
``next_complement`` in                     Next element uses address
                                           complement
``start``           in                     Begin the prepared element
``advance``         in                     Step to the next address
``addr``            out ``maddr_t``        Address of the current step
``last``            out                    ``addr`` is the element's last
                                           address
=================== ====================== ====================================

Job sequence
------------

A job runs through these steps. The engine waits for each answer before it
issues the next operation, and it accepts an answer only when its tag carries
the job's epoch and its source is the job's collar.

#. The job is checked. It is invalid when its background mask is empty, its
   collar is not in the group, or it is a user algorithm with no entry at or
   after ``start`` that has the last flag. An invalid job ends at once as
   ``JR_INVALID`` without a bus operation.
#. A valid job with ``clear_log`` pulses ``fail.clear`` once.
#. ``TOP_ENTER`` goes to the collar. ``RK_REFUSE`` ends the job as
   ``JR_REFUSED``, and the collar is not touched again.
#. After ``RK_GRANT``, ``TOP_STATUS`` reads the collar's repair state. In the
   cycle after the answer the engine pulses ``bira.start`` with this state as
   ``bira.loaded`` and the job's ``kept`` allocation as ``bira.kept``.
#. ``TOP_CHECK`` tests the collar's comparator. The answer must have ``fail``
   set and a map of ones over exactly the memory's width. Any other answer
   pulses ``check_error``, skips the algorithm and ends the job as
   ``JR_CHECK_ERROR`` after the exit step.
#. The algorithm runs. Every read answered with ``fail`` set is counted and is
   sent on the fail stream in the cycle after its answer, with the collar and
   the address, element and background of its tag.
#. When every element has been issued, the engine waits until every read has
   been answered, then sends ``TOP_EXIT`` and waits for ``RK_EXITED``.
   ``bira.finish`` is pulsed two cycles after the last answer, when the last
   fail has already been on the fail stream.
#. The result is ``JR_FAIL`` when a read failed and ``JR_PASS`` otherwise.
   ``fails`` counts the failing reads and saturates at 65535. ``overflow`` is
   always 0 here, and the group fills it from the log. The result waits for
   ``bira.done`` and then carries ``bira.verdict`` and ``bira.alloc`` in
   ``verdict`` and ``repair``.

A job that ends with any other code does not wait for the analysis. Its
``verdict`` is clean and its ``repair`` is the status read, or zero when the
job ended before it.

Each job takes a new epoch, so answers that a stopped job left behind are
dropped, also when they arrive during the next job on the same collar.

A stop takes effect at the edge where ``stop`` is first seen high. No read or
write is loaded into the bus register at that edge or later, so a read whose
write had not yet left is never followed by its write. Answers still in flight
are dropped. If the collar has granted test mode, ``TOP_EXIT`` is loaded at
the next edge. While the enter request is open, the engine waits for the answer
first and then sends ``TOP_EXIT`` if the answer was a grant. A stop before
``TOP_ENTER`` has left sends nothing. The result is ``JR_ABORTED`` whenever the
stop is seen before the result is ready. A read answered at the stop edge
itself still reaches the fail stream and the count.

Instructions
------------

An instruction (``instr_t``) is one March element. The user microcode store
holds 32 of them in flops, written one per cycle through ``ucode`` at any time.
A reset clears every entry, so no user algorithm is valid after a reset until
you load one.

============== ==============================================================
Field          Meaning
============== ==============================================================
``last``       Last element of the algorithm
``pause``      Pause element: no operations, the other fields are ignored
``order``      ``ORD_DOWN`` runs down. Every other value, ``ORD_EITHER``
               included, runs up
``col_fast``   Column-fast address mode, otherwise row-fast
``complement`` Address complement
``pattern``    Data pattern of every operation of the element
``op_count``   Number of operations minus one
``ops``        Operation j is ``ops[j]``: ``write`` (1) or read (0), and
               ``polarity``
============== ==============================================================

A user algorithm starts at the job's ``start`` entry and ends at the first
entry with the last flag, or at entry 31, which always ends it. An entry
written while its algorithm runs is used if it has not yet been fetched, and
entry 31 then still ends the algorithm, so a job never runs past the store.
Elements are numbered from 0 at the algorithm's first element, pause elements
included, and the number goes into every operation's tag.

ROM
---

The ROM algorithms use the solid pattern and row-fast addressing without
complement. Elements that the references give as either order are stored as
``ORD_EITHER`` and run up.

===== ================================ ==========================================
alg   Algorithm                        Elements 0, 1, ...
===== ================================ ==========================================
0     March C                          either(w0); up(r0,w1); up(r1,w0);
                                       down(r0,w1); down(r1,w0); either(r0)
1     9N March with retention          either(w0); up(r0,w1); up(r1,w0);
                                       down(r0,w1); down(r1,w0); pause;
                                       up(r0,w1); pause; up(r1)
2     Transparent March C              up(r0,w1); up(r1,w0); down(r0,w1);
                                       down(r1,w0); up(r0)
===== ================================ ==========================================

Algorithm 1 is the 9N March test of the reference chapter *Finite State Machine
Based Built In Self Test and Diagnosis* (section Memory BIST, its 9N March test
table). Its retention part is the table's wait, read 0 and write 1, wait,
read 1. Algorithm 2 meets the in-field rule (first operation a read, no pause,
last write with polarity 0). Its word-by-word transparent sequencing belongs to
in-field test, so a job with algorithm 2 runs it element by element as an
ordinary March with ``desc.transparent`` low.

Address orders
--------------

N is the number of valid words, rows x column mux x banks. In row-fast mode the
linear index is ``i = row + rows * (col + mux * bank)``, and in column-fast mode
it is ``i = col + mux * (row + rows * bank)``. Up visits i = 0 to N-1. With
address complement, up visits 0, N-1, 1, N-2 and so on, ending with N/2-1 and
N/2, where N-1-i is the field-by-field mirror ``{banks-1-b, rows-1-r, mux-1-c}``.
Down is the exact reverse of up in every mode. Unused row addresses of a memory
whose rows are not a power of two are never visited.

``nmb_agen`` keeps one counter per field and steps them in the order of the
mode, wrapping at the field's last value. It never divides or multiplies. With
complement it runs a pointer up through one half of the linear order and a
mirror down through the other, and visits the pointer, then the mirror:

============= ================== ===================== ==================
Element       Pointer starts at  Mirror starts at      Ends with pointer
============= ================== ===================== ==================
up            0                  (none)                N-1
down          N-1, counting down (none)                0
up, comp.     0                  N-1                   N/2-1
down, comp.   N/2                N/2-1                 N-1
============= ================== ===================== ==================

N/2-1 and N/2 depend on the mode. For two or four banks they split on the bank.
For one bank they split on the column in row-fast mode, and on the row in
column-fast mode, inside the middle row when the rows are odd. These limits are
constants of every collar of the group, and the job's set is loaded when the
job starts.

Issue timing
------------

The element sequencer reads the next instruction (fetch), decodes it into the
next-element slot while ``nmb_agen`` computes its first, mirror and terminal
addresses (decode), and starts it in the cycle after the current element's last
operation. An element of k operations holds each address for k cycles.

- An element costs exactly N x k cycles at the forward bus. A change of
  element, direction, mode or background costs no cycle.
- The first operation of the algorithm is on the bus two cycles after the edge
  that takes the check answer.
- A pause element lasts the job's pause length, and at least two cycles. The
  count is 24 bits, so any length up to 16,777,215 cycles is exact.
- An operation is on the bus in the cycle after the edge that loads it.
  Results are matched by tag, so the engine does not depend on the collar's
  latency.

The slot refill takes two cycles, which is why a pause shorter than two cycles
is stretched. Every other element is at least 64 operations long.

Verification
------------

The testbench ``dv/unit/march`` runs one engine for every group of the build
and one more on a table of corner geometries (every column mux and bank count,
odd and even rows, up to 1021 rows). It emulates the collars: grants after a
random delay or refuses, answers status and check, returns reads after 1 to 7
cycles with random fail maps, and lets reads of a stopped job come back late,
also inside the next job. A reference model written from this page enumerates
the address orders from the linear index and predicts every operation, its
tag and descriptor, every fail on the fail stream and every job result. The
engine's stream is compared cycle by cycle. The bound checkers
``nmb_march_chk`` and ``nmb_agen_chk`` hold the handshakes and the issue
pipeline.

====================== =========================================================
Test                   Contents
====================== =========================================================
``march``              Small build, seeds 1 to 3
``march_large``        Large build, seeds 4 and 5
``march_pause``        Small build, the 9N March with pauses of 2,000,000 cycles
====================== =========================================================

Each lane runs a job on every memory of its table with a random algorithm and
backgrounds, user algorithms with every order and mode, pauses of 0 to 3
cycles and back-to-back pauses, algorithm 2, a refusal, invalid jobs, wrong
check answers, the last-flag removal at entry 31, stops at random points,
between a read and its write and during the enter wait, a reset in mid-job
followed by a job in the first cycle after it, and random user algorithms of
one to six elements.

On every geometry of both build tables and of the corner table, every element
measured exactly N x k cycles at the forward bus (seeds 1 to 5, both
simulators), so the margin of 8 cycles of the specification is unused here. By
synthesis at the slow corner, the engine meets 533 MHz with a margin of about
115 ps. Its worst path runs from the address pointer through the terminal
compare to the element change.
