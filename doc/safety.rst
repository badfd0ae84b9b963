Safety unit
===========

The safety unit checks the controllers themselves while they test the
memories. Every group controller holds two copies of its March engine
(``u_march`` and ``u_march_shadow`` in ``nmb_group``), and the central unit
holds two copies of the scheduler (``u_sched`` and ``u_sched_shadow`` in
``nmb_top``). Both copies of a pair take the same inputs, and only the first
copy drives anything. Each copy, of the scheduler and of every group's
engine, takes its reset from a leaf flop of its own in the reset tree of
``nmb_top``, and every leaf is two flops from the reset ports, so both copies
of a pair leave reset in the same cycle. A group safety unit (``nmb_safe_group``, one per group)
compares the engine copies, runs the watchdog and reports faults. The central
safety unit (``nmb_safe_central``) compares the scheduler copies, collects the
group faults, drives ``fault`` and ``fault_code`` and makes the scheduler
abort. It sits in ``nmb_safe_sched``, which reads the buses of both scheduler
copies through ``monitor`` modports, builds their vectors and is placed in
``nmb_top`` as ``u_safe``. The behaviour seen at the ports (codes, latching,
clear, what is aborted, the watchdog's bound) is specified under Safety in
the Neapolis-MBIST interface specification.

Lockstep comparison
-------------------

Both units use the comparator ``nmb_safe_compare``. Its first register stage
holds the bitwise XOR of the two vectors, so the outputs of the copies, some
of which leave them without a register, see only one gate more. The second
stage holds one bit per lane of 32 bits, the OR of the lane, and the third
holds the OR of all lanes. A difference in cycle N is reported as
``mismatch`` in cycle N+3. No stage is deeper than an OR tree of 32 inputs,
whatever the width of the vectors.

The engine vector holds every output of ``nmb_march`` (job handshake, idle,
forward bus, fail stream, analysis start and finish, the start, fold, finish
and abort of a signature job, ``progress``, ``check_error``, the window start
and the in-field fail flag) and its two
state outputs: ``lockstep`` (the job step, the epoch and the count of reads
in flight) and ``window_lockstep`` (the in-field window state,
``window_state_t``). The scheduler vector holds every output of ``nmb_sched`` (command handshake,
records, status, register read data, ring commands and stop lines, repair
image accesses and operations, the signature-fail flags that it holds out of
a repair shift (``hold``), and the settings it passes to other units).
``nmb_safe_sched`` builds both scheduler vectors, so ``nmb_top`` only wires
the copies' buses and settings to it. Its comparator is therefore as wide as
the vector (``SCHED_LOCK_W``), not the default ``LOCK_W`` of 64 bits of
``nmb_safe_central`` alone.

Some words hold their last value when they are not valid, so they count only
while they are valid: the job result, the fail word, the analysis start
fields, the signature start fields (collar and key) and the folded answer of
an engine, and the record, the ring payload, the register write
error, the image accesses and the repair operation of the scheduler. A copy
that was upset in a job that has since been aborted would otherwise keep a
stale difference and fault again after you clear it.

Forced mismatches
-----------------

At every job that the engine takes and every in-field window that it opens,
the group unit inverts bit 0 of one lane of the second copy's vector for one
cycle, and expects ``mismatch`` three cycles later. The lane moves on by one
at every check, so a comparator lane stuck at zero is found within as many
jobs and windows as the comparator has lanes (``LOCK_W`` divided by 32,
rounded up). The central unit does the same at every command the scheduler
takes from the queue. An expected mismatch is never a fault, and a missing
one raises CHECK_MISSED. A lockstep difference in the very cycle of a forced
mismatch is hidden for that cycle only.

The collar comparator is checked by the engine, with the check operation
after the grant of every job and window. The engine's ``check_error`` pulse raises CHECK_MISSED in the
group unit.

Signature compare check
-----------------------

A signature job bypasses the collar comparator, so the compare of the
signature unit is checked in every signature job as well. After the job's
finish, ``nmb_misr`` drives its compare with the signature against its own
inverse, one 48-bit chunk per cycle, and shows the group unit the registered
difference (``check_diff``) with the chunk's bits below ``MISR_W``
(``check_mask``) while ``check_valid`` is high. The group unit requires
``check_diff | ~check_mask`` to be all ones. It also counts the chunk checks
from the finish, and a ``done`` before ``SIG_CHUNKS`` of them have been seen is
a missed check as well, so a compare that is never checked cannot pass.

Either error raises CHECK_MISSED and pulses ``check_error`` to both engine
copies in the cycle after the chunk or the ``done``. The engine ends the job as
``JR_CHECK_ERROR`` and aborts the signature unit, so the memory keeps no last
signature. ``nmb_misr`` must therefore send ``done`` no earlier than the cycle
of its last chunk check, and the engine offers the result two cycles after
``done``.

Watchdog
--------

The group unit registers the ``WATCHDOG`` value at the group, as it is static
configuration that crosses the die. A down-counter is loaded with it whenever
the engine is idle or makes progress, and counts down in every cycle of an
open job or window without progress. When it reaches 1, the unit raises
WATCHDOG and pulses ``give_up`` into both engine copies for one cycle, and
the counter starts again. ``give_up`` is therefore high in the W-th
consecutive cycle without progress, where W is the ``watchdog`` input two
cycles before that run of cycles began. While ``rst_n`` is low the counter takes the input
directly, so a run that begins in the first cycle after reset counts from the
input of the last reset cycle. An engine that gives up in its wait for the
exit answer ends the job or window. In any other step it sends the exit to
its collar. A job ends as aborted in both cases.

Without ``give_up`` a collar that never answers, such as one held in reset by
``por_n`` alone, would hold its group's engine for good, because a stop does
not end the engine's wait for an enter or exit answer.

``make formal`` proves for every ``WATCHDOG`` value from 64 that no wait
outlasts the limit, that a job ends within ``WATCHDOG`` + 3 cycles of its
first give-up, and that a job whose collar never answers ends within
2 x ``WATCHDOG`` + 5 cycles of its start (see Formal proofs, under Engine
watchdog).

Link protocol errors
--------------------

The link reports a frame that no state expects with a one-cycle
``protocol_error`` pulse, at the node of a group or at the link centre. A
node's pulse enters its group unit as ``link_error`` and leaves on the
group's fault line as LINK_PROTOCOL, like the group's other faults. The
centre's pulse enters the central unit as ``link_error`` directly. Both abort
like the other faults other than MEMORY. Which frames count is listed in
Link, under Protocol errors.

Fault lines
-----------

Group faults reach the centre on fault lines of their own, not in frames and
not on the link's fault lines, which tell the centre that a group is
unreachable. The lines carry one 4-bit code per group (``fault_e``). Every
group unit registers the lines it receives and puts its own code on its own
lane, as the link does with its idle lines, so a group fault takes one cycle
per group between the reporting group and the centre. A group drives its code
in every cycle in which it finds a fault, and zero otherwise. It sends one
code per cycle, the lowest of LOCKSTEP_ENG, CHECK_MISSED, WATCHDOG and
LINK_PROTOCOL found in that cycle, and MEMORY only when none of them is
found.

The central unit latches the lowest code other than MEMORY found in a cycle,
or MEMORY when it is found alone, when no fault is latched or in the cycle of
a clear. An in-field fail in the same cycle therefore never hides a fault that
aborts. It also sends a one-cycle ``fault_abort`` into the scheduler for
every cycle with a fault other than MEMORY. The
scheduler treats it as ABORT without the ABORT completion, and kills every
command that is queued at that moment. A copy that stays different therefore
keeps the scheduler aborting, which is the intended safe state. MEMORY reports
a failing memory during INFIELD, so it is latched like any code but aborts
nothing, and a later fault of any other code replaces it in the latch.

Synthesis
---------

The two copies of a pair must stay apart in synthesis, or the tool would merge
them into one and the comparison would check nothing. The synthesis script
keeps the hierarchy of ``nmb_march`` and ``nmb_sched`` with their ports, so
each instance stays a separate cell with nothing optimised across its border.
Each copy is built in its own place. Built once for all places, the engine's
result output missed the clock by 4 ps on its way to the group's port.

============================== ========= ========= ==========================
Small build, ``nmb_group``     Cells     Area      Worst slack (estimate)
============================== ========= ========= ==========================
One engine, flattened          34,693    5,059     +49 ps
Two engines, kept, in place    40,810    5,867     +52 ps
============================== ========= ========= ==========================

Both rows come from ``make synth-unit UNIT=nmb_group BUILD=small
SYNTH_MEM_MAX_BITS=65536``, at the slow corner, on a version of the group
from before the RAM wrapper had its macro body. The larger memory limit lets
the fail log's RAM build as flops. The whole design, with both copies of
every pair, is synthesized by ``make synth-small`` and ``make synth-large``,
and its figures are in Synthesis and timing. You must keep the hierarchy of
both copies in any flow that flattens the design, and the layout should place
the two copies of a pair apart if the SoC's safety case needs protection
against common-cause faults.

Latency
-------

================================================ ===========================
Event                                            ``fault`` rises after
================================================ ===========================
Scheduler copies differ                          4 cycles
Engine copies of group g differ                  5 + (NUM_GROUPS - 1 - g)
                                                 cycles
Wrong collar check answer at the engine of       3 + (NUM_GROUPS - 1 - g)
group g                                          cycles
Signature compare chunk that fails its check, or 3 + (NUM_GROUPS - 1 - g)
``done`` without every chunk check, in group g   cycles
Watchdog count reaches ``WATCHDOG``              2 + (NUM_GROUPS - 1 - g)
                                                 cycles
Last check beat of an unexpected frame on the    4 + (NUM_GROUPS - 1 - g)
ring input of the node of group g                cycles
Last check beat of an unexpected frame on the    4 cycles
ring input of the link centre
================================================ ===========================

Every figure is within the 16 cycles that the specification gives for both
builds. ``make test-top_safety_lockstep_engine``,
``test-top_safety_lockstep_sched`` and ``test-top_safety_watchdog`` check the
bound of 16 cycles on the small build. The link figures are counted from the
RTL. ``make test-top_protocol_error`` checks only that ``fault`` rises within
64 cycles of the forged frame.

Ports
-----

``nmb_safe_group`` (parameters ``GROUP`` and ``LOCK_W``):

================ ===== =========================================================
Port             Dir   Description
================ ===== =========================================================
``primary``      in    Vector of the first engine copy (``LOCK_W`` bits)
``shadow``       in    Vector of the second engine copy
``job_start``    in    The engine takes a job in this cycle
``job_open``     in    The engine holds a job (its ``idle`` is low)
``progress``     in    The engine's ``progress``
``check_error``  in    The engine's ``check_error``
``memory_fail``  in    A read of an in-field window failed
``link_error``   in    ``protocol_error`` of the group's link node
``watchdog``     in    Limit from the ``WATCHDOG`` register
``give_up``      out   One-cycle pulse to both engine copies
``sig``          in    ``nmb_sig_if.safe``: start, finish, done and the chunk
                       checks, and ``check_error`` out to both engine copies
``fault_in``     in    Fault lines from the previous group, zero at group 0
``fault_out``    out   Fault lines, registered, with this group's own code
================ ===== =========================================================

``nmb_safe_central`` (parameter ``LOCK_W``):

================ ===== =========================================================
Port             Dir   Description
================ ===== =========================================================
``primary``      in    Vector of the first scheduler copy
``shadow``       in    Vector of the second scheduler copy
``cmd_start``    in    The scheduler takes a command from the queue
``group_fault``  in    Fault lines from the last group
``link_error``   in    ``protocol_error`` of the link centre
``fault_clear``  in    Clear request from the ``FAULT`` register or CONFIG
``fault``        out   Latched fault, to the port
``fault_code``   out   Code of the latched fault, to the port
``fault_abort``  out   One-cycle abort request to both scheduler copies
================ ===== =========================================================

``nmb_safe_sched`` (no parameters). Its interface ports use the ``monitor``
modport, in which every signal is an input. Its outputs are not named
``fault`` and ``fault_code``, because the constraints give ports of those
names the budget of an SoC output, and the unit synthesized alone must keep
the budget of a unit port.

========================== ===== ===============================================
Port                       Dir   Description
========================== ===== ===============================================
``primary_cmd``            in    Command bus of the first scheduler copy
``primary_regs``           in    Register bus of the first copy
``primary_ring``           in    Ring bus of the first copy
``primary_repair``         in    Repair bus of the first copy
``shadow_cmd``             in    Command bus of the second copy
``shadow_regs``            in    Register bus of the second copy
``shadow_ring``            in    Ring bus of the second copy
``shadow_repair``          in    Repair bus of the second copy
``primary_fault_clear``    in    ``fault_clear`` of the first copy, which also
                                 clears the latch
``primary_watchdog``       in    ``watchdog`` of the first copy
``primary_fuse_prog``      in    ``fuse_prog`` of the first copy
``primary_fuse_sense``     in    ``fuse_sense`` of the first copy
``primary_fuse_retry``     in    ``fuse_retry`` of the first copy
``shadow_*``               in    The same five settings of the second copy
``group_fault``            in    Fault lines from the last group
``link_error``             in    ``protocol_error`` of the link centre
``fault_latched``          out   Latched fault, to the ``fault`` port
``fault_latched_code``     out   Code of the latched fault, to ``fault_code``
``fault_abort``            out   One-cycle abort request to both copies
========================== ===== ===============================================

Testing
-------

The top-level tests on the small build force one error each and check the
code at the ports, that every collar is functional within ``STOP_BOUND``
cycles, that every command ends as the specification says, that the fault
holds until it is cleared, and that a RUN after the clear passes. The
functional traffic and its read checks stay on throughout. Run one with
``make test-top_safety_watchdog``, for example.

================================= ===============================================
Test                              Error
================================= ===============================================
``top_safety_lockstep_engine``    In mid-RUN, the count of reads in flight of
                                  group 0's second engine changed for one cycle
``top_safety_lockstep_sched``     In mid-RUN, a stop line of the second
                                  scheduler inverted for one cycle
``top_safety_check_missed``       In mid-RUN, the comparator of the memory that
                                  group 0 tests last (its smallest) held at
                                  zero, so it misses its check
``top_safety_watchdog``           ``WATCHDOG`` 100, and the element sequencer
                                  of both engines of group 0 stalled in mid-RUN
``top_safety_second_fault``       An engine upset in group 1, then a scheduler
                                  upset in a RUN pushed while the first fault
                                  is latched, which must abort it and keep
                                  code 1
``top_safety_fuse_engine``,       An engine or a scheduler upset in the header,
``top_safety_fuse_sched``         records, CRC and read-back of a FUSE PROGRAM:
                                  the command ends aborted, the segment stays
                                  uncommitted and FUSE LOAD skips it, and a
                                  later program appends after it and commits
                                  (DR-7)
``top_safety_sched_hold``,        A difference held for 5,000 cycles with
``top_safety_engine_hold``        commands queued (a stop line of the second
                                  scheduler inverted, or the reads in flight of
                                  group 0's second engine held at 1 while the
                                  first is idle): queued commands end only as
                                  aborted, STATUS, ABORT and the ``FAULT``
                                  register still work, and a clear is followed
                                  by the same fault until the release
``top_safety_infield_engine``,    An engine upset, a scheduler upset, a
``top_safety_infield_sched``,     comparator that misses its check, or both
``top_safety_infield_check``,     engines stalled, in the middle of an in-field
``top_safety_infield_watchdog``   window on every group: the mode ends with every
                                  collar functional and every memory holding its
                                  functional contents, and after the clear a
                                  transparent RUN passes
``top_safety_infield_memory``     A stuck bit found in an in-field window raises
                                  MEMORY and aborts nothing, a DIAG runs, and a
                                  later lockstep fault replaces the code and
                                  ends the mode
``top_protocol_error``            Frames forged onto the ring in mid-RUN (a stray
                                  acknowledgement, an unexpected DIAG fragment,
                                  a command out of sequence at the start of an
                                  epoch) raise LINK_PROTOCOL, and a lockstep
                                  fault while it is latched aborts again and
                                  keeps the code
================================= ===============================================

``review_por_startup`` takes a job while ``por_n`` holds the collars in reset,
and checks that the watchdog ends it as aborted with a WATCHDOG fault.
``safe_group`` runs the group unit alone against a model of the watchdog and
the fault lines, and checks the exact give-up cycle of every stalled job, also
of jobs open in the first and second cycle after a reset, with random stalls,
differences, link errors, in-field fails and resets. It also checks the
signature compare check: good chunks, a chunk with one bit that does not
differ, a bit above ``MISR_W`` that is ignored, a ``done`` after too few chunk
checks or none, an aborted job, and random chunk checks. ``group`` holds the
group's signature difference at zero in a signature job and checks
CHECK_MISSED, ``JR_CHECK_ERROR`` and the missing last signature. ``safe_central``
(``dv/unit/sched``) runs the central unit alone and checks ``fault``,
``fault_code`` and ``fault_abort`` in every cycle against a model of the
latch: a MEMORY code latched without an abort and replaced by any other code,
MEMORY and LINK_PROTOCOL in one cycle from a group line and from the link
centre, several codes in one cycle, a code in the cycle of a clear, and
20,000 random cycles of codes, link errors and clears. ``link_protocol``
checks which frames raise ``protocol_error``. The checker
``dv/sva/nmb_safe_chk.sv`` is bound to both units.
