Fail log
========

Every group controller has one fail log, ``nmb_diag``, with 64 entries. Each
entry stands for one failing word: a memory of the group and an address, with
the OR of the fail maps of every failing read at that word, a count of those
reads, and the element and background of the first of them. The log follows
the fail map registers of the reference chapter *Finite State Machine Based
Built In Self Test and Diagnosis* (section Fault Diagnosis and Location), which
store each faulty address with its fail map, and extends them with the memory,
the count and the merge of repeats in a pipeline that takes one fail in every
cycle.

The engine feeds the log through ``nmb_fail_if`` and never waits for it.
``DIAG`` reads it back one entry at a time through ``nmb_diag_if``. One log
serves every memory of a RUN in its group, because each entry carries the
collar index.

Ports
-----

=========== ======================= ===========================================
Port        Type                    Description
=========== ======================= ===========================================
``clk``     in                      Clock
``rst_n``   in                      Synchronous active-low reset, empties the
                                    log
``fail_in`` ``nmb_fail_if.log``     Fail stream and clear from the engine
``diag``    ``nmb_diag_if.log``     Read-out requests and answers, per-collar
                                    fail counts and overflow flags
``busy``    out                     A fail is at the input or in the pipeline
=========== ======================= ===========================================

Entries
-------

An entry is read out as ``log_entry_t``.

=========== ============= =====================================================
Field       Width         Meaning
=========== ============= =====================================================
``collar``  ``COLLAR_W``  Collar index within the group
``addr``    ``maddr_t``   Bank, row and column of the failing word
``map``     ``MAX_WIDTH`` OR of the fail maps of every fail merged here
``count``   8             Fails merged here, saturating at 255
``element`` 5             Element of the first fail
``bg``      4             Background of the first fail
=========== ============= =====================================================

Entries are allocated in the order of their first fail, from index 0 up, and
stay where they are until the log is cleared. The key ``{collar, addr}`` of an
entry and its valid bit are held in flops. The map, count, element and
background are held in a 64-word record RAM behind ``nmb_ram_1r1w``, 89 bits
wide in the small build and 161 bits wide in the large build. The record RAM
has two copies, written together. The fail pipeline reads one and the
read-out reads the other, so neither waits for the other.

Besides the entries, the log keeps for every collar of the group a fail count
of 16 bits, which counts every fail of that collar and saturates at 65535, and
an overflow flag. Both can be read directly on ``diag.fails`` and
``diag.overflow``, and every read-out answer carries those of the requested
collar.

Pipeline
--------

A fail that is valid at ``fail_in`` in cycle 0 moves through three stages.

======= ============ ==========================================================
Cycle   Stage        Action
======= ============ ==========================================================
1       one          The key is compared with the 64 valid keys and with the
                     keys in stages two and three
2       two          The entry is chosen: the matching entry, or the next free
                     index for a new key. The collar's fail count is
                     incremented, and its overflow flag is set if the key is
                     new and the log is full. The RAM read of an existing entry
                     is issued
3       three        The fail map is ORed into the entry and the count is
                     incremented, or a new entry is built from the fail, and
                     the RAM is written. A new entry becomes valid at the end
                     of this cycle
======= ============ ==========================================================

A new entry therefore becomes visible to a read-out in cycle 4, and ``busy``
is low once the last fail has left stage three. The fail count and the
overflow flag change at the end of cycle 2.

Repeats in consecutive cycles
-----------------------------

A key in stage one may belong to a fail that is still in stage two or three,
whose entry is not yet valid or not yet written. This happens with two reads of
one word in one element, such as ``up(r0,r0)``, and at a direction turn, where
the last address is read at the end of one element and again at the start of
the next. Stage one therefore treats a match with stage two or three as a hit
on that fail's entry:

- A match with stage two takes the entry that the older fail chooses in stage
  two, new or not, one cycle later.
- A match with stage three takes that fail's entry at once.
- A fail that reads the entry in the same cycle as the older fail writes it
  takes the written word from a forwarding register instead of the RAM. The
  RAM wrapper returns the old word in that case.

Two fails at one new address in consecutive cycles thus give one entry with a
count of 2, and the log never holds two entries with one key.

Overflow
--------

When all 64 entries are in use, a fail at a new key is not stored. It sets the
overflow flag of its collar and is still counted in the collar's fail count.
Fails at keys that are already stored keep merging into their entries. The
overflow flag stays set until the next clear.

Clear and reset
---------------

``fail_in.clear`` empties the log in one cycle: every valid bit, every fail
count, every overflow flag and the allocation index. The engine pulses it at
the start of a job whose ``clear_log`` is set, which the scheduler sets for the
first job of a RUN in each group.

================================================== ============================
Case                                               Outcome
================================================== ============================
A fail and a clear in the same cycle               The log is emptied and the
                                                   fail is the first fail of
                                                   the new log
Fails in stages one to three when a clear arrives  Dropped, neither stored nor
                                                   counted
Clear while a read-out waits for its answer        The answer is all zeros
Clear in the cycle where the answer is valid       The answer carries the entry
                                                   as it was before the clear
``rst_n`` low                                      As a clear, and an open
                                                   read-out ends without an
                                                   answer
================================================== ============================

Read-out
--------

A read-out request ``{collar, from}`` asks for the entry of that collar with
the lowest index at or above ``from``. To walk the entries of one memory, you
start with ``from`` = 0 and ask again from the returned index plus one until
``found`` is 0 or index 63 has been returned.

========================= =====================================================
Answer field              Value
========================= =====================================================
``found``                 An entry of the collar is at or above ``from``
``index``                 Index of that entry, 0 when none is found
``entry``                 The entry, all zeros when none is found
``fails``                 Fail count of the requested collar
``overflow``              Overflow flag of the requested collar
========================= =====================================================

The request is taken in a cycle where ``req_valid`` and ``req_ready`` are both
high, and ``req_ready`` is high only while no read-out is open. The answer is
valid for exactly one cycle, four cycles after the request was taken, whether
an entry is found or not and whatever the fail stream does. The reader must
take it in that cycle, and there is no ``rsp_ready``.

============= ===============================================================
Cycle         Action
============= ===============================================================
0             The request is taken, and the collar's fail count and overflow
              flag are sampled
1             Every valid entry is compared with the collar and ``from``
2             The first match is chosen and its record is read from the
              read-out copy of the RAM. When an entry is found, the fail count
              and overflow flag are sampled again
3             The answer is built, with the record forwarded from a write in
              cycle 2 to the same entry. A clear in cycles 1 to 3 sets a flag
              that empties the answer at the output
4             ``rsp_valid`` is high
============= ===============================================================

A read-out during a job returns the log as it stands at one point of the fail
stream. An entry found carries every fail merged into it up to its RAM read
in cycle 2, and ``fails`` and ``overflow`` count exactly those fails. An
answer with ``found`` = 0 shows the log as it stood when the request was
taken, with the fail count of that point. Entries allocated after the
comparison have higher indices than any entry found, so the answer is the
first matching entry at that point.

Group controller
----------------

``nmb_group`` assembles the group controller: two copies of the engine
(``u_march`` and ``u_march_shadow``), the return-bus merge, the log, the
redundancy analysis (``nmb_bira``), the in-field event store (``nmb_event``)
and the group safety unit (``nmb_safe_group``). It talks to its link node
through ``nmb_job_if``. The collars are placed by ``nmb_top``, one at every
memory, and reach the group through the forward bus and one return bus per
collar. Only the first engine copy drives the forward bus, the fail stream and
the analysis, and the outputs of the second copy go to the safety unit alone
(see Safety unit).

================= ========================== ==================================
Port              Type                       Description
================= ========================== ==================================
``GROUP``         parameter                  Group index
``MERGE_ARITY``   parameter                  Return buses ORed per merge
                                             stage, 4 by default
``clk``           in                         Clock
``rst_n``         in                         Synchronous active-low reset
``job``           ``nmb_job_if.group``       Jobs, results, read-out, microcode
                                             writes, in-field frames and
                                             events, stop and idle
``tbus``          ``nmb_tbus_if.group``      Forward bus to the group's collars
``rbus``          ``nmb_rbus_if.group``      Return bus of every collar, an
                  ``[COLLARS_PER_GROUP]``    array indexed by collar
``watchdog``      in ``[WATCHDOG_W]``        Limit from the ``WATCHDOG``
                                             register
``link_error``    in                         ``protocol_error`` of the group's
                                             link node
``fault_in``      in                         Fault lines from the previous
                                             group, zero at group 0
``fault_out``     out                        Fault lines, registered, with this
                                             group's own code
================= ========================== ==================================

``nmb_rbus_merge`` ORs the return buses in a tree, ``MERGE_ARITY`` buses into
one register per stage. It has as many stages as it takes to reduce
``COLLARS_PER_GROUP`` buses to one, and at least one, which is 2 stages in both
builds with the default arity. Only the addressed collar may drive its return
bus, and every other collar drives zeros.

The engine's fail stream goes to the log, the analysis and the event store.
The analysis does not see the fails of in-field windows (``fail_infield``),
because a job stopped in mid-test can leave it collecting. The event store
takes only those fails and keeps one pending event per collar, which it offers
to the node one at a time, round robin, as Events under INFIELD in the
specification gives.

The engine's job result is passed on only when the log is not busy, so the
overflow flag that the group writes into the result (``res.overflow``, taken
from the log for the result's collar) includes the last fail of the job.

A ``DIAG`` request from the node is passed to the log, and the answer is held
until the node takes it with ``drsp_ready``. The group takes a new request
only after the node has taken the answer of the previous one, and never in a
cycle with ``stop`` high. A stop drops a held answer, and the answer of a
read-out still inside the log is dropped when it arrives.

Verification
------------

The ``diag`` and ``diag_large`` tests (``dv/unit/diag/``) drive the log alone
against a reference model of its entries, fail counts and overflow flags. They
cover repeats at distances of one to three cycles, March C and ``up(r0,r0)``
with a stuck bit at address 0 and at the last address, a full log with
overflow, clears beside fails, saturation of both counts, reset under traffic
and random streams with read-outs running beside them. Every answer, with
``found`` set or not, must equal the model's answer at a point of the fail
stream near its request, and must come exactly four cycles after its request.
One directed case takes 24 read-outs while a read-heavy element fails at a
stored word in every cycle, so that the fail pipeline reads its RAM copy in
every cycle.

The entries, counts, overflow flags and answer timing are also proved at 8
entries (see Fail log under Formal proofs).

The tests use the flop body of the RAM wrapper. To run them on the macro body
through the macro models, add ``RAM_MACROS=1``:

.. code-block:: sh

   make test-diag test-diag_large RAM_MACROS=1 BUILD_DIR=build/macro
