Formal proofs
=============

The host's command queue, its result FIFO and the JTAG push crossing are
proved with SymbiYosys. Each unit has a harness in ``dv/formal/`` that
instantiates the RTL by its ports, drives the inputs under assumptions that
follow the interface specification, and checks the outputs against a small
reference. The same properties are written as concurrent assertions in
bound checkers (``dv/sva/nmb_host_fifo_chk.sv`` and
``dv/sva/nmb_host_cdc_chk.sv``), so they also run in every host and
top-level test.

Running the proofs
------------------

Run ``make formal``. Every task of every ``dv/formal/*.sby`` file runs, and
the target fails unless each task ends in PASS. A counterexample, an
undecided proof, a crash or the time limit of 900 seconds per task is a
failure. The logs and traces are placed in ``build/formal/``. The target is
not part of CI.

Results
-------

===================== =========================== ============== ==========================
Unit                  Size                        Engine         Result
===================== =========================== ============== ==========================
Host FIFO             3-bit words, depth 4        PDR            Proved, unbounded
Host FIFO             3-bit words, depth 8        PDR            Proved, unbounded
Host FIFO, covers     3-bit words, depth 4        BMC, 16 steps  Full at step 6, drained at
                                                                 step 10
JTAG push crossing    Full size, command channel  PDR            Proved, unbounded
JTAG push crossing,   Full size                   BMC, 80 steps  All three reached
covers
===================== =========================== ============== ==========================

``make formal`` takes one to three minutes.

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

Simulation checkers
-------------------

``nmb_host_fifo_chk`` is bound to both FIFOs of the host and keeps a full-size
reference queue. ``nmb_host_cdc_chk`` numbers every Update-DR and matches each
take with one of the last two writes. It cannot tell two equal words apart,
so with equal words it assumes the write that may be pushed and flags a
repeat only when every matching write was already taken.

Not proved
----------

- The result and status channels of the crossing, and the answer returned to
  the TAP (``cmd_flags``). A cut-down crossing that answers one channel at a
  time would be needed to bound them.
- The fail log's merge (one valid entry per key) in ``nmb_diag``. Its depth
  and key width come from the build's configuration package, so a proof needs
  a reduced configuration of its own. The key rule is checked in simulation
  by ``nmb_diag_chk``.
- The link node's duplicate detection and stop, and the repair image
  handshake, for the same reason.
- Progress within a bound. Both proofs are safety properties, and the
  crossing's covers show only that a push and a refusal can happen. A bound
  on the push was tried: after a TAP reset and eight quiet ``tck`` edges
  before Update-DR, the host takes the word within three ``clk`` cycles of
  the next ``tck`` edge. PDR proves it, but a cover of that precondition was
  not reached within 209 steps in 15 minutes, so the proof may be vacuous
  and is left out. With four quiet edges the bound fails, because a push
  within about eight ``tck`` cycles of the previous one is dropped.
