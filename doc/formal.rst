Formal proofs
=============

Six blocks are proved with SymbiYosys: the host's command and result FIFO,
the JTAG push crossing, the link node, the fail log, the redundancy analysis
and the scheduler's dispatcher. Each has a harness in ``dv/formal/`` that
instantiates the RTL by its ports, drives the inputs under assumptions that follow the interface
specification, and checks the outputs against a small reference written from
the specification. The same properties are written as concurrent assertions
in the bound checkers of ``dv/sva/``, so they also run in every unit and
top-level test, in the simulator and in Verilator.

Most proofs are by induction. Where the reference alone is not inductive, the
harness also states how the block's own registers follow the reference (the
assertions named ``i_*``). These are proved like every other assertion, so
they add nothing to the assumptions. Apart from them, only the fail log and
redundancy analysis harnesses read registers inside the block, because the
log's entries and records and the analysis's CAM have no port.

The fail log is proved in a configuration of its own,
``dv/formal/cfg/nmb_cfg.sv``, which takes the place of a build's
configuration package. It has one group of two collars, 4-bit words, 5-bit
addresses (one bank bit, two row bits and two column bits), a fail log of 8
entries, and one spare row and one spare column as in the small build.

Running the proofs
------------------

Run ``make formal``. Every task of every ``dv/formal/*.sby`` file runs, and
the target fails unless each task ends in PASS. A counterexample, an
undecided proof, a crash or the time limit of 900 seconds per task is a
failure. The logs and traces are placed in ``build/formal/``.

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
Host FIFO, covers        3-bit words, depth 4           BMC, 16 steps           Full at step 6, drained
                                                                                at step 10
JTAG push crossing       Full size, command channel     PDR                     Proved, unbounded
JTAG push crossing,      Full size                      BMC, 80 steps           All three reached
covers
Link node, acceptance    Small build, group 0           Induction, 20 steps     Proved, unbounded
Link node, order         Small build, group 0           Induction, 20 steps     Proved, unbounded
Link node, covers        Small build, group 0           BMC, 40 steps           Gap refused at step 19,
                                                                                repeat acknowledged at
                                                                                step 32, second command
                                                                                acknowledged at step 34
Link node, order covers  Small build, group 0           BMC, 34 steps           Repeat acknowledged at
                                                                                step 32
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
======================== ============================== ======================= =========================

``make -j2 formal`` took under two minutes of wall time and a little over two
minutes of CPU time on a machine shared with other work, and every task took
under a minute.

Host FIFO
---------

``nmb_host_fifo`` is proved against a reference queue that holds the pushed
words in order. The host never pushes into a full queue and never pops an
empty one, and the harness assumes the same. The proof shows the following
at every cycle after reset:

- ``count`` equals the number of words in the reference queue and never
  exceeds the depth, so full and empty are exact.
- When ``count`` is not zero, ``head`` equals the oldest word of the
  reference queue, so no word is lost, repeated or reordered.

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
They count beats from ``start`` and compute the CRC-8 of the link
specification bit by bit, independently of the node's byte-wide step.

The ring input is free under these assumptions:

- ``rst_n`` is low in the first cycle and every reset lasts at least two
  cycles.
- Slot starts are at least one slot length (14 beats) apart, and no slot
  starts while ``rst_n`` is low or in the cycle after.
- A slot whose check beat is good never carries an acknowledgement or a
  fragment of group 0, because only the node of the group writes those.

Any beat of any slot may be corrupted. A slot whose check beat fails is free
in every field, so the proof covers every error that the CRC finds. Errors
that the CRC misses (1 in 256 of the patterns that touch more than one beat)
are outside the assumptions.

The acceptance task compares the node with a reference receiver written from
the link specification. The reference toggles its epoch on every rise of the
stop line, clears its sequence numbers and drops its held command there, and
takes a slot with a good check beat that is a ``CMD`` of group 0 in the
current epoch, outside a stop, as follows:

========================================= ===================================
Frame                                     Outcome
========================================= ===================================
Expected ``seq``, no command held         Held and offered to the group
Expected ``seq``, command held            Dropped
Other ``seq``, a command already handed   Acknowledged again with its own
over in this epoch                        ``seq``, not run
Other ``seq``, nothing handed over yet    Refused, ``protocol_error`` for one
                                          cycle
``RACK`` with ``seq`` 0, no message sent  ``protocol_error`` for one cycle
========================================= ===================================

A command that the group takes is acknowledged with its ``seq``, and the
other ``seq`` is expected next. The proof shows at every cycle:

- ``job``, ``dreq``, ``ucode`` and ``infield`` are offered exactly while the
  reference holds a command of that kind, with its payload.
- ``protocol_error`` is high exactly in the cycle after a refused frame.
- ``stop_out`` and ``stop`` follow the stop line one cycle late, and the
  fault line stays low.
- Every slot leaves three cycles after it came in, with its start flag. A
  slot that is not a ``CMD`` or ``RACK`` of group 0 leaves unchanged,
  whatever its check beat holds. A slot addressed to group 0 leaves empty
  (all zeros), unless an acknowledgement is due. Then that slot, or the next
  empty one, leaves as a ``CACK`` of group 0 with the due ``seq``, the
  node's epoch and a good check beat.

The order task adds the centre's side. The harness keeps a stop-and-wait
sender with the current and the previous command of each epoch. The solver
picks the payload and kind of each command. The sender moves to a new command
only after the node has sent a ``CACK`` of the current ``seq`` in the current
epoch, and then whenever the solver chooses. These assumptions are added:

- A ``CMD`` of group 0 with a good check beat in the current epoch is the
  current command, or the previous one before the first copy of the current
  one has arrived. The ring keeps frames in order, so a copy of an older
  command cannot follow a newer one.
- No ``RACK`` of group 0 with a good check beat arrives, since no message is
  sent.
- The stop line stays high for ``QUIET`` (44) cycles after it rises, so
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
cover task 6 seconds of wall and 4 of CPU time.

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
the cover task 16 seconds of wall time and 14 of CPU time.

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
================================= ============================================

``nmb_host_cdc_chk`` cannot tell two equal words apart, so with equal words it
assumes the write that may be pushed and flags a repeat only when every
matching write was already taken. In simulation the node sends messages, so
``nmb_link_node_chk`` takes the node's pending fragment from the node and
checks only that a slot filled with a fragment carries a ``RES`` of its group
with a good check beat. ``nmb_diag_chk`` watches the first key written after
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
  retry protocol as a whole is model-checked (see Protocol model in the link
  documentation).
- The fail log of both builds at 64 entries, and the contents of its
  read-out answers. The same induction at 64 entries with the small build's
  widths did not end within 6 minutes. Simulation covers both
  (``make test-diag``).
- The redundancy analysis of the large build, and the exactness of its
  verdict.
- The rest of the scheduler, and the order in which the dispatcher picks
  memories.
- The repair image handshake.
- Progress within a bound, apart from the fail log's answer, whose bound is
  exact and so is proved as a safety property. A bound on the
  crossing's push was tried: after a TAP reset and eight quiet ``tck`` edges
  before Update-DR, the host takes the word within three ``clk`` cycles of
  the next ``tck`` edge. PDR proves it, but a cover of that precondition was
  not reached within 209 steps in 15 minutes, so the proof may be vacuous
  and is left out. With four quiet edges the bound fails, because a push
  within about eight ``tck`` cycles of the previous one is dropped.
