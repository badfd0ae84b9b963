Redundancy analysis
===================

Every group controller has one redundancy analysis unit, ``nmb_bira``. It
watches the fail stream of the job that the engine runs, allocates spare rows
and spare columns while the test runs, and gives the job's verdict and new
allocation shortly after the test ends. The rule it implements is the one of
*Analysis during RUN* in the interface specification. The unit takes the fail
stream ahead of the fail log, so a full log never hides a fail from it. The
group keeps the fails of in-field windows from it.

Two analyses run side by side on the same fails. The job analysis starts from
the spares that the job may still use and decides whether the memory is
repairable, and with which spares. The whole-set analysis counts every spare of
the memory as free and ignores the kept lines, and it only decides between
spares exhausted and unrepairable. Each analysis has its own front end, its own
must-repair stage with a fail-address CAM, and its own end-of-test solve.

Ports
-----

``nmb_bira`` takes the parameter ``GROUP``, the group index, which does not
change its logic.

=========== ========================= =========================================
Port        Type                      Description
=========== ========================= =========================================
``clk``     in                        Clock
``rst_n``   in                        Synchronous active-low reset
``fail_in`` ``nmb_fail_if.analysis``  Fail stream of the group without
                                      in-field fails, one fail per cycle,
                                      never held back
``ctl``     ``nmb_bira_if.bira``      Job start, finish and result
=========== ========================= =========================================

The signals of ``nmb_bira_if``:

=============== ===== =============== =========================================
Signal          Dir   Type            Description
=============== ===== =============== =========================================
``start``       in    1               One-cycle pulse that begins a job.
                                      ``collar``, ``loaded`` and ``kept`` are
                                      sampled in this cycle only
``collar``      in    ``COLLAR_W``    Collar of the job
``loaded``      in    ``repair_t``    The collar's repair register, from the
                                      job's status read
``kept``        in    ``repair_t``    The memory's allocation from the repair
                                      image (``job_t.kept``)
``finish``      in    1               One-cycle pulse after the job's last fail
``done``        out   1               The result is valid
``verdict``     out   ``verdict_e``   The job's verdict
``alloc``       out   ``repair_t``    The allocation after the job
=============== ===== =============== =========================================

Protocol
--------

You must keep to these rules at ``ctl`` and ``fail_in``:

* A fail of the job arrives no earlier than the cycle after ``start``, and
  every ``fail_in.valid`` between ``start`` and ``finish`` belongs to the job.
  One job per group is open at a time.
* ``finish`` comes no earlier than the cycle after the job's last fail.
* A new ``start`` may come at any time. It abandons the job in progress, and
  the abandoned job never sees ``finish``.

The unit answers as follows:

* ``done`` is low after reset and low in the cycle after every ``start``.
* ``done`` rises at most ``BIRA_SOLVE_CYCLES`` cycles after ``finish`` (the
  cycle of ``finish`` counts as 0). It then stays high, with ``verdict`` and
  ``alloc`` stable, until the next ``start``.
* Fails outside a job (after ``finish``, or before the first ``start``) are
  ignored.

``BIRA_SOLVE_CYCLES`` is ``2 x (SPARE_ROWS + SPARE_COLS) + SPARE_COLS + 8``,
which is 18 in the large build and 13 in the small build. The bound is reached
only when the last fail comes in the cycle before ``finish``, the analysis had
to stall once for every spare and once more for every spare column taken by a
word that also brings a new point, and the last word brings a new point. When
the analysis is idle at ``finish``, ``done`` rises 7 cycles after it in the
large build and 5 in the small build.

Fail points and spares
----------------------

A fail with ``fail.map`` bit ``b`` set at address ``{bank, row, column}`` is
the point (``{bank, row}``, ``b``). The column of the address plays no part,
and neither do the collar, element and background of the fail.

At ``start`` every spare takes one of four states, from ``loaded`` and
``kept``:

========== ====================================================================
State      Condition
========== ====================================================================
Defective  ``defective`` is set in ``loaded`` or in ``kept``
Loaded     ``used`` is set in ``loaded`` and the spare is not defective
Kept       ``used`` is set in ``kept`` but not in ``loaded``, and the spare is
           not defective
Free       None of the above
========== ====================================================================

The start allocation merges the two inputs spare by spare. ``used`` is the OR
of both ``used`` flags and ``defective`` is the OR of both ``defective``
flags. The line comes from ``loaded`` when the collar has the spare used or
defective, and from ``kept`` otherwise.

In the job analysis the lines of kept spares are covered from the start. The
lines of loaded spares are not covered, because a fail there comes from the
spare's own cells. Such a point is treated like any other, and a new spare on
the same line marks the loaded spare defective (see `Verdict and allocation`_).
The job analysis may take the free spares, and the whole-set analysis may take
all ``SPARE_ROWS`` rows and ``SPARE_COLS`` columns.

Pipeline
--------

A fail that is valid at ``fail_in`` in cycle 0 reaches the must-repair stage in
cycle 4 at the earliest. The front end and the word queue depend only on the
fail and on the kept lines, which are fixed for the job, so they need no
forwarding. All allocation state lives in the must-repair stage.

======= ================= =====================================================
Cycle   Stage             Action
======= ================= =====================================================
1       front, stage one  The fail is registered. Bits on kept columns are
                          cleared, and a fail on a kept row or with no failing
                          bit left is dropped. Each 16-bit chunk of the map
                          gives its count of failing bits (saturated at 3) and
                          its lowest and highest failing bit
2       front, stage two  The chunk results are combined into the word's count
                          and its lowest and highest failing bit. A word with
                          more failing bits than the free spare columns at
                          start is marked wide. The word is registered for the
                          hand-over
3       word queue        The word is written into the word queue. When it
                          becomes the next head word, its line and bits are
                          compared with the CAM, with the lines allocated in
                          the job and with the points that this cycle writes
4       must-repair       The head word is tested from its registered matches,
                          spares are allocated, and new points are given CAM
                          slots
5       CAM write         New points and their line matches are written into
                          the CAM and the pair matrix. The stage reads them
                          through a bypass in this cycle
======= ================= =====================================================

The row test and the column test therefore never compare all data bits with the
CAM. A word that does not need a spare row holds at most ``SPARE_COLS``
uncovered points on its line, so only its lowest and highest failing bits take
part in the tests, and the must-repair stage compares two bit indices with the
``CAM_DEPTH`` entries of the CAM (``2 x SPARE_ROWS x SPARE_COLS``, which is 8
in the large build and 2 in the small build). This relies on ``SPARE_COLS``
being at most 2, as in both builds. A wide word needs a spare row whatever the
column allocations, because at most one of its bits per allocated column can be
covered.

Must-repair stage
~~~~~~~~~~~~~~~~~

The stage keeps the CAM of points (``CAM_DEPTH`` entries of row line and bit),
a matrix that tells for every pair of entries whether they share a row line
and whether they share a bit, the new spare rows and columns in the order they
were taken, and the spare rows and columns left. In one cycle it handles the
head word as follows:

#. The word is dropped if its line has a new spare row. Its bits on new spare
   columns are dropped.
#. The row test counts the CAM points on the line and the word's bits that are
   not in the CAM yet. A wide word, or a count above the columns left, takes a
   spare row on the line, and the CAM points on the line are cleared.
#. Otherwise each bit not yet in the CAM is a new point. The column test
   counts the CAM points on its bit, plus one. A count above the rows left
   takes a spare column on the bit, and the CAM points on the bit are cleared.
#. The remaining new points take free CAM entries, including entries cleared
   in the same cycle, and are written into the CAM and the matrix in the next
   cycle.

A new allocation lowers the rows or columns left, so a line that was within
the limit may now be above it. The stage therefore takes no word in the cycle
after an allocation. In that cycle it counts the points on every row line and
every bit of the held matrix, and takes a spare for the first line above the
limit, rows before columns. It repeats this in the next cycle as long as it
allocates. A word that takes a spare column may also bring a new point, which
reaches the held matrix one cycle later, so the count then waits one more
cycle. The word queue holds the fails that arrive meanwhile. A written point
never puts a line above the limit, so the word path does not wait for this
count. Every stalled cycle follows an allocation, so a job stalls the stage at
most ``SPARE_ROWS + 2 x SPARE_COLS`` times, and the queue of 8 words never
fills.

The analysis fails, and stays failed until the next ``start``, when a line
must take a spare and none of its kind is left, or when a new point finds no
free CAM entry. A failed analysis drops the rest of the job's words.

Solve
~~~~~

Once ``finish`` has been seen and both analyses are idle, the points left in
each CAM are solved over the spares left. Every order of ``SPARE_ROWS`` row
steps and ``SPARE_COLS`` column steps is tried in parallel, six orders in the
large build and two in the small build. At each step an order gives its spare
to the first uncovered point in CAM entry order, a spare row to the point's
row line or a spare column to its bit, and skips the step when no spare of
that kind is left or no point is uncovered. One step takes one pipeline stage,
so the solve has a fixed latency of ``SPARE_ROWS + SPARE_COLS`` stages.

An order succeeds when no point is left uncovered. Among the successful orders
the one that gives a new spare to the fewest lines of loaded spares is chosen,
so a loaded spare is replaced only when no allocation of the spares left covers
its fails otherwise. On a tie the order with the fewest new spares is chosen,
and on a further tie the order with the lowest number. Orders are numbered
from 0 in increasing value of their step sequence read as a binary number, the
first step most significant, a row step as 0 and a column step as 1, so rows,
rows, columns, columns is order 0 in the large build.

Verdict and allocation
----------------------

=================== ===========================================================
Verdict             Condition
=================== ===========================================================
``VD_CLEAN``        No fail of the job had a bit set in its map
``VD_REPAIRABLE``   The job analysis did not fail and its solve succeeded
``VD_EXHAUSTED``    Otherwise, when the whole-set analysis did not fail and its
                    solve succeeded
``VD_UNREPAIRABLE`` Otherwise
=================== ===========================================================

A job whose fails all lie on kept lines is repairable, not clean.

With a repairable verdict ``alloc`` is the start allocation with the new
spares added. The new spare rows are listed with the must-repair rows first,
in the order they were taken, then the solve's rows. The first row of the list
goes to the free spare row with the lowest index, the second to the next free
one. Columns are placed the same way. A new spare has ``used`` set and
``defective`` clear. A loaded spare whose line takes a new spare of its kind
keeps ``used`` and gets ``defective`` set. Kept and new spares are never marked
defective. With any other verdict ``alloc`` is the start allocation.

Exactness
---------

The verdict is exact for the rule of the specification: it is the verdict that
an exhaustive search over every allocation of the job's spares, and then of
the whole spare set, would give for the same fail points. This holds because:

* A must-repair line cannot be covered any other way with the spares left, so
  taking a spare for it never loses a solution.
* After every must-repair line has its spare, no row line holds more points
  than the columns left and no bit more than the rows left. A set of more than
  ``2 x rows left x columns left`` points is then beyond repair, so a CAM of
  ``CAM_DEPTH`` entries overflows only when the analysis is beyond repair.
* A new point never makes its own line must-repair after it is written,
  because the row and column tests run before the write.
* The solve tries both ways of covering the first uncovered point at every
  step, which makes it an exhaustive search over the spares left.

The allocation is exact in the same sense. Every allocation of the spares left
has an order that places its spares on a subset of the same lines, so the
chosen order replaces the fewest loaded spares possible and, among those, uses
the fewest new spares. A must-repair line of a loaded spare is replaced because
no allocation covers it otherwise. Where several allocations are equally good,
the order number decides, so the chosen lines may differ from those of another
search with the same counts.

Timing
------

Every stage is built for the 533 MHz clock at the slow corner. The front end
splits the 144-bit count and bit search into a chunk stage and a combine stage,
and registers the word before it hands it over. The oldest queued word is held
in a head register of its own. The words that can become the next head word
(the oldest and the second queued word, and the arriving word) are each
compared one cycle early with the ``CAM_DEPTH`` CAM entries, the points being
written and the lines taken in the job. The queue's fill flags and the take
decision only select among the results, and the head and lookup multiplexers
take their selects from separate flags. The matches that hold after the cycle's
writes are registered, and so is whether each point of the next head word is
already in the CAM. A point cleared in the same cycle may be counted as
present, because it lies on a line that has just taken a spare, so the same
point of the next word is covered and never tested.

The must-repair stage therefore starts from registered matches. Its row test
compares the points on the line, counted up to 2, with the spare columns left
for each number of new points, and the word's new points only select the
result. The candidate slots for new points are found from the registered flags
before the tests end, because a word that takes a spare row brings no new point
and a word that takes a column frees slots only for its other bit. The chosen
one-hot slots are registered, and the CAM entries and the pair matrix are
written from that register in the next cycle, so the slot choice drives only
the valid flags and the registered matches. The entries and the matrix are read
through a bypass of the pending write, except by the cascade count, which reads
the held matrix and therefore waits for the write (see `Must-repair stage`_),
and by the solve, which reads the held entries in every stage. The analysis
counts as idle only once the last point is written, so that the solve finds the
entries complete. The cascade picks the first row and the first column above
the limit apart, so that the choice between them selects only the points to
clear. The line of every spare not yet taken is written in every cycle, so the
write enables depend only on the spares in use. The stage state is written in
every cycle that takes a word or a cascade step, also in the cycle that fails,
because the state of a failed analysis is never read.

No count of points is ever added up. A line is compared with the spares left of
the other kind, which are at most 2, so the tests only tell whether one, two or
three points are present. The cascade reads its own copy of the CAM's valid
flags, which synthesis must keep apart from the first (the RTL marks it
``keep``), so that the ``2 x CAM_DEPTH`` masks of its count do not load the
word path. The decision of a cycle is sorted into a spare row, one spare column
or two spare columns, and the spares left after each of them, and whether the
analysis fails for lack of one, are formed from registers. The decision then
only selects a count and sets the failure flag.

Each solve stage does one priority pick over the CAM entries and one masked
update per order. The first stage loads in every cycle, so the launch only
starts its token. The order choice has a scoring stage and a selection stage of
its own.

These are the figures of the unit synthesized alone at the slow corner by
``make synth-unit UNIT=nmb_bira`` (with ``BUILD=small`` for the small build).
The shortest period comes from the same target with ``SYNTH_FREE_PERIOD=1``.

================================ ============ ============
Figure                           Small build  Large build
================================ ============ ============
Cells                            6,556        22,995
Registers                        1,283        3,715
Slack, layout estimate (ps)      766          182
Slack, ideal clock (ps)          757          187
Shortest period (ps)             621          804
================================ ============ ============

The worst ideal-clock endpoint of both builds is a registered match of the next
head word, with the spare columns taken in the large build
(``u_core_b.taken_col_equal``) and with the CAM in the small build
(``u_core_b.known``). At the shortest period the latest path of the large build
runs from ``start`` into the allocation result, and that of the small build
through the chunk stage of the front end. Synthesis gives spare time to area,
so the ideal-clock slack of a unit moved by up to about 200 ps between runs of
nearly the same RTL, and by more inside the whole design, where the wires of a
net with many loads are estimated from the area of the whole die.

Checks
------

The bound checker ``nmb_bira_chk`` asserts the protocol above (a fail outside
a job is allowed, as the unit ignores it), the done bound, that the word queues
never overflow, that CAM points are distinct and never lie on a covered line,
that the matrix and the registered matches of the head word agree with the
CAM and the lines taken, that the registered lookup of each uncovered point of
the head word agrees with the CAM, that the spare counts add up, that no line
is above its limit outside the cycles after an allocation, that a cascade ends
within ``SPARE_ROWS + SPARE_COLS + 3`` cycles, and that an allocation never
changes a kept or new spare's flags or the line of a spare that was in use.
It also asserts that the new spares of an analysis that has not failed never
outnumber the free spares, that no line holds two working spares, and that
with a repairable verdict every CAM point and every failing bit of the job
lies on the line of a working spare that was not loaded at job start. The
same properties are proved at one spare row and one spare column (see
Redundancy analysis under Formal proofs).
