Test plan
=========

Every feature of Neapolis-MBIST is checked by at least one self-checking test
that runs under ``make test`` on fixed seeds. Most features are checked at the
top level, where the testbench drives ``nmb_top`` through its ports and
predicts every outcome from the interface specification. The hardest units
also have testbenches of their own, and where a unit test is the better place
for a check, the tables below name it.

``make test`` runs 171 tests, 113 at the top level and 58 unit tests, on 257
seeds in all, which gives 257 runs in the simulator and 244 in Verilator. Every
test runs in the simulator and in Verilator, except 13 top-level tests that
run in the simulator alone because Verilator takes too long to compile their
builds: ``top_keyon``, ``top_fuse_retire``, ``top_infield_large``,
``top_infield_large_run`` and ``top_sig_groups_large`` on the large build, and
the eight campaign parts ``top_campaign_0``, ``_32``, ``_63`` and ``_94`` and
``top_sig_campaign_0``, ``_32``, ``_63`` and ``_94``. No test runs in Verilator
alone. The unit tests of the large build run in both. The seeds of every test
are listed in its ``test.mk``.

The top-level tests are named ``top_<scenario>``. Each of them runs the small
build unless the table says otherwise. You run one with ``make
test-top_<scenario>``, and every test ends with a ``PASS`` or ``FAIL`` line.

Checks that run in every top-level test
---------------------------------------

These checks are always on, so every scenario below also exercises them.

================================================== ============================
Check                                              Where it fails
================================================== ============================
Every test operation at the memory port matches    Memory agent, at the edge of
the next operation of the model: read or write,    the operation
address, and write data with zeros above the width
Every read, test or functional, returns the word   Memory agent, at edge E + L
that the reference memory predicts, sampled
exactly L cycles after the read
Every fail (expected XOR read) enters the model    Scoreboard, on DIAG records
log, so DIAG and RESULT must match it              and RESULT reads
A memory without compare data reads back through   Memory agent, at edge E + L
the scramble of its address, functional reads too
Every job in signature mode folds the model's read Scoreboard, on the RUN
words, and its outcome against the expected        completion, RESULT, SIG and
signature gives the RUN counts, RESULT, SIG and    DIAG records
the SIGNATURE records of DIAG
No in-field window enters a memory without compare In-field model
data
Outside test mode the memory port equals the       Memory agent, every cycle
functional port, and func_rdata equals mem_rdata
Test mode starts only after a cycle with func_req  Memory agent
low, and only for a memory that a waiting RUN
selected within its budget
A job leaves test mode only after its last         Memory agent
operation, unless it was aborted or reset
The weights of the memories in test mode never     Power monitor, every cycle
exceed the budget of the running RUN
Jobs of a group start in size order when the       Scoreboard
budget does not bind, and a refused memory moves
behind the others
Every completion record matches the command model, Scoreboard
in queue order, with the ABORT order and the
STATUS bypass
No APB transfer completes while the clk domain is  APB monitor
in reset
fault stays low unless the test expects a fault    Output monitor
Every read of a repaired memory returns what the   Memory agent, with the
reference memory with the same repair port         repair ports of each edge
predicts
A repair port changes only during REPAIR SOFT,     Repair monitor, every cycle
FUSE LOAD or the power-up load, never in test
mode, and equals the model at every job start
repair_ready is high and repair_error equals the   Output monitor
model's load outcome outside repair commands and
resets
Fuse pulses and senses have the register timing,   eFuse model
stable address and bit, a verify sense after every
pulse, and happen only during fuse operations
================================================== ============================

Commands and registers
----------------------

================================================== ============================
Feature or corner case                             Test
================================================== ============================
ID, BUILD and every register reset value           top_registers
IDCODE, BYPASS and an unused instruction           top_smoke
Unmapped address, read-only register, partial      top_registers
strobe and zero weight answer pslverr
``WATCHDOG`` below 64 in bits 23:0 refused by APB  sched (``registers`` and
(pslverr) and by CONFIG (INVALID) with the         ``validation``),
register kept, 64 and above accepted, and RUNs     top_registers, top_invalid
under ``WATCHDOG`` 64 with pauses and traffic
Read of an empty result FIFO                       top_registers, top_reset_clk
CONFIG to every kind of configuration register     top_registers, top_run_user,
                                                   top_budget
APB write and CONFIG on one register               top_registers
Interrupt status, enables and irq                  top_registers,
                                                   top_diag_backpressure
Every INVALID rule, pushed through APB and JTAG    top_invalid
STATUS at any time, its record ahead of the        top_status
running command
STATUS with the result FIFO full: its record after top_status
at most the one record waiting for room, ahead of
the rest of a DIAG stream, of an ABORT completion
and of the killed words, with res_level 31
300 STATUS, then 300 ABORT, pushed by APB every    top_status_flood
two cycles with the result FIFO never read: 32
records in the FIFO, one waiting and 255 counted,
each record and the STATUS register as the model
predicts, and a stop pulse for every ABORT
STATUS and ABORT mixed after a fill of 32, with    top_status_flood
ABORT past its limit of 255 and STATUS below it,
some pushed by JTAG, then a RUN checked in full
Command queue full from APB (pslverr)              top_queue_full
Command queue full from JTAG, the sticky overflow  top_queue_full
and its clearing by IRQ_STATUS and by a TAP reset
APB and JTAG pushes close together                 top_queue_full
Whole CMD scans back to back by the shortest TAP   top_jtag_back_to_back
path at 50 MHz, all accepted and run, and 4-bit
scans at the minimum spacing at 50 and 62.5 MHz
APB and JTAG as two independent random hosts:      top_random_hosts
pushes of RUN (some with the misr bit, some behind
their expected signatures), SIGNATURE, STATUS,
DIAG, ABORT and invalid words accepted or refused
by the queue level, with the JTAG outcome read
from the push flags, every record read exactly
once by one of the two readers in FIFO order, also
when both read together, jtag_overflow and irq
against the enables, TCK from 5 to 50 MHz on
random TAP paths, and trst_n while idle and in
mid-traffic with an access right after it, the
mid-traffic pulse during a RUN in test mode at the
head of the queue, pushed again until one runs
there
A random stream of RUN (by group and by memory,    top_random_commands
alg 0, 1 with short pauses and user programs
loaded by CONFIG, one in four with the misr bit,
most of those behind expected signatures that
pass, fail or are incomplete), SIGNATURE of random
chunks and keys, DIAG, STATUS, ANALYZE, CONFIG of
weights, budget, pause and ``WATCHDOG`` from 64
up, INVALID words of every rule, and ABORT in a
RUN, in a DIAG stream, between commands and twice
close together. The result reader pauses at random
so that the FIFO fills, the queue is filled until
a push is refused, the STATUS register is read at
random, and single faults sit in a few memories.
Commands queued behind a CONFIG are predicted with
its value, and a RUN's jobs change the repair
image only when their results reach the scheduler
before the abort cycle
================================================== ============================

Running tests
-------------

================================================== ============================
Feature or corner case                             Test
================================================== ============================
RUN by group mask, 0xFF and an explicit mask       top_run_groups
RUN by memory on every memory of up to 1024 words  top_run_mem
March C with every background on every memory      top_run_all
9N March with a short pause, its length from the   top_run_mem
command and from PAUSE
Pause lengths 0 to 3 in the middle, in a row, at   top_pause_length
the start and at the end of a user algorithm,
measured at the memory port
User microcode cleared by rst_n                    top_pause_length
User algorithms at several start entries, with     top_run_user,
every order, address mode, pattern and 1 to 4      top_element_cost
operations
A subset of backgrounds                            top_run_groups, top_run_mem
Fail log merge, counts, element and background of  top_faults, diag
the first fail
Fault at address 0 and at the last address, fails  top_faults
in consecutive cycles (DR-1)
Full log: overflow flag, fails still counted       top_faults
Entry count saturating at 255                      top_faults
DIAG with the result FIFO full, read in bursts and top_diag_backpressure
through JTAG
Memory busy: refusal, retry behind the group,      top_refusal
NOT_TESTED after the third refusal
Functional requests around every enter handshake   top_refusal
and during a test, served when func_busy falls
Weight above the budget, tight budgets, weights by top_budget
CONFIG, budget from BUDGET
================================================== ============================

Redundancy analysis
-------------------

The unit tests ``bira`` (small build, seeds 1 to 3) and ``bira_large`` (large
build, seeds 4 and 5) run every case below, then 400 random jobs, each checked
against the reference model. Every job also runs the port checks that the
Verification document gives under Redundancy analysis testbench.

================================================== ============================
Feature or corner case                             Test
================================================== ============================
No fail, with and without spares in use            bira, bira_large
Stuck I/O alone, and with three single cells in    bira, bira_large
later rows (DR-2)
Stuck I/O with a column loaded from fuses, and on  bira, bira_large
the loaded column's own bit (DR-2)
Two stuck I/Os, with a failing wordline, and words bira, bira_large
with two new points back to back
Row 7 failing in every bit across a loaded column  bira, bira_large
(R2-3): repairable with the spare row, the column
not marked defective
Defective loaded spare row: replaced by a free row bira, bira_large
and marked defective, or spares exhausted when no
row is free
Loaded spare whose fails a crossing spare covers   bira, bira_large
is kept
CAM overflow (unrepairable) and a CAM filled       bira, bira_large
exactly
Fails at address 0 and at the last address         bira, bira_large
One new address in consecutive cycles counts once  bira, bira_large
(DR-1 forwarding), at gaps of 0 to 3 cycles
Fails only on kept lines give repairable (R2-2)    bira, bira_large
A new start in mid-job and during the solve        bira, bira_large
rst_n in mid-job, then a job from the first cycle  bira, bira_large
Fails before the first start and after done are    bira_outside
ignored
Random spare states, points, repeats and gaps      bira, bira_large
================================================== ============================

Aborts, link errors and resets
------------------------------

================================================== ============================
Feature or corner case                             Test
================================================== ============================
ABORT in mid-RUN with commands queued, then RUN    top_abort
ABORT through JTAG with a RUN pushed right behind  top_abort
it
ABORT after some jobs passed and one failed: the   top_abort
payload counts them, the stopped jobs count in no
field, the waiting memories as not tested, and the
RESULT outcomes follow
Queued commands removed by ABORT complete as       top_abort
ABORTED with a zero payload and leave RESULT as it
was
ABORT while idle and during a DIAG stream, whose   top_abort
entry count, overflow flag and fail count are
checked
ABORT between the read and the write of one        top_abort_sweep
operation, the aborted RUN's payload and RESULT
entry, then a RUN that starts clean
Two ABORTs 2 to 6 cycles apart, 0 to 250 cycles    top_abort_dispatch
after a RUN (DR-5), and ABORT followed at once by
a RUN, 0 to 63 cycles after a RUN (DR-4), with the
payload in the range that a job on its way to a
collar allows
Bit errors and lost beats on every hop, retried    top_link_errors
without a trace in the results
Every acknowledgement to one group lost in mid-RUN top_link_errors
under a tight budget: the group unreachable by the
retry rule, exact NOT_TESTED payload and RESULT
outcomes, weight held within the budget, the group
tried again by the next RUN
A frame of the current epoch that no state         link_protocol,
expects raises a protocol error at the right end,  link_protocol_large
the same frame of an old epoch, during a stop,
with broken check beats or as a repeat does not
MEMORY and LINK_PROTOCOL in one cycle latch        safe_central, safe_group
LINK_PROTOCOL, which replaces a latched MEMORY
rst_n alone in mid-traffic, with an APB and a      top_reset_clk
functional access in the first cycle after it
JTAG push and RESULT capture while rst_n is low    top_reset_clk
JTAG push edge around the end of rst_n, from a     top_jtag_back_to_back
TAP left in Update-DR
JTAG pushes 5 to 7 TCK cycles apart: the first     top_jtag_rules
taken whole, the second taken or read as not
accepted with no record
First TCK edge of a TAP that powered up in         top_jtag_rules
Update-DR of CMD without trst_n: refused during
por_n, queued and checked like any word during the
fuse load and after it, every memory word kept
trst_n alone and a TMS reset in mid-scan, with an  top_reset_tap
IDCODE scan from the first TCK after it
TAP reset while a push crosses to clk              top_reset_tap
tck stopped in a random TAP state, then rst_n      top_tck_stopped
alone, 24 times: nothing pushed, the queue and the
result FIFO empty, and nothing pushed when the TAP
walks on and is reset by trst_n
ABORT and rst_n inside a transparent word of RUN   top_infield
alg=2, then a RUN, every word of every memory kept
rst_n and por_n pulses of 2 to 6 cycles in a RUN,  top_reset_traffic
at a JTAG push, in REPAIR SOFT and in an in-field
window, each followed by a RUN that passes, with
no fault and every read and record as the model
predicts
An APB access and functional requests in each      top_reset_edges
cycle from two before to three after the first
edge that samples rst_n or por_n high and in the
two cycles after the first edge that samples it
low: nothing completes in reset, and the first
cycle after the reset is served
A JTAG push during rst_n reads as pending, and as  top_reset_jtag_pending
not accepted at a capture of CMD on the fifth TCK
edge after rst_n rises, at several TCK rates and
phases
================================================== ============================

ABORT and faults at a border
----------------------------

These tests watch the scheduler's down and up ports and its stop lines inside
``nmb_top`` without driving them. The model then knows which job the link took
before the abort cycle and which result reached the scheduler, so it predicts
the payload of an aborted RUN exactly (Verification, Aborts).
Every case is followed by a RUN whose results are checked in full.

================================================== ============================
Feature or corner case                             Test
================================================== ============================
ABORT pushed in each cycle from 3 before to 3      top_abort_border
after a job hand-over, with the link ready and
with the link quiet after an earlier ABORT. Each
offset must be reached in both states
The stop lines rise in the cycle after the abort   every test below
cycle
A lockstep fault rising at the same offsets,       top_fault_border
cleared by APB
A fault, or a second ABORT, inside the quiet       top_stop_quiet
interval of an ABORT while a new RUN's job waits
for the link: no memory enters test mode
A RUN pushed by JTAG around an APB ABORT, and by   top_abort_push
APB around a JTAG ABORT, in each cycle from 2
before to 3 after it: dropped after the ABORT
completion or run in full, as its cycle requires
``unreachable`` of one group rising next to a job  top_unreachable_dispatch
hand-over to the other group, steered by the pause
length of the 9N March
A stray acknowledgement, a DIAG fragment with no   top_protocol_error
DIAG running and a command out of sequence at the
start of an epoch raise LINK_PROTOCOL and abort
ABORT with job results and DIAG entries of the old top_abort_results
epoch on the ring raises no fault
ABORT pushed from 3 cycles before to 3 after the   top_result_border
scheduler takes a failing job's result, in a group
RUN and in a RUN of that memory alone, and with
its abort cycle around the offer of the RUN's
completion record: a result taken before the
abort cycle counts as tested, and a RUN whose
record comes later than the cycle after the abort
cycle completes ABORTED
================================================== ============================

Safety
------

Each test forces an error in mid-command on the small build and checks the
fault code at the ports and in ``FAULT``, that every collar is functional
within ``STOP_BOUND`` cycles, that every open and queued command ends as the
specification says, that the fault holds until it is cleared by APB or by
CONFIG, and that a RUN after the clear passes. Functional traffic and its read
checks stay on throughout.

================================================== ============================
Feature or corner case                             Test
================================================== ============================
Reads in flight of group 0's second engine changed top_safety_lockstep_engine
for one cycle in mid-RUN, with a DIAG and a CONFIG
queued: LOCKSTEP_ENG
A stop line of the second scheduler inverted for   top_safety_lockstep_sched
one cycle in mid-RUN: LOCKSTEP_SCHD
The comparator of the smallest memory of group 0   top_safety_check_missed
(tested last in its group) held at zero, so it
misses its check: CHECK_MISSED
Both engines of group 0 stalled under ``WATCHDOG`` top_safety_watchdog
100: WATCHDOG, 100 to 116 cycles after the last
progress
An engine upset, then a scheduler upset in a RUN   top_safety_second_fault
pushed while the first fault is latched: the RUN
aborted and the first code kept
A lockstep fault of an engine or of the scheduler  top_safety_fuse_engine,
at the header, the records, the CRC and the        top_safety_fuse_sched
read-back of FUSE PROGRAM: the command aborted,
the segment uncommitted and skipped by FUSE LOAD,
and a later segment appended after it (DR-7)
A difference held for 5,000 cycles in the second   top_safety_sched_hold,
scheduler or in the second engine of group 0, with top_safety_engine_hold
commands pushed meanwhile: queued commands end
aborted, STATUS and ABORT complete, a clear while
the difference lasts is followed by the same fault
Lockstep faults of an engine and of the scheduler, top_safety_infield_engine,
a missed check and a watchdog stall inside an      top_safety_infield_sched,
in-field window of every group: the mode ends,     top_safety_infield_check,
every collar functional with its functional        top_safety_infield_watchdog
contents, then a transparent RUN passes
An in-field fail raises MEMORY and aborts nothing, top_safety_infield_memory
the mode goes on and a DIAG runs, then a lockstep
fault in mid-window replaces MEMORY and ends the
mode
================================================== ============================

The unit tests ``safe_group`` and ``safe_central`` run each safety unit alone
against a model of the watchdog, the fault lines and the latch (Safety unit,
Testing).

Transparent test
----------------

================================================== ============================
Feature or corner case                             Test
================================================== ============================
RUN alg=2 on every memory with power-up contents,  top_infield
every word kept in the memory and in the model
A stuck bit against the stored value found,        top_infield
logged and read back by DIAG, the word kept
Transparent operations, save answer and tags at    march, march_large
the engine's bus, stops after a save read
A transparent write to another word leaves the     collar, collar_large
dirty flag of the saved word
RUN alg=2 without bg_all refused, and the          top_invalid
background mask ignored
Large build, in the simulator alone: RUN alg=2 on  top_infield_large_run
two memories of 144 bits with random contents, and
a stuck bit against the stored value read back by
DIAG, every word kept
================================================== ============================

In-field mode
-------------

================================================== ============================
Feature or corner case                             Test
================================================== ============================
Windows at several traffic rates, window times,    top_infield_traffic
round robin, whole words, every word kept
Functional requests around a window's start and in top_infield_edges
its last cycle, a refusal (DR-3)
ABORT inside a window at every position of a word  top_infield_abort
rst_n inside a window (DR-9)                       top_infield_reset
No window in the three periods after such a rst_n, top_infield_reset
which ends the mode
Acceptance bound in cycles, INVALID rules (DR-10)  top_infield_bound
Fails, EVENT records, MEMORY fault, full result    top_infield_events
FIFO (R2-6)
Commands during the mode and queued behind INFIELD top_infield_busy
complete with BUSY, STATUS, DIAG and CONFIG work
rst_n in a window on a soft-repaired row (R2-1)    top_infield_repair_reset
Three or four modes in a row, each with algorithm  top_random_infield
2 or a random transparent user algorithm, a random
window and period, bursts, held requests and
random rates on every memory, random faults with
their EVENT records, STATUS and BUSY commands and
the result reader paused, ended by ABORT at a
random point or by rst_n inside a window with a
functional access in the first cycle after it,
then a RUN or the next INFIELD, and the words of
every window counted against the model
In-field frames lost 1 to 8 times and held behind  top_infield_late_frame
a lost microcode copy: the late-frame rule for the
first window time, every window within its bound,
every word kept
Event frames and their acknowledgements lost once  top_infield_late_frame
each, with bit errors on every hop: every fail
reported once, no group unreachable
Every in-field frame of one group lost: INFIELD    top_infield_late_frame
completes with NOT_TESTED, the other group runs,
the group is unreachable until the next INFIELD
Large build, in the simulator alone: windows of 64 top_infield_large
operations on every group for eight periods, the
first four memories of every group given a window
================================================== ============================

Redundancy analysis, repair and fuses
-------------------------------------

These tests set the fuse timing to 20 and 4 cycles by APB, except where the
table says otherwise, and expect ANALYZE, REPAIR SOFT and the fuse commands to
run.

================================================== ============================
Feature or corner case                             Test
================================================== ============================
The reference model's analysis, CRC and segment    top_repair_model
walk against cases worked out by hand
A row that needs a spare row, a stuck I/O that     top_repair_rows_cols
needs a spare column, both in one memory, through
RUN, ANALYZE of one group and of all, REPAIR SOFT
and a RUN with two more backgrounds
A stuck I/O in every row plus one more cell gives  top_repair_rows_cols
a column and a row (DR-2)
REPAIR SOFT with nothing to repair                 top_repair_rows_cols
A spare row with one bad cell fails its re-test,   top_repair_spare_row
and a spare column takes the bit in round two
A dead spare row in the small build leaves the     top_repair_spare_row
memory with its spares exhausted after the re-test
Unrepairable (three failing rows with one spare    top_repair_verdicts
row) and spares exhausted (a second stuck I/O with
the only spare column loaded)
A passing RUN keeps the worse verdicts             top_repair_verdicts
A retention fault found by the 9N March, a March C top_repair_retention
RUN that passes, and a re-test with the 9N March
and its pause (R2-2)
An alg 3 RUN from entry 6 and a March C RUN fail   top_retest_start
on one cell of memory 15, and REPAIR SOFT
re-tests March C, then alg 3 from entry 6, whose
first operation writes the word of ones at
address 0
A 9N March RUN with pause 12 and a March C RUN     top_retest_pause
with pause 5 fail, and each pause of the 9N March
re-test lasts 12 cycles (13 from the operation
before it to the one after)
A 9N March RUN with pause field 0 runs with        top_retest_pause_register
``PAUSE`` at 12 and fails, then ``PAUSE`` is
written to 5 and a March C RUN fails. Each pause
of the 9N March re-test still lasts 12 cycles
(RS-1)
Two memories with two slots each: memory 15 fails  top_retest_slots
alg 3 from entries 6 and 10 (pause 9, and a pause
element with pause 20), memory 4 the 9N March and
alg 3 from entry 10. The slot 0 pass runs alg 3 on
one and the 9N March on the other, the slot 1 pass
alg 3 from entry 10 on both, each as it failed
A failing alg 3 RUN with another background merges top_retest_lost
into its slot, the same start with another pause
takes slot 1, and a failing 9N March RUN sets the
lost flag: VERDICT shows it, both slots are
re-tested, and REPAIR SOFT counts the memory as
not run and never repaired
A transparent RUN fails on memory 4, so REPAIR     top_retest_shift
SOFT has no setting to re-test: it still shifts
the chain, enables the spare that ANALYZE reported
on its line and completes with NOT_TESTED and one
memory not run
Memory 15 fails alg 3 from entry 0, up(w1),        top_retest_ucode
up(r1), with bad cells in both spares on the
failing line. The microcode is written to up(w0),
up(r0) before REPAIR SOFT, which shifts the memory
with no re-test and counts it as not run with the
lost flag in VERDICT. The RUN of the failing
setting then fails on the spare row, and ANALYZE
still shows the lost flag. With no write between
them, the re-test finds the spare row's cell, the
spare column takes it in round two, and the RUN
passes
The same failing RUN, then a write that drops the  top_retest_ucode_unterminated
last flag of the code. REPAIR SOFT completes
NOT_TESTED with no re-test job and the memory not
run, and a RUN of the code is INVALID
Memory 15 fails alg 3 from entry 0, and UCODE[0]   top_retest_ucode_slots
is written with the value it holds. Memory 4 then
fails the same setting and memory 15 the same code
with pause 20, in slots that are not stale, and
memory 15 fails its stale setting again with two
backgrounds, which merge into the stale slot.
REPAIR SOFT re-tests only slot 0 of memory 4 and
slot 1 of memory 15, repairs memory 4 and counts
memory 15 as not run
Memories 15 and 4 fail alg 3 and March C, and a    top_retest_ucode_march
CONFIG write of UCODE[20], outside the code, makes
both slots stale. REPAIR SOFT re-tests March C
alone. Memory 4, whose spare row has a bad cell,
fails in round 1 and passes in round 2 with the
spare column, and both memories count as not run
Memory 13 holds only March C and a 9N March slot,  top_retest_ucode_kept
so a microcode write sets no lost flag. APB writes
refused during a RUN, during INFIELD and during
REPAIR SOFT, a CONFIG removed by ABORT and a
CONFIG that completes BUSY make no slot stale, so
REPAIR SOFT re-tests every setting and repairs
memories 13 and 15
A wordline failing in every bit, the bit of a      top_repair_wordline
loaded spare column included, takes the spare row
and leaves the column (R2-3)
rst_n alone in mid-traffic with a soft repair: the top_repair_reset
repair port keeps its value, data in the spare row
survives, and an APB and a functional access come
in the first cycle after rst_n (R2-1)
FUSE PROGRAM with the default timing for a short   top_fuse_power_up
segment, with nothing to burn, and with short
timing, then power-up from the fuses, a passing
RUN and FUSE LOAD by command
A record bit that reads wrong in the first pair of top_fuse_crc_retry
reads: the CRC fails once and the second load
passes, by command and at power-up. A bit that is
always wrong fails every load and raises
repair_error. The segment is placed in the fuses
before power-up, as wafer sort leaves it
One and two weak commit bits read 0, and the       top_fuse_commit_weak
segment is still checked and applied (R2-5)
rst_n alone in mid-traffic after a repair from the top_fuse_reset
fuses: the port keeps its value, the fuses are not
read, a RUN pushed during the rebuild waits for
it, and the rebuilt image keeps the burned flag
A record bit that never verifies ends FUSE PROGRAM top_fuse_cut
after the FUSE_RETRY pulses, ABORT cuts the next
one, FUSE LOAD skips both, and the next FUSE
PROGRAM appends after them (DR-7)
A fuse array too full for the next segment, and    top_fuse_full
84 committed segments applied at power-up
Large build, in the simulator alone: a burned      top_fuse_retire
spare row goes dead, is retired by REPAIR SOFT and
the next FUSE PROGRAM, and every collar's repair
port is checked after the power-up load (DR-6)
================================================== ============================

Targets
-------

Each target test prints one line that begins with ``TARGET`` and fails when
its value misses the limit. The element cost, fault location and signature
detection lines take the form ``TARGET <name>: <value> (limit <limit>) PASS``
(or ``FAIL``), and the other two give the value and the limit in words.

========================================== ======================= ===================
Target                                     Line                    Test
========================================== ======================= ===================
Element cost at most N x k + 8 on several  ``element_cost``        top_element_cost
geometries
2,000 single faults, at least 98% located  ``fault_location``,     top_campaign_0,
to address and bit, misses printed by      one per part, with its  top_campaign_32,
class                                      run numbers             top_campaign_63,
                                                                   top_campaign_94
Key-on schedule on the large build, 85% of ``keyon_budget_use``    top_keyon
budget 24 in use and never exceeded, in
light mode (test mode and drawn power
only), after SIGNATURE of memories 13, 37
and 90
The same 2,000 faults in RUNs with the     ``signature_detection`` top_sig_campaign_0,
misr bit, the share that changes the       one per part, with its  top_sig_campaign_32,
signature and misses printed by class.     run numbers             top_sig_campaign_63,
Fails when a fault that fails by compare                           top_sig_campaign_94
keeps the fault-free signature
5,000 random fail maps, at least 98% of    ``bira_verdicts``       bira_target
verdicts equal to the exhaustive search,
misses printed by expected and seen
verdict
========================================== ======================= ===================

The campaign runs on its own build configuration in ``dv/top/campaign``. It
has the RTL and field widths of the small build, with 2 groups of 8 memories of
64 to 256 words, widths from 1 to 72 bits and every read latency. Each RUN puts
one fault drawn at random into every memory, runs March C with every background
and reads each log back with DIAG. The 125 RUNs are split over four processes by
run number, and each process checks its own share against the 98% limit, so the
whole campaign meets it when all four pass. The signature campaign runs the
same faults of the same runs with the misr bit, split the same way, against
the fault-free signatures written by SIGNATURE before the first run.

Design review findings
----------------------

Every case of the design review, DR-1 to DR-11, R2-1 to R2-6, R3-1 to R3-4
and L-1 to L-3, names the tests or runs that cover it in its row of the
Design review table.

Unit tests
----------

Most unit testbenches are described with their units, and the table names the
document and section. It lists every unit test with its build and seeds.

================================ ================= ============================
Tests                            Builds and seeds  Contents
================================ ================= ============================
march, march_large, march_pause  small 1 to 3,     March engine, Verification
                                 large 4 and 5,
                                 small 6
group_infield                    small 1 and 2     March engine, Verification
group                            small 1 and 2     Group 0 with its collars
                                                   and memory models, every
                                                   job against the reference
                                                   stream and log, element
                                                   cost at the memory port,
                                                   stops, resets and log
                                                   read-outs at full fail rate
rbus_merge                       small 1 and 2     Return bus merge alone,
                                                   latency and contents for
                                                   several arities and widths
collar, collar_large             small 1 to 3,     Memory collar, Verification
                                 large 4 and 5
diag, diag_large                 small 1 to 3,     Fail log, Verification
                                 large 4
bira, bira_large, bira_outside,  small 1 to 3,     Redundancy analysis above,
bira_target                      large 4 and 5,    and Verification,
                                 small 1, large 1  Redundancy analysis
                                                   testbench
review_group,                    small 1           Group datapath cases of the
review_reset_ports,                                design review (Design review
review_por_startup,                                table)
review_por_midjob,
review_analysis
host, host_large                 small 1 and 2,    Host alone: reset values,
                                 large 3           every PSLVERR case, the TAP
                                                   instructions, pushes from
                                                   both sides and a full
                                                   queue, the ABORT and STATUS
                                                   bypass, the result FIFO,
                                                   each reset alone in
                                                   traffic, ``tck`` stopped in
                                                   every TAP state, random
                                                   traffic at 5 to 50 MHz
``link_*`` (25 tests)            small and large,  Link, Tests
                                 seeds in its
                                 ``test.mk``
sched, sched_large               small 1 to 3,     Scheduler, Tests
                                 large 4 and 5
safe_group, safe_central         small 1 and 2     Safety unit, Testing
repair, repair_large             small 1 and 2,    Repair unit, Verification
                                 large 3
misr, misr_large                 small 1 and 2,    Signature unit,
                                 large 3 and 4     Verification
ram, ram_macro                   small 1 to 3      RAM wrappers, Verification
models_small, models_large       small 1 and 2,    Verification, Self-test
                                 large 1
================================ ================= ============================

Signature mode
--------------

Unless the table says otherwise, the expected signatures come from
``predict_signature`` and are written by SIGNATURE before the RUN, and every
test ends with a RUN that passes.

================================================== ============================
Feature or corner case                             Test
================================================== ============================
RUN with the misr bit on memories with compare     top_sig_latency
data of read latency 1, 2 and 3 and widths 1 to
72, with March C, the 9N March and a user
algorithm, and DIAG of their SIGNATURE records
Memories without compare data (latency 1 and 3)    top_sig_latency
with every background, and every group by misr
A group RUN without expected signatures completes  top_sig_groups
NOT_TESTED, and passes once they are written
RUN alg=2 leaves the memories without compare data top_sig_groups
untested, by group and by memory
Large build, in the simulator alone: RUN mem=37    top_sig_groups_large
without an expected signature, then RUN groups=ALL
with memories 13, 37 and 90 signed
A missing chunk, a key of another setting (March C top_sig_not_tested
key, RUN alg=1), and a microcode write by APB and
by CONFIG before a RUN of alg 3 each leave the
memory not tested, a March C key survives the
write, and a key queued behind the CONFIG is kept
(S-1)
Every INVALID rule of SIGNATURE, words that just   top_sig_not_tested,
meet them, RUN alg=2 with the misr bit             top_invalid
Element cost in signature mode against N x k + 8,  top_sig_element_cost
TARGET line, and the link TIMEOUT of the build
table, so a job result still takes one slot (S-2)
The signature compare of group 0 forced to equal:  top_sig_check_stuck
CHECK_MISSED, the RUN aborted, no SIGNATURE
record, the flag kept (S-3)
A stuck cell in a memory with compare data fails   top_sig_fail_repair
its RUN by misr and sets the flag, ANALYZE reports
it unrepairable with the signature bit, REPAIR
SOFT counts it not repaired, a compare RUN of the
same setting clears the flag and finds the cell,
ANALYZE repairable, REPAIR SOFT repairs and
re-tests it (S-4)
A compare RUN of fewer backgrounds or another      top_sig_fail_repair
algorithm keeps the flag, a passing signature RUN
clears it
A signature RUN of alg 3 fails on memory 3. A      top_sig_ucode
compare RUN of the same start and backgrounds
clears the flag with no write between them, and
keeps it after a microcode write by APB or by
CONFIG. ANALYZE shows the lost flag of the compare
RUNs' slot
A signature RUN of alg 3 fails on memory 15, the   top_sig_ucode_second_fail
microcode is written and signed, and the same
setting fails again on another cell. A compare RUN
of that setting, which finds only that cell, keeps
the flag
A March C signature fail of memory 3 is cleared by top_sig_ucode_fresh
a compare RUN after a microcode write. A flag of
alg 3 stays through a signature RUN that finds no
key after a write, a passing signature RUN clears
it, and when a failing one sets it again, a
compare RUN of its setting clears it
ABORT while the signature folds, in each cycle     top_sig_abort
from six operations before the end of a job to 30
cycles after it, during SIGNATURE commands and
during the signature fetch of DIAG
rst_n alone in mid-job and in mid-SIGNATURE, with  top_sig_reset
a SIGNATURE pushed from the first cycle after it:
every written flag, last signature and flag
cleared
SIGNATURE to a group made unreachable by lost      top_sig_unreachable
acknowledgements writes nothing and completes
NOT_TESTED
SIGNATURE during INFIELD, and INFIELD under        top_sig_infield
functional traffic never entering a memory without
compare data
================================================== ============================

Limits of the top-level tests
-----------------------------

- The fail count saturating at 65535 needs more failing reads than a short
  test gives, so it is left to the ``diag`` unit test.
- In the small build the link cannot hold an in-field frame past its group's
  first window time, so a start at a later window time by the late-frame rule
  is checked in ``group_infield`` only (Verification, In-field model).
- The specification lets two cases of an aborted RUN count either way (a job
  that ended just before the ABORT, and a job on its way to a collar), so the
  tests that see only the ports accept both (Verification, Aborts). The border
  tests count both exactly.
- The link hands a job over and changes ``unreachable`` on fixed beats of its
  slot, so ``top_unreachable_dispatch`` reaches four offsets between the flag
  and a job hand-over to another group: the same cycle, the flag 15 and 45
  cycles before the hand-over and 285 cycles after it (``make
  sim-top_unreachable_dispatch/1``). Other offsets are not swept.
