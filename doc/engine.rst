March engine
============

Every group controller has one March engine, ``nmb_march``. It takes one job
at a time, brings the job's collar into test mode, runs the algorithm once for
every selected background and issues one operation per cycle on the forward
bus. It follows the answers on the return bus, forwards every failing read to
the fail log and reports the job result when the collar is back in functional
mode.

A job in signature mode runs the same operations and sends every read answer
to the group's signature unit ``nmb_misr`` in place of the fail log (see
Signature jobs).

The engine has four parts. The job sequencer in ``nmb_march`` talks to the
collar and owns the forward bus register. The element sequencer
``nmb_march_elem`` walks the algorithm and its background loop, reads the
instructions from the ROM ``nmb_march_rom`` or the user microcode store
``nmb_march_ucode``, and counts the operations and pauses of the current
element. The address generator ``nmb_agen`` steps through the addresses of the
current element and holds the first and terminal addresses of the next one.
The window timer ``nmb_march_window`` opens the in-field windows and keeps the
progress of every memory of the group.

Ports
-----

``nmb_march`` takes the parameters ``GROUP`` (the group index) and
``GEOM_TABLE``, which defaults to ``nmb_cfg::GEOM``. Memory
``GROUP * COLLARS_PER_GROUP + collar`` of the table is the memory of a job's
collar. Only testbenches set ``GEOM_TABLE``.

=================== ======================= ======================================
Port                Type                    Description
=================== ======================= ======================================
``clk``             in                      Clock
``rst_n``           in                      Synchronous active-low reset
``job_valid``       in                      A job is offered
``job``             in ``job_t``            The job
``job_ready``       out                     The job is taken at this edge
``res_valid``       out                     The job result is ready, held until
                                            taken
``res``             out ``jres_t``          The job result
``res_ready``       in                      The result is taken at this edge
``stop``            in                      Abort the job and end in-field
                                            mode, sampled every cycle
``idle``            out                     No collar is held in test mode
``ucode_valid``     in                      Write one microcode entry
``ucode``           in ``ucode_wr_t``       Entry index and instruction
``infield_valid``   in                      One-cycle pulse: start in-field mode
``infield``         in ``infield_t``        Algorithm, start entry, W, word
                                            operations, period and first
                                            window time
``window_start``    out                     One-cycle pulse: a window opens
``fail_infield``    out                     The fail on ``fail`` in this cycle
                                            comes from a window
``window_lockstep`` out ``window_state_t``  Window timer state, for the
                                            lockstep comparator
``tbus``            ``nmb_tbus_if.group``   Forward bus, registered
``rbus``            ``nmb_rbus_if.group``   Merged return bus
``fail``            ``nmb_fail_if.engine``  Fail stream and log clear, registered
``bira``            ``nmb_bira_if.engine``  Start, finish and result of the job's
                                            redundancy analysis
``sig``             ``nmb_sig_if.engine``   Start, folds, finish and abort of a
                                            signature job, its outcome and the
                                            compare check error
``give_up``         in                      One-cycle pulse from the watchdog:
                                            leave the current wait
``progress``        out                     An operation was issued or a pause
                                            cycle counted, for the watchdog
``check_error``     out                     One-cycle pulse: the comparator check
                                            came back wrong
``lockstep``        out ``engine_state_t``  Job step, epoch and reads in flight,
                                            for the lockstep comparator
=================== ======================= ======================================

``job_ready`` is high only while the engine is idle, has no result waiting,
in-field mode is off and ``stop`` is low. ``idle`` is high before a job is
taken and while its result waits, so it tells that the job's collar is
functional again.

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
``resume``          in                     An up element without complement
                                           starts at ``resume_addr``
``resume_addr``     in ``maddr_t``         First word of a window's walk
``start``           in                     Begin the prepared element
``advance``         in                     Step to the next address
``addr``            out ``maddr_t``        Address of the current step
``last``            out                    ``addr`` is the element's last
                                           address
``last_next``       out                    ``last`` of the next cycle, for the
                                           element sequencer's decisions
=================== ====================== ====================================

Job sequence
------------

A job runs through these steps. The engine waits for the answer to the enter
request, the status read and the check before it issues the next operation,
and it accepts an answer only when its tag carries the job's epoch and its
source is the job's collar.

#. The job is checked. It is invalid when its background mask is empty (except
   with algorithm 2, which ignores the mask), it is a signature job with
   algorithm 2, its collar is not in the group, or it is a user algorithm with
   no entry at or after ``start`` that has the last flag. An invalid job ends
   at once as ``JR_INVALID`` without a bus operation.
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
   ``bira.finish`` is pulsed in the cycle after this wait ends, which is two
   cycles after the last answer when the algorithm ends with a read, so the
   last fail has already been on the fail stream.
#. An ``RK_EXITED`` answer with ``fail`` set means that the collar left test
   mode during the job, so the reads after that point never reached the
   memory. The job then ends as ``JR_ABORTED``, whatever else it found.
#. Otherwise the result is ``JR_FAIL`` when a read failed and ``JR_PASS``
   when none did.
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
are dropped. If the collar has granted test mode, ``TOP_EXIT`` is loaded at the
next edge. While the enter request is open, the engine waits for the answer
first and then sends ``TOP_EXIT`` if the answer was a grant. A stop before
``TOP_ENTER`` has left sends nothing. The result is ``JR_ABORTED`` whenever the
stop is seen before the job reaches its last step (``S_DONE``), in which its
result waits to be taken. A stop in ``S_DONE`` leaves the result as it is. A
read answered at the stop edge itself still reaches the fail stream and the
count.

A give-up from the watchdog (see Watchdog under Safety unit) ends the exit
wait at once. In every other step after the setup it takes the engine to the
exit step, which sends ``TOP_EXIT`` also while an enter answer is still open,
and the engine then waits for the exit answer. The job ends as
``JR_ABORTED``.

Signature jobs
--------------

A job with ``signature`` set runs the steps above with the same operations,
pauses and timing, so the element cost is unchanged. Every operation of the
job carries ``desc.signature``, and the collar answers each read with the read
word, masked to the memory's width, in place of the fail map. The engine
drives ``sig`` as follows, every output from a register:

================ =============================================================
Signal           Driven
================ =============================================================
``start``        One cycle after the setup step of a valid job, with
                 ``collar`` and ``key`` (the job's algorithm, its ``start``
                 for algorithm 3 and zero otherwise, and its background mask)
``fold``         In the cycle after each ``RK_READ`` answer of the job, in
                 return order, with the answer in ``answer``
``finish``       Once, in the cycle after the last fold at the earliest, when
                 the drain step has seen every read answered
``abort``        Once, when the job ends in any other way than its result:
                 a stop or a give-up at any step up to the result being taken,
                 a refusal, a collar check error, an exit answer with ``fail``
                 set, or ``check_error``
================ =============================================================

No fold is sent in the cycle of an abort, and ``finish`` and ``abort`` never
share a cycle. Read answers of a signature job never reach the fail stream
and are not counted in ``fails``, so the log and the analysis see nothing.
The analysis still runs from the status read and gives the verdict of a clean
job.

The engine takes ``outcome`` at the ``done`` pulse and offers the result two
cycles later, so that a ``check_error`` from the safety unit, which comes at
most one cycle after ``done``, reaches the result first. The result carries
``signature`` set, ``fails`` zero and the code by this order: ``JR_ABORTED``,
``JR_INVALID``, ``JR_REFUSED``, ``JR_CHECK_ERROR`` (the collar's check or
``check_error``), then the outcome (``JR_PASS``, ``JR_FAIL`` or
``JR_NO_SIGNATURE``). ``JR_NO_SIGNATURE`` waits for the analysis like pass
and fail, and the scheduler ignores the verdict and repair of a signature job.

A stop while the engine waits for ``done`` makes the result ``JR_ABORTED``. A
stop while the result is already offered leaves the result as it is, and the
abort still clears the memory's last signature, because the link drops a
result during a stop.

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
``pause``      Pause element: no operations, and every other field except
               ``last`` is ignored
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
last write with polarity 0) and always runs as a transparent pass.

Transparent pass
----------------

A job with algorithm 2 tests the memory word by word. The words are taken in
increasing linear index of the row-fast order (the up order below), and every
operation of the algorithm is applied to one word before the next word starts.
On one word algorithm 2 gives these operations:

====== ======= ========== ======== ========== =============
Step   Element Operation  Bus      Polarity   Compared
====== ======= ========== ======== ========== =============
1      0       0          SAVE     0          no
2      0       1          WRITE    1
3      1       0          READ     1          yes
4      1       1          WRITE    0
5      2       0          READ     0          yes
6      2       1          WRITE    1
7      3       0          READ     1          yes
8      3       1          WRITE    0
9      4       0          READ     0          yes
====== ======= ========== ======== ========== =============

The first operation of every word goes out as ``TOP_SAVE``, and every other
operation as ``TOP_READ`` or ``TOP_WRITE`` with ``desc.transparent`` set, so
the collar takes the data from its save register. The elements' order, address
mode and pattern and the job's background mask are ignored. Every operation
carries pattern solid and background 0 in its descriptor and tag, and the
element and operation index of the algorithm.

The engine holds the first write after a save read until ``RK_SAVED`` of the
job's epoch has arrived, and loads it at the edge after the one that takes the
answer. Reads are not held. Other operations of a word follow each other in
consecutive cycles, except that an element of one operation costs two cycles,
so a word of algorithm 2 takes ten cycles plus the save wait. The answer to a
save read never counts as a fail, and the save read is not counted among the
reads in flight.

A stop between a save read and its write issues no write, and the exit step
lets the collar write back a word left inverted.

In-field windows
----------------

In-field mode starts with ``infield_valid`` and ends with ``stop`` or
``rst_n``. Its timer, memory pointer and progress sit in
``nmb_march_window``, inside each engine copy, so both copies and the lockstep
comparator see them.

The timer is the specification's time base: a 32-bit count that is zero in the
first cycle after ``rst_n``. It compares the count with the next window time in
a register stage, and precomputes the following time (next plus the period) in
two more, the low 16 bits and then the high 16 bits with their carry, so no
compare or add is chained with a second one. A window time T is seen in cycle
T+1, which is also the cycle in which the next time moves on by one period. A
new frame first steps past the window times that it has missed, one period
every three cycles, by the rule of Window times in the specification, so a
late frame never races the count.

If the engine is idle at T+1, it opens a window on the memory under the
pointer. The pointer goes round robin over the memories of the group with
compare data (``compare`` set in the geometry table), starting from the first
of them at the start of the mode, so a window never enters a memory without
compare data. A window runs the job steps without the log clear, the status
read and the redundancy analysis:

#. ``TOP_ENTER``. A refusal ends the window.
#. ``TOP_CHECK``, judged as at a job start.
#. Transparent words of the window's algorithm (2, or a user algorithm from
   its ``start`` entry), in the word order of a transparent pass. The walk
   begins at the memory's saved progress through ``resume``, which costs no
   cycle.
#. The wait for the last read, then ``TOP_EXIT`` and ``RK_EXITED``.

After the exit answer (or the refusal) the engine saves the progress and moves
the pointer on, also when the exit answer has ``fail`` set, in one cycle of
``S_DONE``, then returns to idle. No job result is offered. Every failing read
goes to the fail stream with ``fail_infield`` set, which the group uses for
the event store and the MEMORY fault and to keep the fail from the redundancy
analysis.

Every word takes its operations (the frame's word operations) from the
window's count W. At the last operation of a word the engine starts another
only if the remaining count covers one more word and the cycles since the
window time are at most ``B - 2 x word_ops - 40`` (B the window bound). The
cycles are counted in the cycle in which the engine issues that last
operation, which is the cycle before it is on the forward bus. Without the
cycle test and the end of the memory, a window therefore holds W / word_ops
words, rounded down, whatever the length of the word.

The element sequencer takes the decision a cycle ahead (see Issue timing),
which for a word of one operation is the cycle before its save read. The timer
therefore charges a word's operations at its last operation, not at its save
read. Beside the count it keeps two flags, which tell that the count covers the
current word and one more, and the current word and two more. A charge shifts
the second flag into the first and loads the second from a compare of the count
with four words, so no decision waits for a compare on the new count. The
window start loads both flags from compares precomputed from the settings. The
cycle test is a registered compare against a limit precomputed from the
settings too. The progress saved is the address generator's next word, or word
0 when the last word of the memory was tested.

The longest windows of ``make test-group_infield`` (small build, group 0,
latencies 1 to 3, seeds 1 and 2, both simulators), from the window time to
``func_busy`` falling:

=============================== ======== ================ ==============
Algorithm                       W        Longest window   Window bound
=============================== ======== ================ ==============
2, one word per window          9        70 cycles        105 cycles
2, 28 words per window          260      603 cycles       1364 cycles
2, 66 words per window          600      1359 cycles      3064 cycles
User, 5 operations a word       50       200 cycles       314 cycles
User, r0 w0 (cycle rule binds)  200      1030 cycles      1064 cycles
User, r0 w1 w0, one word        3        54 cycles        75 cycles
User, r0, 1023 words            1023     2072 cycles      5175 cycles
User, r0 w0 (cycle rule binds)  1023     5147 cycles      5175 cycles
User, r0 w1 w0, 341 words       1023     4806 cycles      5175 cycles
User, r0 w1 r1 w0, 255 words    1023     3864 cycles      5175 cycles
=============================== ======== ================ ==============

``make formal`` also checks the bound for a window of 9 operations, of
algorithm 2 and of words of one read, on 64-word memories with every enter
delay and read latency, bounded to the first 120 cycles (see In-field window
bound under Formal proofs).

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
- A pause element lasts the job's pause length, and at least two cycles,
  wherever it stands. The count is 24 bits, so any length up to 16,777,215
  cycles is exact.
- An operation is on the bus in the cycle after the edge that loads it.
  Results are matched by tag, so the engine does not depend on the collar's
  latency.

The slot refill takes two cycles, which is why a pause shorter than two cycles
is stretched. A pause that ends the job finds the end marker in the slot at
once, so its counter is loaded with at least two to give it the same length.
Every other element is at least 64 operations long.

The address generator's last flag returns through the element sequencer into
the generator's own start and step enables. To keep that loop off the clock,
the sequencer takes its decisions for a cycle (issue, hold a write for the save
answer, take the next element, start or step the generator) one cycle ahead,
from the next state of the element, the slot, the last flag and the window's
word test, and registers them. The generator's enables are then these flops
gated by the run condition alone, and its last flag and the pointer and mirror
step enables are flops too. The mirror's next address is stepped a cycle early,
because the mirror never steps in two consecutive cycles, so that its step is
only a select. This adds no cycle to any element.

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
engine's stream is compared cycle by cycle. For a transparent pass the
testbench checks that no write leaves before the save answer, that the write
follows it within two cycles and that other operations follow each other
within two cycles. The bound checkers ``nmb_march_chk`` and ``nmb_agen_chk``
hold the handshakes, the issue pipeline and the write after a save read, and
check in every cycle that the registered decisions and step enables equal
those of the current state.

Signature jobs of the lanes go to an emulated signature unit that answers
the finish with a planned outcome after 1 to 30 cycles. The testbench checks
``desc.signature`` on every operation, each fold against the read answer it
follows, the key, a single finish after the last fold or a single abort, and
that nothing reaches the fail stream.

====================== =========================================================
Test                   Contents
====================== =========================================================
``march``              Small build, seeds 1 to 3
``march_large``        Large build, seeds 4 and 5
``march_pause``        Small build, the 9N March with pauses of 2,000,000 cycles
``group_infield``      Small build, group 0 with its collars and memory models,
                       in-field windows, seeds 1 and 2
``group``              Small build, group 0 with its collars, memory models and
                       signature unit, compare and signature jobs, seeds 1
                       and 2
====================== =========================================================

Each lane runs a job on every memory of its table with a random algorithm and
backgrounds, user algorithms with every order and mode, pauses of 0 to 3
cycles and back-to-back pauses, algorithm 2, a refusal, invalid jobs, wrong
check answers, the last-flag removal at entry 31, stops at random points,
between a read and its write and during the enter wait, transparent passes
(also stopped at random and between a save read and its write), a reset in
mid-job followed by a job in the first cycle after it, and random user
algorithms of one to six elements. Its signature jobs cover every outcome,
stops while folding, between a read and its write, before the outcome and
while the result waits, a refusal, a collar check error, a compare check
error and an invalid job.

``group`` runs signature jobs at read latencies 1 to 3 and on memory 5, which
has no compare data. The expected signature is the testbench's own fold
(``misr_fold``) of the reads of a fault-free copy of the memory model, written
by chunk writes with its key. It checks pass, fail with one stuck bit, no
expected signature (a chunk missing, a key of another algorithm or background
mask, an algorithm 3 key cleared by a microcode write, and a key written again
after it), stops early in the job, while it folds and in every cycle from the
finish to the taken result, a signature compare whose difference is held at
zero (CHECK_MISSED and ``JR_CHECK_ERROR``), and a chunk write for another
memory during a job. After every job it fetches each chunk of the last
signature and compares it with the fold of the memory with its faults. Its
element cost line is ``TARGET element_cost_signature``, N x k + 0 on seeds 1
and 2. In ``group_infield`` every window sequence passes over memory 5, and a
window that enters it fails the test.

``group_infield`` runs four frames and checks every window against a model of
the specification: rounds over all memories with stuck bits, progress across
windows and a wrap of the smallest memory, refusals and late grants by
functional requests around the window time, a frame late by several periods and
frames just in and just out of time, windows of one word, a stop at points
across a window (contents kept, no window after it), an event count that
saturates while the link takes no event, and two user algorithms, one with
words so short that the cycle rule ends its windows. It then runs user
algorithms of one to four operations a word (r0, r0 w0, r0 r0, r0 w1 w0, r0 w1
then w0, r0 w1 then r1 w0, and r0 then w1 r1 then w0) in windows of one word,
of several words and of the largest W (1023). Last, it holds the event ready
low while memories 4, 6 and 1 fail in that order, memory 1 in its second
window, and checks that the events leave round robin after the offered one
(memory 6 before memory 1). The model predicts the words of every window from
the rule. It takes the cycle of each word's last operation from the forward bus
for the cycle test, so a window that ends early or late by one word is an
error. Each window is compared operation by operation at the memory port,
events against the fails they merge, the MEMORY fault cycles against the fails,
and the log through DIAG reads.

On every geometry of both build tables and of the corner table, every element
measured exactly N x k cycles at the forward bus (seeds 1 to 5, both
simulators), so the margin of 8 cycles of the specification is unused here. By
synthesis at the slow corner (``make synth-unit UNIT=nmb_march``, large
build), the engine with its window timer meets 533 MHz with 361 ps to spare by
the layout estimate and 317 ps at the ideal clock. Its worst path is the
window timer's 32-bit time base. The element sequencer's decisions, which take
the window's next-word test, have 613 ps at the ideal clock, and the address
generator's worst endpoint has 672 ps. In the whole large build
(``make synth-large``) a run before the current RTL had one engine copy's
address generator 11.1 ps short of the ideal clock at ``u_agen.mirror``, on
the path from ``on_mirror`` through the engine's address select into the
mirror step. The engine now decides each element a cycle early and steps the
mirror from that registered decision, and the next run met the ideal clock at
every endpoint of the large build.
