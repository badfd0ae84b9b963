Formal proofs
=============

Seven blocks are proved with SymbiYosys: the host's command and result FIFO,
the JTAG push crossing, the link node, the fail log, the redundancy analysis,
the signature unit and the scheduler's dispatcher. Three more proofs cover the collar's ownership of
the memory port, the engine's watchdog and the length of an in-field window.
Each has a harness in ``dv/formal/`` that instantiates the RTL by its ports,
drives the inputs under assumptions that follow the interface specification,
and checks the outputs against a small reference written from the
specification. The same properties are written as concurrent assertions in the
bound checkers of ``dv/sva/``, so they also run, in the simulator and in
Verilator, in every test whose testbench contains the unit.

Most proofs are by induction. Where the reference alone is not inductive, the
harness also states how the block's own registers follow the reference (the
assertions named ``i_*``). These are proved like every other assertion, so
they add nothing to the assumptions. Apart from them, only the fail log,
redundancy analysis and signature unit harnesses read registers inside the
block, because the log's entries and records, the analysis's CAM and the
signature register have no port.

The fail log is proved in a configuration of its own,
``dv/formal/cfg/nmb_cfg.sv``, which takes the place of a build's
configuration package. It has one group of two collars, 4-bit words, 5-bit
addresses (one bank bit, two row bits and two column bits), a fail log of 8
entries, and one spare row and one spare column as in the small build. The
signature unit is proved in it too, where the signature has 4 bits and one
chunk.

Running the proofs
------------------

Run ``make formal``. Every task of every ``dv/formal/*.sby`` file runs, and
the target fails unless each task ends in PASS. ``make formal-<name>`` runs
the tasks of one file, for example ``make formal-diag``. The ten files hold
29 tasks. A counterexample, an undecided proof, a crash or the time limit of
900 seconds per task is a failure. The logs and traces are placed in
``build/formal/``.

Results
-------

An induction proof of depth N holds for every reachable state, not only for
the first N cycles. A cover task searches the first N cycles for a trace that
reaches each cover point, which shows that the proof's assumptions leave the
case open.

======================== ============================== ======================= =========================
Harness                  Size                           Engine                  Result
======================== ============================== ======================= =========================
Host FIFO                3-bit words, depth 4           PDR                     Proved, unbounded
Host FIFO                3-bit words, depth 8           PDR                     Proved, unbounded
Host FIFO, covers        3-bit words, depth 4           BMC, 16 steps           Last word popped under a
                                                                                push at step 3, full at
                                                                                step 6, drained at step
                                                                                10
JTAG push crossing       Full size, command channel     PDR                     Proved, unbounded
JTAG push crossing,      Full size                      BMC, 80 steps           All three reached
covers
Link node, acceptance    Small build, group 0           Induction, 20 steps     Proved, unbounded
Link node, order         Small build, group 0           Induction, 20 steps     Proved, unbounded
Link node, covers        Small build, group 0           BMC, 40 steps           Gap refused, signature
                                                                                write and fetch handed
                                                                                over at step 20, repeat
                                                                                acknowledged at step 34,
                                                                                second command
                                                                                acknowledged at step 36
Link node, order covers  Small build, group 0           BMC, 36 steps           Repeat acknowledged at
                                                                                step 34
Fail log and read-out    Proof configuration, 8         Induction, 3 steps      Proved, unbounded
                         entries
Fail log, covers         Proof configuration, 8         BMC, 16 steps           Answer under a fail in
                         entries                                                every cycle at step 9,
                                                                                full log at step 13,
                                                                                lost fail and merge
                                                                                after overflow at step
                                                                                14
Redundancy analysis      Small build, one spare row     Induction, 8 steps      Proved, unbounded
                         and column
Redundancy analysis,     Small build, one spare row     BMC, 24 steps           Fail on a loaded row
covers                   and column                                             and spares exhausted at
                                                                                step 14, two points and
                                                                                both spares new at step
                                                                                15, a job of 10 fails
                                                                                at step 19
Scheduler budget         Small build, dispatcher and    Induction, 10 steps     Proved, unbounded
                         pick pipeline
Scheduler budget, covers Small build                    BMC, 40 steps           Two memories at step 17,
                                                                                dispatch beside a held
                                                                                weight at step 18
Collar ownership         Small build, memory 9 (68      PDR                     Proved, unbounded
                         words of 1 bit, latency 1)
Collar ownership         Small build, memory 14 (80     PDR                     Proved, unbounded
                         words of 12 bits, latency 3)
Collar, covers           Small build, memory 9          BMC, 24 steps           Request served after
                                                                                waiting at step 4,
                                                                                write-back at exit and
                                                                                in reset at step 6,
                                                                                signature read of a
                                                                                nonzero word at step 8,
                                                                                grant in the last enter
                                                                                cycle and refusal at
                                                                                step 17
Engine watchdog          Small build, group 0, any      Induction, 4 steps      Proved, unbounded
                         ``WATCHDOG`` from 64
Engine watchdog, covers  ``WATCHDOG`` 8                 BMC, 32 steps           Give-up after a read or
                                                                                write at step 19
Watchdog, silent collar  ``WATCHDOG`` 64, one March C   BMC, 140 steps          Job ended after both
                         job, no answer                                         give-ups at step 135
In-field window bound    Small build, group 0, 64-word  BMC (ABC), 120 steps    No failure in 120 steps
                         memories, window 9
In-field window bound,   Same, user algorithm of one    BMC (ABC), 120 steps    No failure in 120 steps
one-operation words      read element
In-field window, covers  Same, one start, latency 3,    BMC, 45 and 95 steps    Refusal in the last
                         enter decided in cycle 16                              enter cycle, window end
                                                                                29 cycles after the
                                                                                window time (step 38),
                                                                                word tested, window end
                                                                                82 cycles after it
                                                                                (step 91)
Signature unit           Proof configuration, 4 bits,   Induction, 3 steps      Proved, unbounded
                         one chunk, two memories
Signature unit           Small build, 72 bits, two      Induction, 3 steps      Proved, unbounded
                         chunks, eight memories
Signature unit           Large build, 144 bits, three   Induction, 3 steps      Proved, unbounded
                         chunks, 16 memories
Signature unit, covers   Proof configuration            BMC, 20 steps           Write held at step 4,
                                                                                abort and fetch in the
                                                                                store at step 7, every
                                                                                outcome at step 8,
                                                                                matched fetch at step 10
Signature unit, covers   Small build                    BMC, 20 steps           Write held at step 4,
                                                                                abort and fetch in the
                                                                                store at step 9, every
                                                                                outcome by step 12,
                                                                                matched fetch at step 14
======================== ============================== ======================= =========================

``make -j2 formal`` took five minutes of wall time and seven and a half
minutes of CPU time on a machine shared with other work. The collar, watchdog
and window proofs take most of it. Their longest tasks are the window's
bounded proof, the watchdog's cover of a silent collar and the window's cover
of a tested word, and their other tasks take under half a minute each. The
fail log and redundancy analysis proofs take under a minute of CPU time
together. ``make formal-misr`` takes two minutes, most of it the induction in
the large build.

Host FIFO
---------

``nmb_host_fifo`` is proved against a reference queue that holds the pushed
words in order. The host never pushes into a full queue and never pops an
empty one, and the harness assumes the same. The proof shows the following
at every cycle after reset:

- ``count`` equals the number of words in the reference queue and never
  exceeds the depth, so full and empty are exact.
- ``filled`` is high exactly when the reference queue holds a word.
- When ``count`` is not zero, ``head`` equals the oldest word of the
  reference queue, so no word is lost, repeated or reordered.

``head`` is a register. It loads at a push into an empty FIFO and at every
pop, from the pushed word while the FIFO holds fewer than two words and from
the storage otherwise. The cover task reaches a pop of the last word under a
push, in which the pushed word becomes the head at once.

The FIFO has no configuration of its own beyond ``WIDTH`` and ``DEPTH``, so
depth 8 is the command queue as built. The result FIFO (depth 32, 64-bit
words) is checked in simulation only.

JTAG push crossing
------------------

``nmb_host_cdc`` is proved at its ports with both clocks. The harness builds
them from the proof's own step:

- ``clk`` toggles at every step.
- ``tck`` holds each level for at least eight steps, so ``clk`` runs at least
  eight times as fast, and it can stop at any time.
- The TAP outputs (``cmd_update``, ``cmd_shifted``, ``tap_reset``,
  ``res_capture``, ``trst_n``) change only at rising ``tck`` edges, and
  ``cmd_update`` is never high in Test-Logic-Reset.
- Every flop of the crossing starts at an arbitrary value, as after power-up
  with ``tck`` stopped. Only ``rst_n`` is low for the first two ``clk``
  cycles, and every later ``rst_n`` lasts at least two cycles.
- The host takes a word in the cycle it is offered or, as when APB pushes in
  the same cycle, in the next one. Its answers are unconstrained.

The solver picks one Update-DR to watch and marks its word with bit 63, which
no other word carries. The proof shows that a word with the mark is taken by
the host only if the following all hold:

- It is the watched word, written by that Update-DR.
- It was not taken before, so a command is pushed at most once, also across
  a TAP reset.
- ``rst_n`` was not low at the Update-DR, so a command written during reset
  is dropped.
- No ``rst_n`` came after its request was raised, which is by the first
  ``tck`` edge after Update-DR. A request that is high when ``rst_n`` rises
  is refused.

Because the watched Update-DR is any one the solver chooses, the proof holds
for every command. A cover shows that a command can be pushed after a reset
that falls between its Update-DR and the next ``tck`` edge. Its request rises
only at that edge, after the reset, so the command is pushed like one written
after the reset.

Link node
---------

``dv/formal/nmb_link_node_formal.sv`` places the node of group 0 in the small
build with its own timeout. The ring input, the stop, idle and fault lines
and the group's readies are free. The group offers no message, so the node's
sending side stays idle. Two decoders of the harness
(``nmb_link_frame_formal``) follow the slots on the ring input and output.
They count beats from ``start`` and compute the CRC-16 of the link
specification bit by bit, independently of the node's byte-wide step.

The ring input is free under these assumptions:

- ``rst_n`` is low in the first cycle and every reset lasts at least two
  cycles.
- Slot starts are at least one slot length (15 beats) apart, and no slot
  starts while ``rst_n`` is low or in the cycle after.
- A slot whose check beats are good never carries an acknowledgement or a
  fragment of group 0, because only the node of the group writes those.

Any beat of any slot may be corrupted. A slot whose check fails is free in
every field, so the proof covers every error that the CRC finds. Errors that
the CRC misses (about 1 in 65,536 of the patterns outside the classes that the
link specification lists as always found) are outside the assumptions.

The acceptance task compares the node with a reference receiver written from
the link specification. The reference toggles its epoch on every rise of the
stop line, clears its sequence numbers and drops its held command there, and
takes a slot with good check beats that is a ``CMD`` of group 0 in the
current epoch, outside a stop, as follows:

========================================= ===================================
Frame                                     Outcome
========================================= ===================================
Expected ``seq`` and a known kind, no     Held and offered to the group
command held
Expected ``seq`` and a known kind,        Dropped
command held
Expected ``seq`` and a kind that no       Refused, ``protocol_error`` for one
command has                               cycle
Other ``seq``, a command already handed   Acknowledged again with its own
over in this epoch                        ``seq``, not run
Other ``seq``, nothing handed over yet    Refused, ``protocol_error`` for one
                                          cycle
``RACK`` of either ``seq``, no message    ``protocol_error`` for one cycle
sent
========================================= ===================================

A command that the group takes is acknowledged with its ``seq``, and the
other ``seq`` is expected next. The proof shows at every cycle:

- ``job``, ``dreq``, ``ucode``, ``infield``, ``sig`` and ``sreq`` are
  offered exactly while the reference holds a command of that kind, with its
  payload.
- ``protocol_error`` is high exactly in the cycle after a refused frame.
- ``stop_out`` and ``stop`` follow the stop line one cycle late, and the
  fault line stays low.
- Every slot leaves three cycles after it came in, with its start flag. A
  slot that is not a ``CMD`` or ``RACK`` of group 0 leaves unchanged,
  whatever its check beats hold. A slot addressed to group 0 leaves empty
  (all zeros), unless an acknowledgement is due. Then that slot, or the next
  empty one, leaves as a ``CACK`` of group 0 with the due ``seq``, the
  node's epoch and good check beats.

The order task adds the centre's side. The harness keeps a stop-and-wait
sender with the current and the previous command of each epoch. The solver
picks the payload and kind of each command, among the six kinds that the
link defines. The sender moves to a new command
only after the node has sent a ``CACK`` of the current ``seq`` in the current
epoch, and then whenever the solver chooses. These assumptions are added:

- A ``CMD`` of group 0 with good check beats in the current epoch is the
  current command, or the previous one before the first copy of the current
  one has arrived. The ring keeps frames in order, so a copy of an older
  command cannot follow a newer one.
- No ``RACK`` of group 0 with good check beats arrives, since no message is
  sent.
- The stop line stays high for ``QUIET`` (46) cycles after it rises, so
  frames of one epoch are gone before the next.

The order task takes every property of the acceptance task as an
assumption, which is sound because the acceptance task proves them on a
freer ring. It proves that every command handed to the group is the sender's
current command with its kind and payload and is handed over only once,
that a ``CACK`` of the current ``seq`` leaves only after the command was
handed over, so the sender never moves past a command that did not run, and
that ``protocol_error`` never rises. Copies, retries and dropped slots are
all within the assumptions.

Fail log
--------

``dv/formal/nmb_diag_formal.sv`` places ``nmb_diag`` of the proof
configuration, with 8 entries and its flop RAM body. The fail stream, the
clear and the read-out requests are free, so a fail can arrive in every
cycle. The harness follows each fail through the three stages as the fail log
specification times them: a clear drops the fails in the stages, and a fail
in the cycle of a clear is the first fail of the new log. The solver picks one
key (collar and address) to watch and keeps it. These properties are proved
at every cycle:

- At most one valid entry holds the watched key.
- The fail count of every collar equals the number of its fails that reached
  stage two since the last clear, saturating at 65535.
- When a fail at the watched key was written and the key has no entry, the
  overflow flag of its collar is set. An overflow flag is set only in a full
  log, and it rises only for the collar of a fail in stage two whose key is
  new while the log is full.
- An entry of the watched key exists only after a fail at that key was
  written. Its record holds the OR of the fail maps of every fail at that key
  since the clear, their number saturating at 255, and the element and
  background of the first of them.
- A read-out request is taken in every cycle in which none is open, and its
  answer is valid exactly four cycles after the request was taken and in no
  other cycle, whatever the fail stream and the clears do. This is the bound
  of the fail log specification.
- Valid entries lie below the allocation index, and the forwarding register
  holds the last word written.

Because the watched key is any key the solver chooses, the properties of the
watched key hold for every key. The proof configuration has 64 keys (two
collars of 32 addresses), eight times the entries, so the log fills,
overflows and goes on merging stored keys. The proof is by induction. Its
``i_*`` assertions state that the allocation index counts the valid entries
and the one in stage three, that valid keys are distinct, that each stage
holds the fail the harness expects with the entry it points to, and that the
read-out's state follows the request's age.

The proof task took 8 seconds of wall time and 4 seconds of CPU time, and the
cover task 6 seconds of wall and 4 of CPU time (``make formal-diag``).

The smaller size leaves out the 64 entries of both builds, the read-out's
search in slices of eight (the proof configuration searches two halves of
four), and wide maps and addresses. The answer's contents are not proved.
They are checked in simulation.

Redundancy analysis
-------------------

``dv/formal/nmb_bira_formal.sv`` places ``nmb_bira`` of the small build,
with one spare row and one spare column, 72-bit words and 12-bit row lines.
The fail stream, ``start``, ``finish`` and the ``loaded`` and ``kept`` repair
states are free under the job protocol of the analysis specification:
``start`` is a one-cycle pulse, and ``finish`` comes only in an open job, in
a cycle without a fail. Fails outside a job are allowed. The harness decodes
the spares at each ``start`` from the specification's table of spare states,
and the solver picks one fail point (a line and a bit within the word) to
watch. These properties are proved in the cycle in which ``done`` rises:

- A spare that was not free at ``start`` keeps its ``used`` flag and its line,
  so no spare is allocated twice, and only a loaded spare may become
  defective.
- No row line and no bit holds two working spares (``used`` set and
  ``defective`` clear). With one spare of each kind this follows from the
  first property, and the checker tests it with two in simulation.
- With a repairable verdict, every point left in the CAM of the job analysis
  lies on the line of a working spare that was not loaded at ``start``.
  A loaded spare does not count, because a fail on its line may come from its
  own cells.
- With a repairable verdict, the watched point, when a fail of the job had
  it, is repaired in the same way. Because the watched point is any point,
  every failing bit of the job is repaired.
- A fail of the job at the watched point rules out a clean verdict.

In the cycle in which the result is registered, the must-repair spares and
the solve's spares together are no more than the free spares at ``start``,
unless the analysis has failed. A failed analysis goes on taking spares it
does not have, because its state is never read again.

The proof is by induction. Its ``i_*`` assertions state that the harness's
decode of the spares and the analysis's own start state agree, that the word
queue holds at most one word more than one per row and two per column taken,
that the CAM points, their pair matrix and the registered matches of the
head word are as the analysis's checker states them, and that the watched
point, once failed, is in the front end, the word queue or the CAM, or lies
on a line taken or kept. A cover reaches a repairable job of 10 fails at
step 19.

The proof task took 18 seconds of wall time and 21 seconds of CPU time, and
the cover task 16 seconds of wall time and 14 of CPU time (``make
formal-bira``).

The small build leaves out the second spare row and column of the large build
and its six solve orders. The verdict's exactness against an exhaustive
search is checked in simulation (``make test-bira_target``).

Scheduler power budget
----------------------

``dv/formal/nmb_sched_budget_formal.sv`` places ``nmb_sched_dispatch``, with
its pick pipeline ``nmb_sched_pick``, in the small build (two groups of eight
memories). Every input is free under these assumptions:

- A RUN starts only once the last one has completed (``run_done``).
- Every weight is 1 to 15, as the register block accepts, and
  ``weight_written`` is high in the cycle a new weight shows.
- A job result comes only from a group with a running job, for that job's
  collar, and not after the job was stopped.
- A job is withdrawn only in the cycle of ABORT or of its group's
  ``unreachable`` rise, and only while it runs.

The harness keeps the weight drawn by each group from the dispatcher's ports
as the scheduler specification defines it. A dispatched job draws the weight
its memory had at dispatch. It stops drawing when its result is taken or it
is withdrawn. After ABORT or the rise of ``unreachable`` it draws until the
group's ``idle`` is high at least 16 cycles after the stop, or until 1024
cycles after it (``STOP_BOUND``). The proof shows that at every dispatch the
drawn weight plus the weight of the new memory is within the RUN's budget,
and that a job never goes to a group that is still drawing, so no memory is
started twice at once.
The dispatcher may hold a weight longer than the reference, which only makes
it more careful.

Collar ownership
----------------

``dv/formal/nmb_collar_formal.sv`` places ``nmb_collar`` of memory 9 of the
small build (17 rows, column mux 4, one bank, 1 bit, read latency 1), which
holds the fewest bits, and in a second task memory 14 (80 words of 12 bits,
read latency 3). The forward bus, the functional port, the memory's read
data, the repair chain and both resets are free under these assumptions:

- ``por_n`` and ``rst_n`` are low in the first cycle, and every ``rst_n``
  lasts at least two cycles.
- The functional master holds ``func_req`` and its fields while
  ``func_busy`` is high, as the collar specification requires.
- The group sends the collar nothing while its enter request is undecided,
  and no write between a save read and its ``RK_SAVED`` answer.

The harness follows test mode, the enter handshake, the dirty flag, the save
address and the saved word from the ports, with the timing of the collar
documentation, and proves the following at every cycle:

============================== ==============================================
Assertion                      Property
============================== ==============================================
``a_busy_exact``               ``func_busy`` is high exactly from the cycle
                               after a grant to the decode stage of the exit,
                               and in the cycle of a write-back
``a_functional_owner``         While ``func_busy`` is low, the memory port
                               carries the functional port, masked to the
                               memory
``a_test_owner``,              While ``func_busy`` is high, the memory port
``a_test_access``              carries only the test accesses that the
                               reference expects and never a functional one
``a_restore_write``            A write-back writes the saved word at the save
                               address, at an exit and while ``rst_n`` is low
                               with the dirty flag set (DR-3, DR-9)
``a_busy_idle_rise``           ``func_busy`` rises only after a cycle without
                               a functional request
``a_request_served``           A request held through ``func_busy`` is
                               performed in the first cycle with
                               ``func_busy`` low
``a_release_clean``,           The memory is never functional while the saved
``a_dirty_in_test``            word is inverted, and an inverted word occurs
                               only in test mode
``a_answer_time``              Every read, save read, check, status read and
                               exit is answered 3 + L cycles after its decode
                               stage, and every enter 3 + L cycles after its
                               decision, in order, with its kind and tag, and
                               nothing else appears on the return bus
``a_signature_read``           A read in signature mode answers with
                               ``fail`` low and the memory's read data of
                               its compare stage, masked to the width, as
                               its map, or a zero map outside test mode
============================== ==============================================

A functional request is lost when the memory never performs it. The master
holds its request while ``func_busy`` is high, the collar passes the port
through in every cycle with ``func_busy`` low and raises ``func_busy`` only
after a cycle without a request. So every request is performed in the first
cycle in which ``func_busy`` is low, and a grant never cuts one off. Both
proofs are unbounded, so they hold in every reachable state, for any
sequence of operations, resets and functional traffic within the
assumptions. Apart from signature reads, the fail flags and fail maps of the
answers are not part of this proof. A cover reaches a signature read that
returns a nonzero word.

Engine watchdog
---------------

``dv/formal/nmb_march_watchdog_formal.sv`` places the engine ``nmb_march``
of group 0 in the small build with the group safety unit ``nmb_safe_group``.
The return bus, the job port, ``stop``, the microcode port, the in-field
start and the analysis answers are free, so the collar side can answer
anything at any time, or never. Both inputs of the lockstep comparator carry
the same vector. ``WATCHDOG`` (W) is any fixed value from the specification's
minimum of 64 to 2^24 - 1, and ``rst_n`` is low in the first cycle. A cycle
without progress is one in which the engine holds a job (``idle`` low) and
``progress`` is low. The proof shows:

- No run of cycles without progress lasts longer than W cycles, and
  ``give_up`` is high exactly in the W-th. In the next cycle the group's
  fault line carries WATCHDOG, or a fault of a lower code found in the same
  cycle.
- From two cycles after a give-up the engine sends only ``TOP_EXIT``. The
  operation loaded in the give-up cycle itself can still leave.
- The job or window ends (``idle`` high) within W + 3 cycles of its first
  give-up, and a job result is ``JR_ABORTED``.
- A job or window that receives no answer at all ends within 2 x W + 5
  cycles of the first cycle with ``idle`` low: W cycles of enter wait, the
  exit step and W cycles of exit wait, plus five cycles of set-up, enter and
  exit that count as progress or as its first steps.

The proof is by induction of depth 4. The helper invariants tie the safety
unit's count to the harness's count of cycles without progress, and the
engine's job step after a give-up, or in a job without an answer, to the
cycles since the give-up or since the job started. Because W is free, the
proof holds for every value from 64. One cover task follows a March C job
taken in the first cycle after reset with W = 64 and a collar that never
answers, and reaches its end after both give-ups, 133 cycles after it
opened. The inputs of that task are fixed, because a free search to that
depth takes far longer. The other cover task shows a wait given up in a
running job. It uses W = 8, below the specification's minimum, so that the
search stays short.

In-field window bound
---------------------

``dv/formal/nmb_march_window_formal.sv`` places the engine of group 0 in the
small build with every memory of the group at the smallest geometry the
architecture allows (16 rows, column mux 4, one bank, 64 words), in in-field
mode with algorithm 2 and a window of 9 operations, the smallest that the
command accepts. The window bound is then 9 + (4 << 3) + 64 = 105 cycles. A
second bounded task (``bounded_one``) runs a user algorithm of one read
element, written into entry 0 in every cycle so that it is back one cycle
after any reset, with the same W and bound. Its windows hold up to 9 words of
one operation, whose next-word test is taken before the word's save read.
The period is any value that the command accepts, and the first window time
and ``stop`` are free. The collars are a model of the answer timing of the
collar specification:

- An answer leaves the collar 4 + L cycles after its operation reached it,
  where L is the read latency of that collar (1, 2 or 3, free and fixed).
- An enter request is granted in the first of its cycles 1 to 16 without a
  functional request (free in every cycle) and refused in cycle 16. Its
  answer leaves 3 + L cycles after the decision.
- The return bus merge adds two cycles, as in the small build.
- Every fail flag and fail map is free, so the comparator check can fail and
  reads can fail.

The harness counts the cycles from the window time and checks that the
window's job step is back in idle within the bound. It measures to the
engine's window end, after the exit answer, which comes at least 6 + L
cycles after ``func_busy`` of the collar falls, so the check is stricter than
the specification's measure.

The proof is bounded. With ABC's BMC each task finds no failure in the first
120 cycles, so every window whose window time lies in the first 13 cycles is
checked to the end of its bound, with every enter delay, latency, check
answer and stop. Two cover tasks follow one start with read latency 3, a good
check and the enter decided in its last cycle. The window with a refusal ends
29 cycles after its window time, and the window that tests its word ends 82
cycles after it, at step 91, so the depth reaches the end of the slowest
window. Their inputs are fixed for the same reason as above. The
proof leaves out longer windows, the cycle rule, user algorithms other than
the one read element, later windows of the mode (other memories and resumed
progress), and windows that the watchdog ends. It takes the collars' answer
timing from a model rather than from ``nmb_collar``. The model answers
exactly as the collar proof shows ``nmb_collar`` to answer at read latencies
1 and 3 (``a_answer_time``), so only the return bus merge, which
``make test-rbus_merge`` checks, lies outside both proofs.

Signature unit
--------------

``dv/formal/nmb_misr_formal.sv`` places ``nmb_misr`` with every input free:
the engine side, the chunk writes, the microcode writes, the fetches, ``stop``
and ``rst_n``, which is low in the first cycle. The engine side keeps the rules
of the unit's design note (Signature unit, Driving a job):

- a fold and a finish come only inside a job, after its start,
- a start comes only between jobs, in the cycle of ``done`` or with an abort.

Nothing else is assumed. Aborts, stops, chunk writes and fetches come in any
cycle, and all 48 bits of a chunk write are free.

The harness folds the job's answers with its own copy of the polynomial
(x^4 + x^3 + 1 at 4 bits), keeps the expected signatures, keys and written
flags as they are written, takes the compare's outcome from them in the first
cycle after ``finish``, and keeps every memory's last signature with the flag
timing of the design note. With N the chunk count and F the cycle of
``finish``, the proof shows at every cycle:

- The signature register equals the reference fold of the job's answers from
  the start on, so every answer is folded exactly once and in order.
- ``done`` is high exactly in cycle F+3N+2 of a job that was not aborted. The
  outcome is ``JR_PASS`` when the key and every chunk are written, the key
  equals the job's and every chunk equals the signature below ``MISR_W``,
  ``JR_FAIL`` when only a chunk differs, and ``JR_NO_SIGNATURE`` otherwise.
- ``check_valid`` is high exactly in cycles F+2 to F+N+1, with
  ``check_diff | ~check_mask`` all ones and the mask of the chunk.
- No chunk write of the job's memory is taken in cycles F+1 to F+2N.
- The valid and matched flags of every memory follow the reference, and
  nothing is stored after an abort.
- Every fetch is answered two cycles after it is taken, with the flags of that
  cycle and the reference chunk of a valid last signature.
- No request is taken while ``stop`` is high.

Three tasks prove it by induction of depth 3, in the proof configuration and
in both builds, so every chunk count of the design is covered. The helper
invariants tie the unit's stage and step, latched job, keys and flags, store
rows, compare reads, differences, reduction and fetch stage to the harness.
The store is the flop body of the RAM wrapper.

Simulation checkers
-------------------

Each proof has its properties also written as concurrent assertions:

================================= ============================================
Checker                           Properties
================================= ============================================
``nmb_host_fifo_chk``             Full-size reference queue of both FIFOs
``nmb_host_cdc_chk``              Every Update-DR numbered, each take matched
                                  with one of the last two writes
``nmb_link_node_chk``             Reference receiver with its own slot
                                  decoders: commands offered exactly as held,
                                  slots passed, emptied or filled as above
                                  (``a_hand_over``, ``a_slot_*``)
``nmb_diag_chk``                  Exact fail counts, one entry per key, no
                                  fail lost without overflow, overflow only
                                  in a full log and for the fail's collar,
                                  the exact record written for a watched
                                  key, answers for it between its merge at
                                  the request and at the answer, every answer
                                  exactly four cycles after its request and
                                  a request taken whenever none is open
                                  (``a_fails_exact``, ``a_one_entry_per_key``,
                                  ``a_fail_kept``, ``a_overflow_when_full``,
                                  ``a_overflow_collar``, ``a_watch_record``,
                                  ``a_watch_merged``, ``a_rsp_bound``,
                                  ``a_rsp_early``, ``a_ready_free``)
``nmb_bira_chk``                  Spares in use kept, no line with two
                                  working spares, new spares within the free
                                  ones, with a repairable verdict every CAM
                                  point and every failing bit of the job
                                  repaired, and no clean verdict after a
                                  failing bit (``a_alloc_keeps``,
                                  ``a_lines_once``, ``a_within_left``,
                                  ``a_cam_repaired``, ``a_fails_repaired``,
                                  ``a_not_clean``)
``nmb_sched_chk``                 Drawn weight of the dispatcher's ports
                                  within the budget at every dispatch, one job
                                  per group (``a_drawn_budget``,
                                  ``a_drawn_exclusive``)
``nmb_collar_chk``                Port owned by one side, exact
                                  ``func_busy``, held request served, write-back
                                  at exit and in reset, master holds its
                                  request (``a_functional_path``,
                                  ``a_no_functional_in_test``,
                                  ``a_busy_owned``, ``a_busy_rise_idle``,
                                  ``a_request_served``, ``a_master_holds``,
                                  ``a_exit_restore``, ``a_reset_restore``,
                                  ``a_dirty_busy``)
``nmb_safe_chk``                  No wait without progress past its limit,
                                  give-up at the limit (``a_wait_bound``,
                                  ``a_give_up_at_limit``)
``nmb_march_chk``                 Only the exit after a give-up, aborted
                                  result, window ended within its bound
                                  (``a_give_up_exit_only``,
                                  ``a_give_up_aborted``, ``a_window_bound``,
                                  ``a_window_open_bound``)
``nmb_group_chk``                 Job ended within W + 3 cycles of its
                                  give-up, and within 2 x W + 5 cycles
                                  without an answer (``a_give_up_end``,
                                  ``a_silent_end``)
``nmb_misr_chk``                  Reference fold after every answer, one fold
                                  per answer, done once per finished job at
                                  its cycle with the compare's outcome, the
                                  check before the compare, writes of the
                                  compared memory held, last signature flags,
                                  no store after an abort, fetch answers
                                  (``a_signature_ref``, ``a_fold_once``,
                                  ``a_fold_hold``, ``a_done_time``,
                                  ``a_done_due``, ``a_outcome``,
                                  ``a_check_time``, ``a_check_stream``,
                                  ``a_check_diff``, ``a_write_waits``,
                                  ``a_last_flags``, ``a_no_store_aborted``,
                                  ``a_srsp_answer``)
================================= ============================================

``nmb_host_cdc_chk`` cannot tell two equal words apart, so with equal words it
assumes the write that may be pushed and flags a repeat only when every
matching write was already taken. In simulation the node sends messages, so
``nmb_link_node_chk`` takes the node's pending fragment from the node and
checks only that a slot filled with a fragment carries a ``RES`` of its group
with good check beats. ``nmb_diag_chk`` watches the first key written after
each clear for ``a_watch_record`` and ``a_watch_merged``.
``nmb_bira_chk`` keeps every failing word of the job, so it checks every
failing bit where the proof watches one point.

Not proved
----------

- The result and status channels of the crossing, and the answer returned to
  the TAP (``cmd_flags``). A cut-down crossing that answers one channel at a
  time would be needed to bound them.
- The link node's sending side (fragments, their retries and the give-up),
  the turns between events and other messages, and the central endpoint. The
  retry protocol as a whole is model-checked (Link, Protocol model).
- The fail log of both builds at 64 entries, and the contents of its
  read-out answers. The same induction at 64 entries with the small build's
  widths did not end within 6 minutes. Simulation covers both
  (``make test-diag``).
- The redundancy analysis of the large build, and the exactness of its
  verdict.
- The rest of the scheduler, and the order in which the dispatcher picks
  memories.
- The repair image handshake.
- Progress within a bound, apart from the engine's watchdog, the in-field
  window and the fail log's answer above. A bound on the
  crossing's push was tried: after a TAP reset and eight quiet ``tck`` edges
  before Update-DR, the host takes the word within three ``clk`` cycles of
  the next ``tck`` edge. PDR proves it, but a cover of that precondition was
  not reached within 209 steps in 15 minutes, so the proof may be vacuous
  and is left out. With four quiet edges the bound fails, because a push
  within about eight ``tck`` cycles of the previous one is dropped.
