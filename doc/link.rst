Link
====

The link carries commands from the scheduler to the group controllers and
their messages back. It is a slotted serial ring. The central endpoint
(``nmb_link_central``) sends fixed-length slots without a break. Each slot
passes the node of group 0, then group 1 and so on up to group N-1
(``nmb_link_node``, one per group), and then returns to the centre, which ends
it. Every hop is registered. A node delays the stream by one header length, so
that it has seen a slot's whole header before the first beat of that slot
leaves it, and can then pass the slot on, empty it, or write its own frame
into it.

Between the centre and each group, each direction is stop-and-wait with a
one-bit sequence number. Every group also has a dedicated stop line from the
centre and dedicated idle and fault lines back, registered at every hop and so
faster than any frame. A stop starts a new epoch for its group. The retry
protocol, stops included, was checked with a Murphi model before the RTL was
written (see `Protocol model`_).

Slots
-----

The lane is 8 bits wide, with a ``start`` wire that marks the first beat of
every slot. A slot is a header, a payload and two check beats. The header
and the payload fill whole beats.

============ =========== =========== =============================================
Part         Small build Large build Contents
============ =========== =========== =============================================
Header       2 beats     2 beats     fields below
Payload      11 beats    13 beats    message bits
Check        2 beats     2 beats     CRC-16 of all header and payload beats
Slot         15 beats    17 beats
============ =========== =========== =============================================

The header fills the first beats from their most significant bit, so
``occupied`` is bit 7 of the first beat. Payload bit 0 is bit 0 of the last
payload beat. The header fields, in that order:

========== ======== ===========================================================
Field      Bits     Meaning
========== ======== ===========================================================
occupied   1        the slot carries a frame
frame      2        frame type, below
kind       3        ``dn_kind_e`` of a command, ``up_kind_e`` of a message
                    (``KIND_W``)
group      GROUP_W  the group that sends or receives the frame
seq        1        sequence number of the frame, or of the frame acknowledged
epoch      1        epoch of the group when the frame was written
last       1        last fragment of a message
========== ======== ===========================================================

Unused header bits are zero. An empty slot is all zeros, its check beats
included.

========= ======== ====== ==================================================
Frame     Code     From   Meaning
========= ======== ====== ==================================================
``CMD``   0        centre a command (job, DIAG request, microcode write,
                          in-field start, signature write or signature
                          fetch)
``CACK``  1        group  acknowledges the command with the given ``seq``
``RES``   2        group  one fragment of a message (job result, DIAG entry,
                          signature answer or in-field event)
``RACK``  3        centre acknowledges the fragment with the given ``seq``
========= ======== ====== ==================================================

A command fills the payload from bit 0 and always fits one slot. A message
longer than the payload (a DIAG entry) is sent as fragments of the payload
width, lowest bits first, and the centre joins them again. In both builds a
job result, a signature answer and an in-field event take one slot each, and
a DIAG entry takes two. The payload is sized by the largest command, which is
the job (98 bits) in the large build and the in-field start (81 bits) in the
small build.

================================ ================ ===== =====
Message                          Kind             Small Large
================================ ================ ===== =====
Job (``job_t``)                  ``DN_JOB``       67    98
DIAG request (``diag_req_t``)    ``DN_DIAG_REQ``  9     10
Microcode write (``ucode_wr_t``) ``DN_UCODE``     23    23
In-field start (``infield_t``)   ``DN_INFIELD``   81    81
Signature write (``sig_wr_t``)   ``DN_SIGNATURE`` 53    54
Signature fetch (``sig_req_t``)  ``DN_SIG_FETCH`` 5     6
Job result (``jres_t``)          ``UP_RESULT``    49    79
DIAG entry (``diag_rsp_t``)      ``UP_DIAG``      132   207
In-field event (``event_t``)     ``UP_EVENT``     36    39
Signature answer (``sig_rsp_t``) ``UP_SIGNATURE`` 52    52
Header (``header_t``)                             10    12
================================ ================ ===== =====

Signature mode leaves the slot as it was. The 3-bit kind makes the header 10
bits (small) and 12 bits (large), which still fill two beats. The job's
signature bit makes the large build's job 98 bits, which still fits its 104
payload bits, and the signature frames are shorter than the largest command
and than the DIAG entry. ``HEADER_BEATS`` is therefore 2 in both builds,
``PAYLOAD_BEATS`` 11 (small) and 13 (large), ``SLOT_BEATS`` 15 and 17 and
``FRAGMENTS`` 2, and ``LAP``, ``QUIET`` and ``TIMEOUT`` keep the values given
under Timing. The link testbench checks these figures at the start of every
test.

The lane width follows from the slot length and the round trip. The job
command in the large build is 98 bits, so 8 bits give a 17-beat slot and a
``LAP`` of 62 cycles, against 100 cycles with 4 bits. The 9 lane wires sit
beside the link's 24 stop, idle and fault lines of the large build, so a
narrower lane would save little.

The check beats hold a CRC-16 with the CCITT polynomial x^16 + x^12 + x^5 + 1
(0x1021), computed over the header and payload beats in ring order, most
significant bit first, starting from zero and with no final inversion. The
high byte is the first check beat. The polynomial is x + 1 times a primitive
polynomial of degree 15, so its Hamming distance is 4 up to 32,751 bits,
far beyond the slot of 120 or 136 bits. The check finds:

- every error of one, two or three bits, and every error of an odd number of
  bits,
- every burst of up to 16 bits, so every error confined to one beat or to two
  adjacent beats (one or two lost beats included),
- every change of two beats by the same value, at any distance.

Of the other error patterns, such as two beats further apart changed by
different values, about 1 in 65,536 passes. A frame that fails its check is
dropped where it is checked, and its sender retries.

Timing
------

All figures are clock cycles.

================= ===== ===== ====================================================
Constant          Small Large Rule
================= ===== ===== ====================================================
``NODE_DELAY``    3     3     header beats + 1
``LAP``           40    62    N x ``NODE_DELAY`` + slot + 4 + ``RING_MARGIN``
``RING_MARGIN``   15    17    one slot, for repeater flops added in layout
``QUIET``         46    74    ``LAP`` + N + 4, the ring round trip
``TIMEOUT``       200   668   2 x ``LAP`` + 4 x N x slot
``RETRY_LIMIT``   8     8     retries before a group is unreachable
================= ===== ===== ====================================================

``LAP`` bounds the time from the first beat of a slot leaving the centre to
the cycle in which the centre acts on that slot on its return, one cycle after
its last check beat. The testbench measures 26 cycles (small) and 46 cycles
(large) with its three fault-injector stages in the ring
(``make test-link_smoke test-link_smoke_large``). ``QUIET`` adds the time the
stop line takes to reach the last node.
``TIMEOUT`` covers a lap each way plus the wait for a free slot at the centre
and at the node when every group is busy, so a clean ring never retries.

Normal operation
----------------

Commands
~~~~~~~~

The scheduler offers a command with ``dn_valid``, ``dn_group``, ``dn_kind``
and ``dn_payload``, and the centre takes it when ``dn_ready[dn_group]`` is
high. ``dn_ready[g]`` is high while the group has no command of its own on the
link and its stop line is low. The scheduler can withdraw ``dn_valid`` at any
time before the transfer.

The centre also drives ``dn_ready_next``, the value that ``dn_ready`` will have
in the next cycle. Each scheduler copy loads it into a register of its own and
uses that register as its ready lines, so the scheduler's logic sees them
straight from a flop. ``dn_ready`` itself stays on the interface for checkers and
testbenches.

The centre writes at most every second slot, so that the nodes always find
empty slots for their own frames. It picks among the groups with a frame to
send by round robin, and sends an acknowledgement before a command of the same
group. After it sends a command it starts the group's retry timer.

A node takes every slot addressed to it (``CMD`` and ``RACK`` for its group),
whatever the outcome of its check, and in its place writes its own
pending frame or an empty slot. It also writes its frames into empty slots.
An acknowledgement goes before a message fragment.

A command with the expected sequence number, the node's epoch and good check beats
is held in the node and offered to the group on ``job``, ``dreq``, ``ucode``,
``infield``, ``sig`` or ``sreq`` of ``nmb_job_if``, by its kind. When the group
takes it, the node acknowledges it and expects the other sequence number.
``ucode_valid`` and ``infield_valid`` are one-cycle pulses that need no ready,
so a microcode write or an in-field start is taken in the cycle after it
arrives. A signature write (``sig``) and a signature fetch (``sreq``) are held
until the group raises ``sig_ready`` or ``sreq_ready``, as a job and a DIAG
request are, so the acknowledgement of a signature write tells the centre that
the group has taken the chunk. A duplicate of the command still held is
dropped, and a duplicate of the previous command is acknowledged again without
being run. A group that holds a command back through eight timeouts of the
centre is therefore marked unreachable.

Messages
~~~~~~~~

A node takes one message at a time from the group: a job result (``res``), a
DIAG entry (``drsp``), a signature answer (``srsp``) or an in-field event
(``evt``). A job result goes before a DIAG entry, and a DIAG entry before a
signature answer. When an event is offered together with one of them, the two
sides take turns. After the node has taken a result, DIAG entry or signature
answer, a waiting event goes next, and after an event, a waiting result, DIAG
entry or signature answer goes next.
Neither side can therefore hold the other off for more than one message. The
node sends the fragments of a message one by one, each with the next sequence
number, and each waits for its acknowledgement. Events share the sequence
numbers, the timeout and the retry limit of the other messages.

The centre has a message buffer for each group. A fragment with the expected
sequence number is stored there and acknowledged. Once the last fragment is
in, the message waits for the up port register, which the groups' buffers
share by round robin, and is offered there (``up_valid``, ``up_group``,
``up_kind``, ``up_payload``, zero-extended) until ``up_ready``. A first
fragment that finds the group's buffer still full is dropped without an
acknowledgement and is sent again later. A duplicate of an earlier fragment is
acknowledged again and dropped.

A group therefore must not have a second message ready before the scheduler
has taken the first. The scheduler meets this by sending a group its next job,
DIAG request or signature fetch only after it has taken the answer to the last
one. DIAG entries and signature chunks are pulled one request at a time, so
the result FIFO provides the flow control.

An event frame goes to the group's event register, which is separate from the
message buffer, so a result or DIAG entry that waits for the up port never
holds back an event of its group. An event with the expected sequence number is
stored and acknowledged when the register is empty, and is dropped without an
acknowledgement otherwise. The event registers go to the up port ahead of the
message buffers, by round robin among the groups, with ``up_kind`` set to
``UP_EVENT`` and the event zero-extended.

Signature writes and fetches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler sends one chunk of a SIGNATURE command as a ``DN_SIGNATURE``
command with a ``sig_wr_t`` in the low bits of ``dn_payload``, and the fetch
of one chunk of a last signature as a ``DN_SIG_FETCH`` command with a
``sig_req_t``. The bits above them are zero.

A signature write has no answer. Its acknowledgement leaves the node only
after the group has taken the chunk, so the write is done when
``dn_ready[g]`` rises again after the take, as for an in-field start. When
``unreachable[g]`` rises first, the chunk may or may not have been written,
and when a stop comes first, the centre drops the write if it holds it.

A fetch is answered with one message, as a DIAG request is: ``up_valid`` with
``up_kind`` set to ``UP_SIGNATURE`` and the ``sig_rsp_t`` zero-extended in
``up_payload``. The answer fits one slot, and the centre expects it from the
first send of the fetch until it is stored. The scheduler takes it in the
cycle it is offered, as it takes a DIAG entry, and sends the group no other
job, DIAG request or fetch before that. A stop drops a fetch or an answer
that the centre holds and has not offered, as it does for a DIAG request.

Event acknowledgement bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A group sends its next event only after the centre has acknowledged the last
one, so at most one event per group waits at the centre. An event register is
loaded into the up port within N cycles in which the up port is free, because
events go first and the scheduler takes every message other than a job result
in the cycle it is offered. If the scheduler holds ``up_ready`` low for at
most S cycles at a time (while a job result waits for its dispatcher), a
stored event reaches the scheduler within 2 x S + N + 2 cycles. The message
already in the up port register can wait one stretch, and the event one more
when that message is a job result. Only a frame that arrives within that time
after the previous event of its group is refused.

The scheduler must keep S at or below ``TIMEOUT`` (200 cycles in the small
build, 668 in the large). Every retry of a refused frame comes at least
``TIMEOUT`` cycles after the last send, so an event frame is acknowledged by
its fourth send at the latest, against the nine sends that make a group
unreachable. A full result FIFO therefore never makes a group unreachable
through its events, as long as the scheduler keeps events flowing while it
waits for room.

Retries and unreachable groups
------------------------------

A command or fragment that is not acknowledged within ``TIMEOUT`` cycles of
leaving is sent again. After the eighth retry times out, the sender gives up:

- The centre marks the group unreachable (``unreachable[g]``) and stops it.
- A node gives up its message, raises its fault line and drops every frame
  until its stop line rises. The centre sees the fault line, marks the group
  unreachable and stops it.

An unreachable group keeps its stop line high, ``dn_ready[g]`` low and
``unreachable[g]`` high until the scheduler stops it again with ``stop[g]``.
That stop clears ``unreachable[g]`` and is merged as described below, so the
group can take commands again ``QUIET`` cycles later. The scheduler does this
when it wants to try the group again, for example at the next command. The
idle line of an unreachable group is passed on once the quiet period of its
first stop is over, so the scheduler can release the group's weight when its
collars are back in functional mode.

Stops
-----

The scheduler stops a group by raising ``stop[g]`` for one cycle or more. The
centre then:

- raises the group's stop line and keeps it high for ``QUIET`` cycles after
  the last cycle of the request,
- toggles the group's epoch,
- drops the group's command and its retry state, clears its sequence numbers
  to 0, and drops its stored message and any pending acknowledgement,
- withdraws the group's message from the up port unless it is taken in the
  same cycle as the request, and does not offer a message of the group that
  it picks for the up port in that cycle,
- sends the group no frame, drops every frame from it and holds
  ``dn_ready[g]`` low while the stop line is high,
- holds ``idle[g]`` low until the quiet period is over.

A stop request while the stop line is still high is merged into the stop in
progress: the epoch is not toggled again, and the quiet period restarts. Only
these two merge. A merged stop drops what the centre holds for the group like
the first one, but while the line is high the centre takes no command for the
group and stores no frame from it, so there is nothing left to drop. The
link's checker asserts this. The scheduler withdraws a job, DIAG request or
in-field frame that waits for the group at every stop, and sends again a
microcode copy that a stop drops.

A stop keeps the group's event register and an event in the up port. The
group let the event go when its node took it, and the centre has acknowledged
it, so the event is still delivered.

When the scheduler requests a stop in cycle c, the stop line reaches the
input of the node of group g in cycle c + g + 1. The node registers the line
and raises ``stop`` of ``nmb_job_if`` in cycle c + g + 2 (c + 9 at the last
node of the large build). With the same clock edge it toggles its epoch,
clears its sequence numbers and pending acknowledgement, drops the command it
holds and its message (an event included), and clears its fault line. While
the line is high it drops every frame and takes and drops every message the
group offers.

The group must abort its job on ``stop`` without a result, and must keep
``idle`` low while any of its collars is in test mode. A command that reached
the group before its stop line rose may have run, and the stop aborts it
like any other job.

When the quiet period ends, every slot that was on the ring at the stop, and
every frame the node wrote before it saw the line, has returned to the
centre. Frames of the old epoch are therefore gone before the first frame of
the new one is sent, and two epochs never meet on the ring. The epoch bit is
a second guard against a quiet period that is too short, and both ends drop
frames of another epoch.

ABORT and every safety fault stop all groups at once.

Protocol errors
---------------

A frame that passes its check, belongs to the current epoch of its group, is
no repeat and is expected by no state of its receiver is a protocol error.
The protocol model shows that no reachable state of a working link receives
such a frame, so it can only come from an error pattern that the CRC-16 check
misses. The receiver drops it and pulses ``protocol_error`` for
one cycle, which the safety units report as LINK_PROTOCOL. Frames that fail
their check, frames of an old epoch and repeats are dropped silently, so the
frames still on the ring after a stop never raise it.

The node judges every ``CMD`` and ``RACK`` of its own group. It passes the
other frames on, and the centre judges every frame that reaches it. A node
pulses ``protocol_error`` two cycles after the last check beat is on its ring
input, and the centre three cycles after.

============== ================================================ ===============
Receiver       Frame of the current epoch                       Outcome
============== ================================================ ===============
node           ``CMD`` with the expected ``seq`` and a known    held, or
               kind                                             dropped while a
                                                                command is held
node           ``CMD`` with the expected ``seq`` and a kind     error
               that no command has
node           ``CMD`` with the other ``seq``, after a command  acknowledged
               was handed over in this epoch                    again
node           ``CMD`` with the other ``seq``, before any       error
node           ``RACK`` with the ``seq`` of the fragment being  taken
               sent, after its first send
node           ``RACK`` with the other ``seq``, after a         dropped
               fragment was acknowledged in this epoch
node           any other ``RACK``                               error
centre         ``CACK`` with the ``seq`` of the command being   taken
               sent, after its first send
centre         ``CACK`` with the other ``seq``, after a         dropped
               command was acknowledged in this epoch
centre         any other ``CACK``                               error
centre         ``RES`` with the expected ``seq`` that fits      stored and
               the message being collected                      acknowledged,
                                                                or dropped
                                                                while its
                                                                buffer is full
centre         ``RES`` with the other ``seq``, after a          acknowledged
               fragment was stored in this epoch                again
centre         any other ``RES``                                error
centre         ``CMD`` or ``RACK``                              error
============== ================================================ ===============

A fragment fits when it answers what the centre has sent and sits in its
place. A job result is expected from the first send of a job until the
result is stored, a DIAG entry likewise for a DIAG request and a signature
answer for a signature fetch, because a group has at most one of them open.
A new job, DIAG request or fetch replaces the answer that the centre expects,
so an answer to an earlier one that arrives afterwards is a protocol error.
An event is expected at any time. A job result, a signature answer and an
event are a single fragment with ``last`` set, and a DIAG entry takes
``FRAGMENTS`` fragments (2 in both builds) with ``last`` set on the final one
only. A fragment of a kind that no message has (4 to 7) never fits, and
neither does a command of a kind that no command has (6 and 7), which the
node refuses. The centre never receives a
``CMD`` or ``RACK``, because the node of its group takes every such slot.
``last`` of commands and acknowledgements and ``kind`` of acknowledgements are
not checked.

The epoch of a frame is judged one cycle after its last check beat is on the
receiver's ring input. The frame belongs to the old epoch, and is dropped,
when the stop has reached the receiver by then: at the node when its stop
input rises, at the centre when the scheduler requests the stop or the group
is lost. While a group's stop line is high at the receiver, no epoch of that
group is current, and every frame of the group is dropped. A node that has
given up its message also drops every frame until its stop.

Reset
-----

``rst_n`` is synchronous and resets the centre and all nodes together. In
``nmb_top`` the centre and each node take it from leaf flops of their own in
the reset tree, all at the same depth, so no end of the ring leaves reset a
cycle ahead of another. The
ring's ``start`` flags are reset, so no slot from before the reset survives,
and both ends start in epoch 0 with sequence numbers 0. ``dn_ready`` stays low
while ``rst_n`` is low and in the first cycle after it, and ``up_valid`` is
low. ``rst_n`` must be low for at least two cycles.

Ports
-----

``nmb_link_central``:

================== ====== ==================================================
Port               Dir    Meaning
================== ====== ==================================================
``ring``           in/out ``nmb_ring_if.link`` to the scheduler
``ring_out``       out    lane to node 0 (``lane_t``: ``start``, ``data``)
``ring_in``        in     lane from node N-1
``stop_out``       out    stop lines, one per group, to node 0
``idle_in``        in     idle lines from node N-1
``fault_in``       in     fault lines from node N-1
``protocol_error`` out    one-cycle pulse on a frame the state does not expect
================== ====== ==================================================

``nmb_link_node`` (parameter ``GROUP``):

================== ====== ==================================================
Port               Dir    Meaning
================== ====== ==================================================
``ring_in``        in     lane from the previous node or the centre
``ring_out``       out    lane to the next node or the centre
``stop_in``        in     stop lines from the previous hop
``stop_out``       out    stop lines, registered, to the next hop
``idle_in``        in     idle lines from the previous hop, zero at node 0
``idle_out``       out    idle lines, registered, with this group's own
``fault_in``       in     fault lines from the previous hop, zero at node 0
``fault_out``      out    fault lines, registered, with this group's own
``job``            in/out ``nmb_job_if.node`` to the group controller
``protocol_error`` out    one-cycle pulse on a frame the state does not expect
================== ====== ==================================================

Both modules take ``TIMEOUT_CYCLES`` (default ``TIMEOUT``), and the centre
also ``QUIET_CYCLES`` (default ``QUIET``). Only the testbench changes them.

Protocol model
--------------

``model/link.m`` models the centre, two groups and the ring in Murphi. Each
direction between the centre and a group is a queue of frames that the ring
can lose at any place. Corruption is a loss, because the check drops the frame.
Retries make the only duplicates. The scheduler sends commands, takes
messages, stops one group or aborts all of them. Each group runs a job for
every command and answers it with one message.

In-field events use the ``RES`` frame with the sequence numbers, retries and
stops of the other messages, and only where the centre stores them differs.
The model's messages therefore stand for events too: a refused event frame is
a lost frame to the model. Time is left out. A frame may stay on the ring for
any time, except that a sender retries only when neither its frame nor the
answer is on the ring, and a quiet period ends only when the ring holds no
frame of its group. The RTL gets both from ``TIMEOUT`` and ``QUIET`` being
longer than a round trip, which the checker asserts (below).

The signature write and the signature fetch add payload kinds under
unchanged rules, so the model is unchanged. A fetch is a command answered by
one message, which is how the model treats every command. A write has no
answer, as a microcode write, and the node acknowledges it only when the group
takes it, which is how the model acknowledges every command ("group takes a
command" runs only while the group is free). The centre's check that an
answer fits the command sent, which adds the signature answer beside the job
result and the DIAG entry, is a payload check that the model leaves out with
the payloads.

The model checks that:

- every command runs at most once, and only after its acknowledgement has been
  sent,
- no command runs after its group has seen a stop that followed it,
- every message arrives in order and at most once, never after a stop of its
  group, and none is skipped unless a stop cancelled it,
- a frame that a state does not expect is an error (an acknowledgement of a
  command or message never sent, a command out of sequence),
- both ends hold the same epoch whenever the stop line is low,
- every state can reach rest (nothing pending, or the group unreachable),
  which excludes deadlock and livelock, and no state other than rest is
  without a successor.

Two cover points must be reached: a stop while a command's acknowledgement is
on the ring (the case of DR-4, after which the next command must still run),
and a second stop while a command of the first epoch is still on the ring
(DR-5).

What the model decided:

- A stop clears the sequence numbers at both ends. Without it at the node,
  the next command is taken for a duplicate (DR-4): the model fails with
  "command outside the sequence". Test ``link_dr4``.
- A stop during the quiet period is merged. Without the merge the two ends
  end up in different epochs: the model fails with "epochs agree". Test
  ``link_dr5``.
- The quiet period ends only once the ring holds no frame of the group.
  Without this the model fails with "acknowledgement of a command never sent".
  Tests ``link_dr5`` and ``link_random``, and the checker's old-epoch
  assertion.
- The centre drops a group's stored message at a stop. Without this the
  model delivers a result of a stopped command. Scoreboard of every test.
- A node that has given up its message drops every frame until its stop. The
  first model let a late acknowledgement reach such a node, which failed with
  "acknowledgement of a result never sent". Test ``link_giveup``, which
  shortens the node's timeout so that acknowledgements arrive after the give-up.
- An unreachable group stays stopped until the scheduler stops it again. The
  first model deadlocked with both groups unreachable. Test
  ``link_unreachable``.
- A node can have two acknowledgements and a fragment on the ring at once (it
  acknowledges a duplicate while its first acknowledgement travels). The model
  holds three frames per direction and group, and reports an error if a frame
  does not fit, so that bound cuts nothing.

With the quiet period in place, the model finds no error even without the
epoch bit (see `Stops`_ for why the RTL keeps it).

The model leaves out the slot timing and the every-second-slot rule, the
payloads and the joining of fragments (each fragment is one frame), the idle
and fault lines as wires (the fault line is seen at once), the weight the
scheduler holds for an unreachable group, reset and in-field events. It uses a
retry limit of 2 in place of 8, which changes no rule. ``make model`` runs it
in two sizes:

====== ====================================== ========= =========== =====
Size   Bounds                                 States    Rules fired Time
====== ====================================== ========= =========== =====
pair   2 groups, 2 commands in all, 2 stops   3,114,615 24,182,855  156 s
single 1 group, 4 commands, 3 stops           330,555   1,686,562   5 s
====== ====================================== ========= =========== =====

The times were taken on an 8-core machine shared with other work, where the
pair size took between 126 s and 156 s over three runs, and 101 s with two
threads. A third command in the pair size ran past
five minutes, so the sequence wrap within one epoch is checked in the single
size only.

Tests
-----

The testbench (``dv/unit/link``) connects the centre, one node per group, a
group model on each node and a scheduler model, with a fault injector after
the centre, in the middle of the ring and before the centre. An injector can
empty a slot, flip one bit, copy a slot over the next one, add latency, change
one payload beat of a chosen frame by a given value, and lose every frame of
chosen types for one group (by inverting the last check beat). A scoreboard
records every command the centre accepts and every message a group offers,
with the epoch count at each end, and checks that commands run in order, once
and never after a stop of their group, and that messages arrive in order,
once and never after a stop. Events are checked on their own: each arrives
once and in order, and only a stop that reaches its group before the centre
has the event may drop it. After each test all traffic drains and everything
of the current epoch must have arrived. The bound checkers
(``dv/sva/nmb_link_chk.sv`` and ``dv/sva/nmb_link_node_chk.sv``) check the
handshakes, the quiet period, the idle mask, the retry limit, that no frame
of an old epoch arrives outside a quiet period and that ``protocol_error``
follows only a good frame of the current epoch. The testbench fails any run in which ``protocol_error`` rises,
except ``link_protocol``, which counts it.

A slot monitor on every node (``nmb_link_slot_mon``) pairs each slot that
leaves the node with the same slot on entry. An occupied slot that is not a
``CMD`` or ``RACK`` of the node's own group must leave unchanged, whatever its
check beats hold. The scoreboard sees a node that takes slots of other groups
only through retries and late frames, while the monitor reports the first slot
it damages. The monitors run in every test, and a test also fails if no such
slot crossed a node.

====================== ======================================================
Test                   Case
====================== ======================================================
``link_smoke``         clean ring: no retry, every command and message once,
                       the measured lap fits ``QUIET``
``link_random``        random traffic with lost slots, bit errors, copies,
                       extra latency, stops and aborts, and one group cut
                       off in every second period of 5,000 cycles, so that
                       groups become unreachable and are released
``link_dr4``           ABORT while a command's acknowledgement is on the
                       ring, then a new command, which must run once
``link_dr5``           two or three ABORTs a few cycles apart while commands
                       are on the ring, at different ring positions
``link_unreachable``   every command, then every acknowledgement, of one
                       group lost: unreachable after exactly nine sends, stop
                       line up, idle shown, other groups unaffected, release
``link_giveup``        short timeouts: the node gives up a message whose
                       acknowledgements arrive late, then random traffic
``link_reset``         resets in mid-traffic, a command in the first cycle
                       after each
``link_events``        as ``link_random``, with in-field events from every
                       group and in-field starts among the commands
``link_backpressure``  a scheduler model that holds each job result for up to
                       ``TIMEOUT`` cycles, while every group sends events,
                       results and DIAG entries on a clean ring: no group
                       unreachable, no event frame sent more than four
                       times, every message and event once and in order
``link_beats``         two payload beats of one command, each with a single
                       1 in the same bit position, and both 1s lost at two
                       hops: the check drops the frame and the command runs
                       once, unchanged, after its retry
``link_pairs``         16 commands, each with two payload beats changed by
                       different values at two hops, the second value chosen
                       so that a CRC-8 would pass the frame, with the beats
                       adjacent in half of them: each frame is dropped once
                       and the command runs once, unchanged, after its retry
``link_infield``       in-field starts to every group, with two commands, then
                       three acknowledgements lost, and two starts back to
                       back: each delivered exactly once as a one-cycle pulse
``link_protocol``      frames forged into empty slots after the centre and
                       before it, each counted against the table under
                       `Protocol errors`_: stray acknowledgements and
                       unexpected frames of the current epoch raise
                       ``protocol_error`` at the right end, the same frames
                       with broken check beats, of the old epoch or during a
                       stop do not, and neither do repeats of the last
                       command, result, signature answer and
                       acknowledgements. The forged frames include a command
                       and a fragment of unknown kinds, a signature answer
                       with no fetch sent or where a result is due, and a
                       result, a DIAG entry or a two-fragment answer where a
                       signature answer is due
``link_signature``     at the first and the last group: signature writes and
                       fetches on a clean ring, with lost commands, lost
                       acknowledgements (duplicates acknowledged again and not
                       run), lost answers and lost answer acknowledgements
                       (duplicate answers acknowledged again and dropped), a
                       write that the group holds back while the centre
                       retries, and a stop while a write or a fetch waits at
                       the node, while a write's acknowledgement is on the
                       ring and while a fetch answer is on the ring, each
                       followed by a command that must run once. Then random
                       traffic of every kind with lost slots, bit errors,
                       copies, stops, events and in-field starts
``*_large``            ``link_smoke``, ``link_random``, ``link_unreachable``,
                       ``link_giveup``, ``link_events``,
                       ``link_backpressure``, ``link_beats``, ``link_pairs``,
                       ``link_protocol`` and ``link_signature`` in the large
                       build, and
                       ``link_directed_large``, which runs ``link_dr5``.
                       ``link_dr4``, ``link_reset`` and ``link_infield`` run
                       in the small build only
====================== ======================================================

Run one with ``make test-link_dr4``, or all tests with ``make test``.

Mutant row 16 of ``dv/mutants/table.tsv`` changes the index of the last
fragment of a DIAG entry from ``FRAGMENTS - 1`` to ``FRAGMENTS + 1``, which
truncates to the same 1-bit value in both builds. ``make link-proof-row16`` proves the node and the mutated
copy equivalent in Yosys for each build, and checks that the same proof
refuses a control mutant (``FRAGMENTS - 2``).

Ring hops in the top-level testbench
------------------------------------

``nmb_top`` connects the lanes through the array ``ring_hop``, of type
``lane_t`` from ``nmb_link_pkg``. Each element is one registered hop, and a
testbench can force it to inject errors on the ring.

================= ==================================== ================
Signal            Driven by                            Read by
================= ==================================== ================
``ring_hop[0]``   ``u_link.ring_out``                  node of group 0
``ring_hop[g]``   ``g_group[g-1].u_node.ring_out``     node of group g
``ring_hop[N]``   ``g_group[N-1].u_node.ring_out``     the centre
================= ==================================== ================

A slot starts on the beat with ``start`` set, and the header is in the first
beats as described under Slots. In the small build the first beat holds
``occupied``, ``frame``, ``kind``, ``group`` and ``seq``, so a forcing process
can decide from it alone what to do with the rest of the slot. In the large
build the first beat ends with the two upper bits of ``group``, and the lowest
bit of ``group`` is bit 7 of the second beat, so a process that selects by
group must wait for the second beat there. Force a beat just after the clock
edge that drives it, from the value at the driving port, and release it only
after the next edge, at which the reader samples it. A release before that
edge gives the reader the driver's value again.

Errors on a hop have these outcomes:

=================================== ===============================================
Error                               Outcome
=================================== ===============================================
One wrong bit in a slot             The frame is dropped where it is checked, and
                                    its sender retries after ``TIMEOUT``
A beat with ``start`` and ``data``  As a wrong bit, or the slot is lost when the
cleared                             ``start`` beat was hit
A slot emptied (``data`` cleared)   The frame is lost and its sender retries
Every ``CACK`` and ``RACK`` of one  The group is unreachable after the eighth
group emptied                       retry, and its RUN memories not yet done are
                                    reported not tested
=================================== ===============================================

``top_link_errors`` drives each of these on hops 0 to 2 of the small build. A
lost group's weight stays reserved until its collars are functional, so the
drawn power never exceeds the budget, and the next RUN tries the group again.

A slot forced whole, with good check beats, is judged as described under
`Protocol errors`_. A frame of the current epoch that no state expects, such
as a ``RACK`` of a group that sends nothing or a ``CACK`` while the centre has
no command out, raises LINK_PROTOCOL. Run a test that forces frames of an old
epoch with the plusarg ``+link_forged_frames``, which turns off the checkers'
assertion that no frame of an old epoch outlives a quiet period.

Known limits
------------

- The check misses about 1 in 65,536 of the error patterns outside the classes
  that it always finds (see Slots).
- The centre keeps one message and one event per group. Repeats of a memory's
  event are merged in the group before it sends them and in the scheduler's
  pending store after the link, not in the link.
- The event bound above holds only while the scheduler keeps ``up_ready`` low
  for at most ``TIMEOUT`` cycles at a time.
