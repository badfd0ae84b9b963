Scheduler
=========

The scheduler, ``nmb_sched``, runs the commands. It takes them one at a time
from the host's command queue, checks each word, carries out RUN, DIAG,
ANALYZE, REPAIR SOFT, FUSE PROGRAM, FUSE LOAD, INFIELD, CONFIG and SIGNATURE,
and writes exactly one completion record per command into the host's result
FIFO. For RUN it sends one job at a time to each group over the link, under
the power budget, keeps the per-memory result table and writes every job
result into the repair image. It also holds the configuration registers from
``0x024`` up and a shadow of the user microcode, which it copies to every
group. STATUS reaches it as a pulse beside the queue, and ABORT in its push
cycle. In-field events from the groups are kept per memory and written as
EVENT records whenever the FIFO has room.

The unit is split into a sequencer (``nmb_sched_ctrl``), the command decoder
(``nmb_sched_decode``), the RUN dispatcher (``nmb_sched_dispatch``) with its
pick pipeline (``nmb_sched_pick``), the result table (``nmb_sched_result``),
the registers (``nmb_sched_regs``), the ring side (``nmb_sched_ring``), the
repair image port (``nmb_sched_image``), the repair command sequencer
(``nmb_sched_repair``), the in-field mode (``nmb_sched_infield``), the
signature messages (``nmb_sched_sig``), the pending events
(``nmb_sched_event``) and the record writer (``nmb_sched_records``).
``nmb_sched_pkg`` holds their shared types and the constant tables computed
from the build configuration. Every output of ``nmb_sched`` is a function of
its inputs and its own registers, so the second copy in ``nmb_top`` runs in
lockstep with the first from the same inputs, as Safety unit describes.

Ports
-----

================= ======================== =====================================
Port              Type                     Description
================= ======================== =====================================
``clk``           in                       Clock
``rst_n``         in                       Synchronous active-low reset
``cmd``           ``nmb_cmd_if.sched``     Command queue head, ABORT and STATUS
                                           pulses, result FIFO, status
``regs``          ``nmb_reg_if.sched``     Register accesses from ``0x024`` up
``ring``          ``nmb_ring_if.sched``    Messages to and from the groups, stop,
                                           idle and unreachable lines
``repair``        ``nmb_repair_if.sched``  Image reads and writes, repair unit
                                           operations, ready, and ``hold``, the
                                           signature-fail flags
``fault``         in                       Latched fault, for ``FAULT`` and the
                                           status word
``fault_code``    in                       Its code
``fault_abort``   in                       Abort request of the central safety
                                           unit, high in the cycle after each
                                           cycle with a fault other than MEMORY
``fault_clear``   out                      Pulse: 1 written to bit 0 of ``FAULT``
``repair_ready``  in                       For the status word
``repair_error``  in                       For the status word
``fuse_status``   in                       ``FUSE_STATUS`` register value
``watchdog``      out                      ``WATCHDOG`` register
``fuse_prog``     out                      ``FUSE_PROG`` register
``fuse_sense``    out                      ``FUSE_SENSE`` register
``fuse_retry``    out                      ``FUSE_RETRY`` register, 8 bits
================= ======================== =====================================

Command sequence
----------------

The sequencer pops the head of the queue when it is idle, no ABORT or safety
abort is pending, the repair unit's ``ready`` is high and no microcode write
is settling (see below). The word is decoded in the next cycle and acted on in
the cycle after. A safety fault that arrives in the decode cycle is kept for
the action cycle, so that word completes with ``ABORTED`` like any running
command. A word that is invalid, refused with ``BUSY`` or killed by ABORT goes
straight to its completion record. CONFIG writes its register in the action
cycle. RUN starts the dispatcher and waits for it to finish. DIAG reads the
log of one memory entry by entry, and its payload takes the overflow flag and
fail count of the log's last answer, then fetches the memory's last signature
(see `Signature mode`_). ANALYZE, REPAIR SOFT and the fuse commands are handed
to the repair command sequencer, and SIGNATURE to ``nmb_sched_sig``. The
records of both pass through the sequencer.

The decoder also checks a user algorithm from the ``start`` entry. The register
block keeps, for every microcode entry, whether a complete algorithm starts
there (every entry up to the first last flag written). It updates this in the
cycle after a write, by a five-level prefix network. For INFIELD it also keeps,
for every entry, whether the algorithm from there can run transparently and
how many operations one word takes. That network joins the entries' spans
(ended, written and without pause, last write and its polarity, operation
count) over the same five levels, three before a register and two after it,
so its result follows a write by two cycles. The sequencer takes no command
from the queue in the cycle of a microcode write or the cycle after it, so
every command is decoded against the entries as written.

Records leave through one output register. A pending STATUS goes into it
before any other record, so a STATUS record is preceded by at most the one
record that was already waiting for the FIFO. The status word is taken when
the record is written. The sequencer stays in a record's state until the
register takes it, so a full FIFO stalls the command and nothing is lost.

Configuration registers
-----------------------

The host hands the address and write data of every APB transfer to the
register block in the transfer's setup cycle (``setup``, ``setup_addr``,
``setup_data``). The block decodes the address and checks the write there, and
keeps the result, the word indices and the data in registers. In the access
cycle ``wr_error`` therefore comes from those registers, and only a write to
``UCODE`` also looks at ``busy`` and ``infield`` of that cycle, because a
command can start between the two cycles. A write takes effect at the end of
its access cycle. A read samples the registers in its first access cycle and
returns ``rd_data`` and ``rd_error`` in the next, which is the wait state of a
configuration read. ``fuse_status`` enters the scheduler through a register,
so a read of ``FUSE_STATUS`` shows the value of the setup cycle.

The value checks of a write (no zero weight, no ``WATCHDOG`` value below
``WATCHDOG_MIN``) are functions of ``nmb_sched_pkg`` that the decoder also
applies to a CONFIG word, so both paths refuse the same values. The words read
back from ``FAULT``, ``FUSE_STATUS``, ``RESULT``, ``UCODE`` and ``SIG`` are
packed structs of ``nmb_pkg`` (``reg_fault_t`` and the like). ``SIG`` is
read-only, like ``RESULT``, so an APB write is refused and a CONFIG of it is
``INVALID``.

RUN dispatch
------------

At the start of a RUN every selected memory is marked pending, and every group
gets its remaining work counter, the sum of the word counts of its pending
memories, from a constant table. The counters change only when a memory is
dispatched, retired or given back after a refusal. The size order of each
group's memories is a constant, computed at elaboration from the geometry
table, with ties to the lower collar.

The choice of the next job runs through a pipeline of five registered stages,
so that neither the search over the collars nor the comparison across the
groups is one long path.

====== ============================================================
Stage  Result
====== ============================================================
0      For every memory, whether its weight fits the free budget and
       whether it exceeds the RUN budget
1      For every group, the largest fitting fresh memory (or the head
       of its refusal queue), and a memory to retire for the budget
2      Most remaining work among pairs of groups
3      Most remaining work among pairs of pairs
4      Most remaining work of all, with the lowest group to retire
====== ============================================================

The proposal at stage 4 is acted on only if nothing that the pipeline reads
changed while it was on its way: no dispatch, retirement, job result, held
weight released, weight written, group lost or microcode copy sent. Every such
change invalidates the stages, so each dispatch follows exactly the rule of the
specification for the state in which it is made. A dispatch therefore comes at
the earliest seven cycles after the last change, and jobs leave at most one
every seven cycles. Retiring a memory whose weight exceeds the RUN budget also
takes one pass, and writes ``OVER_BUDGET`` in the result table. In a RUN with
alg 2 a memory without compare data is retired the same way, with
``NOT_TESTED`` and without ``OVER_BUDGET``, also when its weight exceeds the
budget. Retirements go before dispatches, from the lowest group and collar up,
so at the start of a RUN the ``RESULT`` entries of over-budget memories change
in that order. The result table registers every write at its input and changes
one cycle after the dispatcher writes it.

A dispatch sets its group's job and reserved weight in its own cycle, and a
retirement decides its result table write there too. Both update the memory
flags, work counters, refusal queues and the RUN's counts in the next cycle,
from registers, because the decision comes late in its cycle and would otherwise
drive the flags of every memory. The pipeline reads that state again three
cycles after the decision at the earliest. The end of a RUN sees the memory
flags with the update applied, and a drop never meets it.

A job result is taken in one cycle and lands on the job flags, counters,
refusal queues and result table in the next, also from registers, so the
group of the message that the ring side holds reaches none of them in the
cycle of the take. Its image update leaves in the cycle of the take. No result
is taken while a retirement lands, no group is dropped while a result lands,
and the result's group holds no weight if a stop comes as it lands or as it is
taken.

A group is free when it has no job, no held weight and no microcode copy still
to send, and has not been lost in this RUN. The link's readiness is not part of the pass, because it changes with
every message and would keep invalidating it. If the chosen group's link is
not ready, the proposal waits for it. The proposal also waits for the image
entry of its memory, which ``nmb_sched_image`` fetches as soon as the memory
appears at stage 4, so the read overlaps the pass. The job carries the entry's
allocation as ``kept``. In a re-test pass the job also takes its algorithm,
backgrounds, ``start`` and pause from the entry's setting for the pass (see
`Repair commands`_).

The link's ready lines enter the scheduler through a register loaded from
``dn_ready_next``, so the register equals ``dn_ready`` in every cycle.
The ring side holds one outgoing message, which it loads only into an empty
port. It keeps a registered copy of the link's ready lines, in which a group
whose message has just left or that is being stopped counts as not ready. A
microcode copy is chosen only for a group whose registered line is high, and
the dispatcher waits for the same line before it offers a job. A DIAG request
or an in-field frame is loaded without that check and waits in the port. The
link's ``dn_ready`` therefore reaches only the hand-over of the held message.
A message loaded for a group that the link lost in the meantime is withdrawn
with the loss.

The weight of a dispatched job is reserved until its result is taken. A refused
job puts its memory at the end of its group's refusal queue, which is served
only after every fresh memory of the group. The third refusal makes the memory
not tested. The first job of a RUN in each group carries ``clear_log``.

Border registers
----------------

``abort`` from the host, ``fault_abort`` from the central safety unit and
``unreachable`` from the link each pass through a register at the border of
``nmb_sched``, so both copies act on the same registered values and no path
from those units reaches the scheduler's logic. The host drives ``abort`` in
the push cycle of ABORT and loads its kill count in the same cycle, so the
host and both copies act on ABORT in the abort cycle. A safety fault acts in
the cycle after ``fault_abort``, and a lost group one cycle after the link
raises ``unreachable``. The status word shows ``unreachable`` from the same
register.

Stops and held weight
---------------------

ABORT raises the ``stop`` request of every group to the link for one cycle,
in the cycle after the abort cycle. In the abort cycle no job is loaded for
the link, and a job, DIAG request or in-field frame that is still waiting for
it is withdrawn, so a withdrawn job counts as never started. A job that the
link takes up to and including the abort cycle has left. The stop line and
the link's epoch stop it on the ring, and it counts in no field. Every group
with a job holds its weight from the abort cycle. The dispatcher then sweeps
the groups, one per cycle, from the cycle after the abort cycle, so the sweep
comes after every hand-over. Open jobs become ``ABORTED``, and waiting
memories become ``ABORTED`` and count as not tested. The RUN then completes
with ``ABORTED``, followed by the completion of each ABORT and then of each
killed queue word.

A result that the ring side holds in the abort cycle was taken at the up port
before that cycle, so it must count as tested. The dispatcher takes it in the
abort cycle, or as soon as it can if a retirement lands or the image port is
busy then, and takes no other result until the sweep has run. The sweep waits
for that result to land and starts in the cycle after the landing, so the
result's write to the result table and its count never meet a drop. A
result landing in a sweep cycle would lose its result table write to the drop
of that cycle. When the ring side holds no result in the abort cycle, the
sweep starts in the next cycle.

The dispatcher ends a RUN once its last result has landed, and the sequencer
offers the completion record a few cycles later, once the image holds the
last result (see `Repair image`_), by which time the result table has taken
every write too. An ABORT or fault that acts in between finds nothing to
sweep. The sequencer remembers it and completes the RUN with ``ABORTED``,
with the counts as they stand, because the RUN is the running command until
its record is offered.

A group whose ``unreachable`` line rises during a RUN is dropped for the rest
of the RUN. Its open job and its waiting memories are not tested, and the
weight of its open job is held. The link stops such a group itself and keeps it
stopped. A message to it that the link has not taken yet is withdrawn, so that
it cannot block the messages to other groups, and a DIAG of the group completes
with ``NOT_TESTED``. At the start of each later RUN, DIAG, ANALYZE, REPAIR
SOFT and INFIELD the scheduler stops every unreachable group once more, which
tells the link to try it again.

A held weight is released when the group's ``idle`` line is high at least 16
cycles after the stop, or 1024 cycles (``STOP_BOUND``) after it. The 16 cycles
cover the time that the link takes to see the stop and lower ``idle``.

Repair image
------------

``nmb_sched_image`` owns the scheduler's side of the image port. It keeps one
read in flight and grants the read port to a job result first, then to the
repair command sequencer, then to the dispatcher's prefetch. The prefetched
entry is dropped at the start of every RUN and re-test pass, and whenever the
entry is written. Every prefetch read is loaded into the buffer, and one that a
write or a new RUN has overtaken leaves the buffer empty.

A job that passes or fails in a RUN is written back by read, merge and write,
one result at a time. The dispatcher takes no further job result until the
write is done, and a RUN completes only once its last result is in the image.
The merge follows the specification (allocation, worse verdict, tested set,
analysed cleared, failing settings added). In a re-test pass only a failing job
is written, and it replaces the verdict and the allocation. A result with the
signature bit is never written into the image.

The failing settings hold the March C flag and backgrounds, the transparent
flag, two slots and the lost flag. A slot keeps one setting of alg 1 or 3 by
its key (alg 3 or not, ``start`` and pause, 30 bits) with the union of its
backgrounds. The dispatcher gives a failing job of alg 1 a ``start`` of zero.
As the entry arrives, the key of the job is compared with both slots and the
two matches are registered with the entry. The merge is made from those
registers in the next cycle, so a write-back takes one cycle more than the
read and write alone. A job of alg 1 or 3 joins the used slot that it matches,
else the lowest unused slot, and else sets the lost flag.

A slot of alg 3 names its code only by ``start``, so a microcode write makes
every used slot of alg 3 stale and its memory lost. The image is not swept for
them. Instead the port keeps one code-stale flag per slot and memory (256 flops
in the large build), which a microcode write sets for every slot, one cycle
after the write, and which is cleared when a failing job takes that slot while
it is unused. A job that joins a used slot leaves its flag as it is, so a
stale slot stays stale. The port shows the repair command sequencer the stale
slots of each entry that it reads (used, alg 3 and flag set), and a lost flag
that is the stored flag or any stale slot. The merge writes that lost flag
back into the entry, and the sequencer uses it for its VERDICT records, its
write-back and the REPAIR SOFT decision. The flags of the entry read are
selected one cycle after the read is granted, from the memory number of the
read in flight, so only an AND-OR of a few bits is added to the image data.
The repair unit returns read data two cycles after the grant at the earliest,
which the checker asserts.
The flags are right only because a microcode write never meets an image read
or write-back. APB refuses a write while a command runs, a RUN completes only
after its last write-back, and CONFIG is a command of its own. The checker
asserts this. ``rst_n`` clears the flags, and the image that the repair unit
rebuilds then has no failing settings.

Repair commands
---------------

``nmb_sched_repair`` carries out ANALYZE, REPAIR SOFT and the fuse commands.
It walks the memories in order, one image read at a time, and skips a memory
that is not in the set of the step in one cycle.

ANALYZE reads each memory of the selected groups, writes its VERDICT record and
a SPARE record for each used or defective spare, and writes the entry back with
``analysed`` set. The records show the entry as it was read, except that a
memory whose signature-fail flag is set reads unrepairable with the signature
bit, and counts as unrepairable.

REPAIR SOFT keeps five flags per memory: took part, in the current round,
failed in the round, a re-test not run, and repaired. A round reads every
candidate and starts ``RO_SHIFT`` when at least one memory takes part in it,
also when none of them has a setting to re-test. A stale slot is never
re-tested, and a memory with neither the March C flag nor a used slot that is
not stale is marked not run as it is read. The round then
runs three re-test passes, March C, slot 0 and slot 1. Before each pass it
reads the entries of the memories still in the round, marks those that hold
the pass's setting (a slot that is not stale) and sums their word counts per group. A pass that marks no
memory is skipped. Otherwise the pass starts the dispatcher with that memory
set, the ``BUDGET`` register and the pass number, and each job takes the
algorithm, backgrounds, ``start`` and pause of its own memory's setting, so the
jobs of one slot pass can run alg 1 and alg 3. The March C job has ``start``
and pause zero. The repair sequencer learns the outcome of each re-test from
the result table writes. After the last round, a final walk writes one VERDICT
record for every memory that took part, and clears the verdict, ``tested``,
``analysed`` and failing settings of the repaired ones. A memory whose lost
flag is set is never repaired. When it passed every re-test it counts as not
run, and its entry is left as it was.

The walk's set of memories and the five flags hold one bit per memory. A
command start, the end of a walk and the end of a re-test pass register only
which update of them is due, and the set and the flags take it in an apply
cycle (``S_APPLY``) before the next walk, so that the sequencer's decisions
drive a few flops and not the bits of every memory. The apply cycle changes no
count, record or outcome.

Every analysed memory whose signature-fail flag is set, whatever its verdict,
is marked as taking part in the first round, but it is never shifted or
re-tested and it counts as not repaired. Its VERDICT record then reads
unrepairable with the signature bit. The repair unit leaves it out of the
shift because ``hold`` carries the flags, so its collar keeps its own repair.

FUSE PROGRAM and FUSE LOAD start their operation, wait for ``done`` and
complete with its code and with ``done_info`` in bits 51:20.

============================ ==============================================
Step at ABORT                Action
============================ ==============================================
Image walk                   Stops after the read or write under way
Record waiting for room      Dropped
``RO_SHIFT``, FUSE LOAD      The operation runs to its end
FUSE PROGRAM                 ``abort`` is pulsed once, then ``done`` is awaited
Re-test pass                 The dispatcher sweeps the groups as in a RUN
============================ ==============================================

The command then completes with ``ABORTED``.

In-field mode
-------------

``nmb_sched_infield`` holds the time base, a 32-bit count of ``clk`` cycles
that is zero in the first cycle after ``rst_n``, as in every group. The
decoder refuses an INFIELD word unless the algorithm is 2, or 3 with a
transparent user algorithm, the window covers one word, and the period shifted
right by ``log2(NUM_GROUPS)`` holds the window bound ``W + ((W >> 1) << 3) +
64``. The bound is a 14-bit sum of three terms, and the check has no
divide. While the mode
runs, the decoder turns every valid RUN, ANALYZE, REPAIR SOFT, FUSE PROGRAM,
FUSE LOAD, INFIELD and microcode CONFIG into a ``BUSY`` completion, and the
register block refuses APB writes to ``UCODE``.

When the sequencer acts on INFIELD (time t, two cycles after the pop), the
unit raises ``infield`` and loads the first window time ``t + 4096``. It then
walks the groups in order. A selected group gets its frame through the ring
side, which offers it after microcode copies, jobs and DIAG requests. After
every group, selected or not, the first window time grows by one period slice,
so group g gets ``t + 4096 + g x slice`` from adds alone. The next group's time
is kept in a register and the slice is added in two registered halves, so the
walk waits three cycles after the start and one cycle after every group. The
time registers take each step in that waiting cycle, from a registered copy of
the step, because the ring side's ready line arrives late in the cycle and
would otherwise select all 64 of them.

The link has no acknowledgement line of its own. It holds ``dn_ready[g]`` low
from the transfer of a frame until the group acknowledges it, so a frame
counts as acknowledged when ``dn_ready[g]`` is high again after the transfer.
INFIELD completes with ``OK`` once every frame is acknowledged. A selected
group that becomes unreachable before its frame is acknowledged (still to be
offered, queued, in flight or unanswered) makes it complete with
``NOT_TESTED``. The mode ends on ABORT or a safety
fault other than MEMORY (both reach the unit as ``abort``) and on ``rst_n``. A
frame that has not left at ABORT is withdrawn with the other messages.

Events
------

The ring side takes an ``UP_EVENT`` message in every cycle, also while it
holds a job result for the dispatcher, and passes it on through one register.
``nmb_sched_event`` keeps one pending event per memory in flops: the address,
element and background of the first frame and a count that adds the count of
every later frame, saturating at 255. Each frame is registered once more, with
its memory decoded one-hot, and every memory has its own count adder, so no
frame's lookup reaches the 128 entries. A second array holds the numbers of the
pending memories in the order in which they became pending, so a memory is in
it at most once and it never overflows.

The oldest pending event is offered to the record writer, which takes it only
when the FIFO has room, no STATUS record is due and the sequencer offers no
record. While the FIFO is full the frames therefore keep merging. The oldest
event is not offered in a cycle in which a frame merges into it, so its record
never leaves in the cycle its count changes, and the store never waits for the
record writer. Pending events are kept when the mode ends and are cleared only by ``rst_n``.

Microcode copies
----------------

Every microcode write, by APB or CONFIG, marks the entry for every group. The
ring side sends the marked entries of a ready group, lowest first, with the
value the shadow holds when the message is loaded. A group gets no job while it
has a marked entry, so its jobs always find the user algorithm of the RUN.
Microcode writes by APB are refused while a command runs, so no entry is
marked during a RUN.

The link drops the command it holds for a group when the group is stopped. The
ring side therefore follows, for every group, the copy that the link took
until the group's ready line is high again, which the link holds low until the
acknowledgement. A stop of the group, or its loss, before that marks the entry
again, and the copy is sent once the group is ready.

Signature mode
--------------

Each job carries the signature bit when the RUN has the ``misr`` bit or its
memory has no compare data (``NO_COMPARE`` of ``nmb_sched_pkg``, from the
build table). A re-test of REPAIR SOFT is always a compare job. A job result
with the signature bit counts as a RUN counts its code (pass tested, fail
tested and failed, ``JR_NO_SIGNATURE`` not tested), writes fail count and
overflow zero, and leaves the image alone.

The result table keeps, per memory, the signature-fail flag and the setting
(algorithm, ``start``, background mask) of the job that set it. A result
landing from a signature job sets the flag with the RUN's setting when it
fails and clears it when it passes. A compare job of a RUN that passes or
fails clears it when its setting covers the stored one, unless that setting
has alg 3 and the microcode was written since the job that set the flag. Each
memory has a code-stale flag for this, set by a microcode write and cleared
when a failing signature job sets the flag while it is clear. A failing job
that finds the flag set replaces the setting and leaves the mark. The landing
write is
registered at the table's input, and each entry compares its own setting with
the registered job setting, so no entry is selected by a long path. A re-test
never meets a set flag, so its result leaves the flags alone. The setting
stays in ``SIG`` after the flag clears. The flags also reach ANALYZE, REPAIR
SOFT and, as ``hold``, the repair unit.

``nmb_sched_sig`` sends a SIGNATURE chunk as a ``DN_SIGNATURE`` message and
the fetches of DIAG as ``DN_SIG_FETCH`` messages. Like a job, a message is
offered only while the group's registered ready line is high and the group has
no microcode copy left to send, and the ring side gives copies the port first.
A copy that waits for its group's link therefore always leaves ahead of a
chunk write. The link takes one command per group until the group
acknowledges it, so a key written by a SIGNATURE that follows a microcode
write reaches the group after that write's copy and is kept. A DIAG request or
an in-field frame, by contrast, is loaded without these checks and could pass
a copy that waits.

SIGNATURE completes with ``NOT_TESTED`` at once when the memory's group is
unreachable. Otherwise its chunk counts as acknowledged when the group's
``dn_ready`` is high again after the transfer, as for an in-field frame, and
the command then completes with ``OK``. A loss of the group before that gives
``NOT_TESTED``, and ABORT or a safety fault gives ``ABORTED`` and withdraws a
message that has not left.

After the log entries DIAG fetches chunk 0 of the last signature, and while
the answers (``UP_SIGNATURE``) are valid it writes each chunk's SIGNATURE
record before it fetches the next, so the result FIFO paces the fetches as it
paces the log entries. Bits above ``MAX_WIDTH`` are cleared in the records.
Bit 22 of the payload is set once the first SIGNATURE record is written, and
bit 21 is the matched flag of the answer to chunk 0.

Timing
------

The scheduler was synthesized alone for the large build at the slow corner,
from the file list of the build, on a version that already had the border
registers but not yet the register cuts described in Synthesis and timing,
under Central endpoints cut with registers:

.. code-block:: sh

   make synth-unit UNIT=nmb_sched

=================== ============
Figure              Large build
=================== ============
Cells               72,526
Registers           15,584
Area (um2)          10,021
Slack at 1,876 ps   32 ps
=================== ============

The slack is the layout estimate. The pending events take about 5,000 of the
registers. ABORT, the safety abort and ``unreachable`` enter through the
border registers, so no path from a unit input reaches the dispatcher, and
the paths from those inputs were not among the 5,000 worst endpoints (the
last of them had 474 ps without wire delay). Without wire delay the
dispatcher kept 158 ps, the ring side 240 ps and the in-field unit 81 ps. The
pending events missed the ideal clock by 3 ps, on a path that started in the
ring side's event register. The figures of later versions, the whole design
included, are in Synthesis and timing.

The searches of the pick pipeline's stage 1 select the first memory as a
one-hot vector and OR the chosen fields together, because a chain of
multiplexers after the search missed the clock.

Tests
-----

The unit testbench (``dv/unit/sched``) connects ``nmb_sched`` to stand-ins of
the host, the link and the groups, and checks it against a model written from
the specification. Run it with ``make test-sched`` (small build, seeds 1 to 3)
and ``make test-sched_large`` (large build, seeds 4 and 5). ``+test=NAME``
runs one scenario, and ``+verbose`` prints every record and link message.

=================== ==============================================================
Scenario            Checks
=================== ==============================================================
``registers``       Reset values, read-back, refused accesses, fault clear, CONFIG
                    against APB in one cycle, ``WATCHDOG`` values from 0 to 65535
                    around its minimum by APB and by CONFIG
``validation``      Directed and random command words against the model's reading
                    of the validation rules, with every valid RUN, DIAG and CONFIG
                    carried out
``order``           With results given one at a time, every dispatch is the
                    model's pick (most work, largest fitting memory), clear_log,
                    job fields, a weight change during a RUN
``refusal``         Refused memories taken after the rest of their group, at most
                    twice
``budget``          Random weights, budgets, answers and link readiness, the drawn
                    weight against the budget at every dispatch
``retire``          Over-budget memories retired lowest group and collar first
``ucode``           Shadow and written flags, copies to every group ahead of jobs,
                    user algorithm checks, writes refused while busy
``diag``            Entries in index order, a full log, backpressure, a group lost
                    while waiting and while writing, the log's own count and flag
                    with an entry and without one
``status``          Status word contents, STATUS behind a stalled DIAG
``abort``           Running command, ABORT and killed words in order, a job
                    withdrawn, held weight in the next RUN, two ABORTs, ABORT in
                    DIAG
``abort_dispatch``  The abort cycle from three cycles before a dispatch to three
                    after it, with the link taking the job at once and holding
                    it for ten cycles: the stop cycle, the job withdrawn or
                    stopped on the ring, the counts and outcomes. A RUN behind
                    ABORT and a safety fault in the quiet interval, with no job
                    sent. Then a RUN of every memory
``abort_result``    ABORT pushed, and ``fault_abort`` raised, from one cycle
                    before to two after the take of a failing result at the up
                    port, with a job of another group still open. A result
                    taken before the abort cycle counts as tested
``abort_queue``     A word popped in the push cycle of ABORT and in the cycle in
                    which ``fault_abort`` rises, a word queued at the start of the
                    abort cycle and words pushed in it and after it
``ucode_stop``      Microcode copies on the link when ABORT stops every group,
                    with the link dropping a copy not yet acknowledged, then a
                    user algorithm RUN that checks every group's entries
``unreachable``     Weight held until idle or for ``STOP_BOUND``, memories not
                    tested, the group tried again at the next RUN
``analyze``         Records of random image entries, one group and all, the kept
                    allocation of every job and the image after RUNs, ABORT while
                    records wait
``settings``        One memory's failing settings through failing RUNs: a slot
                    that keeps its ``start`` and pause through March C fails, two
                    masks merged in one slot, a second key in the free slot, a
                    third key that sets the lost flag, the transparent flag,
                    then ANALYZE and REPAIR SOFT with and without the lost flag
``ucode_lost``      Memory 15 fails up(w1), up(r1) on its spare row, the code
                    is changed before REPAIR SOFT, and the memory counts as
                    not run with the lost flag in its VERDICT records and no
                    re-test of the stale slot. A memory with March C and a
                    stale slot whose code lost its last flag, and one with a
                    stale slot and a slot taken after the write, re-test
                    only March C and the fresh slot and are not run. A
                    failing RUN of the same setting joins the stale slot, and
                    a slot taken after the write is repaired
``repair``          Re-test jobs and their fields, a pass per slot with alg 1
                    and alg 3 jobs in one pass, lost flags, three rounds,
                    unrepairable re-tests, the shift of a round whose only
                    memory has no setting to re-test, random participants and
                    answers, a memory over budget, a chain error, ABORT in a
                    pass and in the shift
``fuse``            Codes and payloads, ABORT in FUSE PROGRAM and FUSE LOAD, no
                    command taken while the repair unit is not ready
``retry``           ANALYZE and REPAIR SOFT stop an unreachable group
``infield``         Accepted and refused INFIELD words (each check, the period at
                    the bound and one below, user algorithms), the frames and
                    first window times, completion after the last
                    acknowledgement, ``BUSY`` for each refused command, STATUS,
                    DIAG and CONFIG during the mode, ABORT while frames wait, a
                    safety fault, a group lost before its acknowledgement
``events``          Merged events with the FIFO full for 3,000 cycles, saturated
                    counts, every memory pending at once, events kept past ABORT,
                    events under a slow FIFO between STATUS and DIAG records
``diag_lost``       A group lost while its DIAG request waits behind microcode
                    copies at the link's port, and while the records of an entry
                    wait for room: whole entries in index order, then
                    ``NOT_TESTED`` with the entries streamed, and the group
                    tried again at the next DIAG
``ucode_pending``   A microcode copy held back by one group's link, written by
                    APB and by CONFIG: that group gets no job until the copy
                    leaves, and the first job of the RUN goes to the other group
``signature``       SIGNATURE and RUN words against the model's reading of the
                    rules (memory, chunk, width, key, unused bits, ``misr`` with
                    alg 2), the frame of each, completion after the
                    acknowledgement, during INFIELD, to an unreachable group,
                    a group lost before its answer, ABORT before the answer and
                    at the port
``sig_results``     RUNs with the ``misr`` bit and random outcomes, compare RUNs
                    that cover the failing settings or not, a memory without
                    compare data, transparent RUNs, counts, ``RESULT``, ``SIG``
                    and the image, then ``rst_n``
``sig_code``        A failing signature of alg 3 that a covering compare RUN
                    does not clear after a microcode write, a second failing
                    signature that replaces the setting and keeps the mark, a
                    passing signature that clears the flag, a failing one
                    that a compare RUN then clears, and a setting of alg 1
                    that stays covered across a write
``sig_repair``      ANALYZE and REPAIR SOFT with failed signatures of a
                    repairable memory and of one without compare data, the
                    shift left out for them, a covering compare RUN that clears
                    the flag
``sig_diag``        SIGNATURE records after the entries for each outcome, no
                    record without a signature or after an aborted job,
                    backpressure, the group lost during a fetch, ABORT while the
                    records wait
``sig_ucode``       A key written right after a microcode write (APB, CONFIG)
                    while the group's link holds the copy back: the copy
                    arrives first and the key is kept
=================== ==============================================================

The repair unit's stand-in holds the image in a RAM with reads two cycles
deep and random backpressure, finishes each operation after a random delay and
applies the shift and load to the image as the repair unit does. The model of
the image is written from the specification, and the image is compared with it
after every command. A lost flag that a microcode write set is compared in the
records at once, and in the image only once the unit has written the entry
back. Random entries are loaded into the image with no microcode write since
the unit's last reset, and the testbench resets the unit first where needed,
because a loaded slot stands for one that a RUN took after every write. The
shifts of every REPAIR SOFT are counted against the model's rounds. The link
stand-in holds a group's ready line low after an
in-field frame until a random acknowledgement time, as the link does, and
reports event frames through the up port. It can also hold one group's ready
line low, or raise the ready lines in one cycle out of N only, so that a
message waits at the port. For the microcode writes that a scenario marks, it
tracks the copies that each group has still to send, and the model leaves such
a group out of its pick. For signature mode it takes each SIGNATURE chunk as
an in-field frame, with a random acknowledgement time, and checks there that
the group holds every microcode copy. It keeps each memory's key, which a copy
clears when its algorithm is 3, and the last signature of each signature job
with random contents, which it returns to the fetches. The testbench keeps its
own time base and its own model of the pending events.

The checker ``dv/sva/nmb_sched_chk.sv`` is bound to every ``nmb_sched``. It
checks that records and messages are held until taken, that every dispatch
fits the budget, goes to a free group, takes a pending memory and follows its
group's microcode copies, that no memory is retried more than twice, that a
held weight is released within the bound, that the STATUS and ABORT
counters never reach their limit, that no command is taken while the repair
unit is not ready, that the image port is left alone while a repair
operation runs, and that a microcode write meets no image read or
write-back. For the in-field mode it checks that every
event frame is taken in its cycle, that the order of pending memories holds
each of them once, that no job leaves while INFIELD runs and that no in-field
frame leaves outside the mode. It also checks that a SIGNATURE chunk never
leaves for a group with a microcode copy still to send.
