# Neapolis-MBIST

Version 1.3.

Neapolis-MBIST is a memory built-in self-test, diagnosis and repair subsystem
in SystemVerilog for up to 128 embedded SRAMs of up to 16K words by 144 bits,
at 533 MHz on ASAP7. A central unit takes 64-bit command words from APB or
JTAG, schedules the tests under a power budget and sends them over a serial
ring to group controllers. Each group controller runs March microcode on one
memory at a time, through a collar that sits at every memory, logs every fail
with its exact fail map and analyses the fails for repair while the test runs.
The repair unit shifts spare allocations into the memories and burns them into
eFuses, and a safety unit checks the controllers themselves.

```
            APB   JTAG                         eFuse array
             |     |                                |
        +----+-----+-----+      +-----------------+ | +----------------+
        |    nmb_host    |      | nmb_sched  x 2  | | |  nmb_repair    |
        | queue, FIFO,   |<---->| dispatch, power |<->| image, chain,  |
        | TAP, registers |      | budget, repair  |   | fuse program,  |
        +----------------+      | commands        |   | fuse load      |
                                +--------+--------+   +-------+--------+
              nmb_safe (central):        |                    | repair chain
              lockstep compare, fault    |                    |
                                 nmb_link_central             |
                                         |                    |
              +-----------serial ring----+-------------+      |
              |                          |                    |
      +-------+--------+        +--------+-------+            |
      | nmb_link_node  |        | nmb_link_node  |    ...     |
      | nmb_group      |        | nmb_group      |            |
      |  nmb_march x 2 |        |                |            |
      |  nmb_agen      |        |                |            |
      |  nmb_diag      |        |                |            |
      |  nmb_bira      |        |                |            |
      |  nmb_safe      |        |                |            |
      +--+----+----+---+        +----------------+            |
         |    |    |  forward bus / return bus                |
    nmb_collar x 8 or 16 (one per memory, nmb_dgen inside) <--+
         |    |    |
       SRAM SRAM SRAM   (functional port, memory port, repair port)
```

## Features

- Two builds from one source: large (8 groups of 16 memories, up to
  16K x 144, 2 spare rows and 2 spare columns, 9 backgrounds) and small
  (2 groups of 8, up to 4K x 72, 1 and 1, 8 backgrounds), chosen by
  `rtl/large.f` or `rtl/small.f`.
- Command words through APB (two writes) or the JTAG command register, an
  8-word command queue, a 32-record result FIFO that APB and JTAG both read
  without locking each other out, ABORT and STATUS bypassing the queue,
  interrupts.
- March engine with one operation per cycle: March C, the 9N March with
  retention pauses and transparent March C in ROM, 32 user microcode entries,
  up and down, row-fast and column-fast, address complement, four data
  patterns, every word background of the build with its inverse.
- Transparent test (RUN with alg 2): word by word, with a save read before the
  first write of every word, so every word keeps its contents, also after
  ABORT or `rst_n` in mid-word.
- In-field test (INFIELD): windows of whole transparent words on one memory of
  a group at a time, round robin, through the collar's enter handshake, with
  per-memory progress kept across windows. Window times come from a time base
  that the centre and every group count alike, phased by group so that the
  windows of different groups never overlap, and every window ends within the
  bound that the command was checked against. In-field fails are logged,
  reported as EVENT records through pending stores in the group and at the
  centre that never stall the ring, and raise the MEMORY fault without
  stopping the mode. Commands that would test or repair complete with BUSY
  while the mode runs.
- Collar at every memory: functional/test multiplexer with no register in the
  functional path, enter handshake, read latency 1 to 3, comparator and fail
  map, forced-mismatch check, save register with write-back, repair register
  segment.
- 64-entry fail log per group that merges repeat fails at one address, with
  counts, first element and background, a per-memory overflow flag, and a read
  port of its own so that DIAG answers within 4 cycles during a failing RUN.
- Redundancy analysis in every group during the test, at one fail word per
  cycle: must-repair rows and columns first, then a fail-address CAM solved
  over the remaining spares in every order in parallel, giving clean,
  repairable, spares exhausted or unrepairable. A memory keeps its allocation,
  verdict and failing settings across RUNs until a repair is confirmed.
- ANALYZE and REPAIR SOFT: verdict and spare records per memory, the repair
  image shifted into the repair chain with its read-back checked, re-tests with
  every setting that found a fail (March C with its backgrounds and up to two
  settings of the 9N March or user algorithms, each with its own start,
  pause length and backgrounds, and a lost flag beyond that or after a write
  of the user microcode), and up to three rounds, so that no memory is called
  repaired unless it passed its re-test.
- FUSE PROGRAM and FUSE LOAD: appended CRC-16 segments with a three-bit commit
  mark, every bit verified and retried, repairs and retired spares, a power-up
  load with double reads and up to three loads before `repair_error`, and a
  rebuild from the chain after `rst_n` alone that keeps soft repairs.
- Safety: a lockstep copy of every engine and of the scheduler compared every
  cycle, forced mismatches into the comparators at every job and command, a
  watchdog on engine progress, a check of every link frame against the
  protocol state, and a latched `fault` with its code that aborts all work
  until software clears it.
- Scheduling under a power budget with per-memory weights, and a serial ring
  with a CRC-16 in two check beats, sequence numbers, retry and per-group
  stop lines.
- Signature mode for memories without compare data (memories 5 and 14 of the
  small build, 13, 37 and 90 of the large build) and for every memory of a
  RUN with the misr bit: every read answer of the job is folded into a MISR of
  the build's widest word, and the signature is compared at the job's end
  with an expected signature that SIGNATURE commands write in 48-bit chunks
  with its setting key. The outcome is pass, fail or not tested, the
  signature is fetched by DIAG, a failing signature is kept in the `SIG`
  registers until a matching signature or a covering compare job clears it,
  and the signature compare is checked against a forced mismatch in every
  signature job. The element cost is that of compare mode.

The interface is specified in [doc/interface.rst](doc/interface.rst).

## Measured results

All figures come from `make test` unless noted, each printed by its test as
a `TARGET` line.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Element cost at the engine's forward bus, 50 geometries of both builds | at most N x k + 8 cycles | N x k + 0 | `make test-march` |
| Element cost at the memory port, group 0 of the small build, latencies 1 to 3, non-power-of-two rows | at most N x k + 8 cycles | N x k + 0 | `make test-group` |
| Element cost at the top level | at most N x k + 8 cycles | N x k + 0 | `make test-top_element_cost` |
| Fault location, 2,000 single faults (stuck-at, transition, coupling within and between words, address decoder), March C with all backgrounds, campaign build of small geometries in four processes | at least 98% located to exact address and bit | 100.00% (2,000 of 2,000) | `make test-top_campaign_0 test-top_campaign_32 test-top_campaign_63 test-top_campaign_94` |
| Element cost in signature mode at the memory port, group 0 of the small build | at most N x k + 8 cycles | N x k + 0 | `make test-group` |
| Element cost in signature mode at the top level, RUN with the misr bit | at most N x k + 8 cycles | N x k + 0 | `make test-top_sig_element_cost` |
| Signature detection, the 2,000 faults of the fault-location campaign in RUNs with the misr bit, March C with all backgrounds | (no target) faults whose signature differs from the model's fault-free one, by class, and every fault found by compare also changes the signature | 100.00% (2,000 of 2,000), none missed in any class, no compare fail with an unchanged signature | `make test-top_sig_campaign_0 test-top_sig_campaign_32 test-top_sig_campaign_63 test-top_sig_campaign_94` |
| Key-on schedule, large build, RUN groups=0xFF alg=0 bg=ALL budget=24 after SIGNATURE commands write the model's expected signatures of memories 13, 37 and 90, light mode (test mode and drawn power followed, memory operations not checked) | at least 85% of the budget in use, never exceeded | 86.4% on average, peak 24 | `make test-top_keyon` |
| BIRA verdicts against an exhaustive NumPy search, 5,000 random fail maps | at least 98% agree | 100.00% (5,000 of 5,000) | `make test-bira_target` |

Synthesis at the slow corner at 533 MHz with the RAM macros (`make synth-small`
and `make synth-large`, outside CI), of version 1.3 with every unit, described
in [syn/README.rst](syn/README.rst):

| Build | Cells | Area | Slack by the layout estimate | Worst ideal-clock slack | Worst clk/tck crossing slack |
|---|---|---|---|---|---|
| small | 206,765 | 31,208 um2 | +10.8 ps | +68.8 ps | +768.7 ps |
| large | 1,176,708 | 181,030 um2 | +1.2 ps | +20.6 ps | +626.3 ps |

`make synth-small` and `make synth-large` exit 0, and both builds meet the
ideal clock. In the large build the worst paths by the layout estimate cross
the border of a scheduler copy, from the result table to the repair unit
(+1.2 ps) and from the APB address, the repair unit and the safety unit into
the scheduler (+3.9 to +9.7 ps), and its worst ideal-clock endpoint is the
fuse loader's address (+20.6 ps). In the small build the worst path by the
estimate and the worst ideal-clock endpoint both lie on the path from the
engine's job register to the link node's retry count. Every path between
`clk` and `tck` is bounded to one `clk` period and meets it, and the reset
tree's paths meet the clock in both builds (worst ideal-clock slack +62.4 ps,
large build). Every unit meets both corners after routing (below).

Layout (`make pnr`, outside CI) of every unit of `syn/pnr/units.txt` whose
RTL, submodules or ports changed in version 1.3 (the host, the collars, the
link centre, `nmb_safe_sched`, the small build's scheduler and group, and the
large build's event store, redundancy analysis and eight scheduler parts),
7 units of the small build and 14 of the large build: every net routed, no
DRC violation from the router, no negative setup or hold slack at the slow and
fast corners (worst setup slack +267.3 ps, worst hold slack +13.3 ps, worst
crossing slack +953.1 ps), and every routed netlist proved equal to its RTL.
The other units keep their layout of version 1.2, 1.1 or 1.0, which passed
the same checks. The synthesized netlist of the small build passes the smoke
test (`make gate-smoke`) and leaves reset from unknown values with every
control output known (`make gate-reset`), both run by `make pnr`. No layout
of a whole build was run. The small build holds some 207,000 cells and the
large build over a million, far past the 40,000 cells that one layout takes
in reasonable time, so the layout runs unit by unit, the large build's group
and scheduler by their parts. The reset tree lies in `nmb_top` and is timed
by whole-build synthesis only. The figures of each unit are in
[syn/README.rst](syn/README.rst).

`make mutants` runs the 75 rows of `dv/mutants/table.tsv`, which are
deliberate test bugs. Rows 18, 29, 31, 33, 36 and 45 of the first draws left
the table when their lines were rewritten. Rows 46 to 66 were drawn for
signature mode over the lines that it added or changed, three in each of the
collar, engine, group, link, scheduler, group safety and signature units
(`--changed-since`, see [dv/mutants/README.rst](dv/mutants/README.rst)). Rows
67 to 81 were drawn in the same way over the lines that version 1.3 added or
changed, three in each of the collar, the group's event store, the host, the
link centre and the scheduler. In the `.ci/run` of version 1.3, 69 rows were
killed by their catching test, rows 8 (return-bus merge node bound) and 16
(link node fragment count) were proved equivalent on both builds, which waives
them with the reason in the table, and rows 53, 66, 69 and 81 survive (see
Known issues).

`make coverage` merges the coverage files of every Verilator run of
`make test` and counts Verilator's line points (one per statement block) and
branch points (one per arm of an `if`) in `rtl/`, with the exclusions of
`dv/coverage/exclusions.tsv`, and the cover properties of the checkers in
`dv/sva/`. `make formal` runs the SymbiYosys proofs described in
[doc/formal.rst](doc/formal.rst).

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Line coverage of the RTL, in every unit | at least 90% | 97.2% in total, lowest host 91.5%, from all 244 Verilator runs | `make coverage` |
| Branch coverage of the RTL, in every unit | at least 90% | 98.9% in total, lowest repair 97.3%, from all 244 Verilator runs | `make coverage` |
| Cover properties of the checkers, among them a signature job's pass, fail and no expected signature | every one reached | 30 of 30, from all 244 Verilator runs | `make coverage` |
| Host FIFO: order, no loss or repeat, exact level, depths 4 and 8 | proved | proved, unbounded | `make formal` |
| JTAG push crossing: written words only, at most once, none written in reset or across a later `rst_n` | proved | proved, unbounded | `make formal` |
| Link node: commands accepted exactly as the sequence rules state, from a free ring with any error the CRC finds, small build | proved | proved, unbounded | `make formal` |
| Link node: each command handed over once and in order across retries, acknowledged only after it ran, small build | proved | proved, unbounded | `make formal` |
| Fail log: one entry per key, merge by OR, exact counts, overflow flag for a new key in a full log, no fail lost without it, 8 entries of a proof configuration | proved | proved, unbounded | `make formal` |
| Fail log read-out: answer exactly 4 cycles after its request under any fail stream, 8 entries of a proof configuration | proved | proved, unbounded | `make formal` |
| Redundancy analysis: no spare given twice or beyond the free ones, a repairable allocation covers every CAM point and every fail of the job, small build | proved | proved, unbounded | `make formal` |
| Scheduler: drawn weight within the budget at every dispatch, one job per group, small build | proved | proved, unbounded | `make formal` |
| Collar: memory port owned by one side, exact `func_busy`, no functional request lost, saved word written back at exit and in reset, every answer at its fixed latency, small build memories 9 and 14 | proved | proved, unbounded | `make formal` |
| Engine watchdog: no wait without progress past `WATCHDOG`, only the exit after a give-up, job ended within `WATCHDOG` + 3 cycles of it, small build, any `WATCHDOG` from 64 | proved | proved, unbounded | `make formal` |
| Engine watchdog: a job whose collar never answers ends, small build, any `WATCHDOG` from 64 | within 2 x `WATCHDOG` + 5 cycles of the job's start | proved, unbounded | `make formal` |
| In-field window within its bound, small build, 64-word memories, window 9 (bound 105 cycles), algorithm 2 and a user algorithm of one read a word | proved | bounded, no failure in 120 cycles, which covers every window starting in the first 13 cycles | `make formal` |
| Signature unit: the signature equals a reference fold of the job's read answers, each folded exactly once and in order, the compare answers pass exactly when key and every chunk match, the forced check's difference all ones, no write of the compared memory during the compare, no store after an abort, fetch answers from the reference, at 4 bits and in both builds (72 and 144 bits) | proved | proved, unbounded (induction, depth 3) | `make formal` |

Coverage per unit (`make coverage`), from all 244 Verilator runs of
`make test` in the `.ci/run` of version 1.3. A unit is named by the second
word of its file names (`nmb_host_fifo.sv` belongs to host):

| Unit | Line points reached | Branch points reached |
|---|---|---|
| bira | 184 of 188 (97.9%) | 188 of 188 (100.0%) |
| collar | 66 of 71 (93.0%) | 52 of 52 (100.0%) |
| diag | 48 of 48 (100.0%) | 74 of 74 (100.0%) |
| event | 17 of 17 (100.0%) | 38 of 38 (100.0%) |
| group | 14 of 14 (100.0%) | 10 of 10 (100.0%) |
| host | 108 of 118 (91.5%) | 159 of 160 (99.4%) |
| lib | 10 of 10 (100.0%) | 14 of 14 (100.0%) |
| link | 78 of 78 (100.0%) | 141 of 142 (99.3%) |
| march | 184 of 191 (96.3%) | 200 of 202 (99.0%) |
| misr | 40 of 40 (100.0%) | 66 of 66 (100.0%) |
| repair | 179 of 187 (95.7%) | 251 of 258 (97.3%) |
| reset | 1 of 1 (100.0%) | 0 of 0 |
| safe | 37 of 37 (100.0%) | 30 of 30 (100.0%) |
| sched | 422 of 428 (98.6%) | 535 of 544 (98.3%) |
| **total** | 1388 of 1428 (97.2%) | 1758 of 1778 (98.9%) |

## Known issues

- The border paths of the scheduler copies in the large build keep only a
  few picoseconds by the layout estimate: +1.2 ps from the result table to
  the `repair.hold` output, +3.9 ps from `paddr` into the register file's
  setup address, and +4.2 to +9.7 ps from the repair unit's and the central
  safety unit's flops into both copies. The estimate budgets each copy's
  border from the times of the whole design, so these paths stay close to
  zero whatever drives them. No layout of the whole design times them.
- A failing setting of the 9N March or a user algorithm that finds both slots
  used sets the memory's lost flag. REPAIR SOFT then never calls the memory
  repaired (it counts as not run) until a FUSE LOAD or `rst_n` clears its
  failing settings, although its allocation is shifted in and FUSE PROGRAM
  burns it (`top_retest_lost`, design review RS-3).
- A write of the user microcode makes every used slot of alg 3 stale and
  sets the lost flag of its memory, also when the write leaves the entry as it
  was or lies outside that slot's algorithm (RS-13), and also when the
  failing code is written back and fails again (RS-14). Such a memory counts
  as not run at every REPAIR SOFT until a FUSE LOAD or `rst_n`, as with RS-3.
  Likewise a failing signature setting of alg 3 is never covered by a compare
  job after a microcode write, so only a passing signature job clears its
  flag (RS-15). No memory is called repaired wrongly in these cases
  (`top_retest_ucode`, `top_retest_ucode_slots`, `top_retest_ucode_march`,
  `top_sig_ucode`).
- The second half of `top_retest_ucode` repeats its input with no microcode
  write and expects REPAIR SOFT to take two rounds, which holds only when the
  analysis gives memory 15 its spare row before its spare column. The
  specification leaves that choice free, so a design that takes the column
  first would fail that half of the test without a fault. This is a limit of
  the test.
- The review of version 1.2 also reported cases in rules that neither it nor
  version 1.3 changed, which are open and untested: `rst_n` in the middle of a
  fuse program pulse (RS-5), a compare job with a shorter pause clearing a
  retention signature's fail flag (RS-6), `por_n` pulsed with power held
  during an in-field window (RS-7), ABORT during a long re-test pass (RS-8),
  and four readings of the specification that it leaves open (RS-9 to RS-12),
  and the review of the microcode rule reported that a passing signature job
  of a weaker setting clears a signature-fail flag (RS-18). Each is described
  in [doc/design_review.rst](doc/design_review.rst).
- Four mutant rows survive their tests, and the table allows no more waivers.
  Rows 69 and 81 of version 1.3 can change no output. Row 69 (the slice of a
  data bit above the collar's last slice taken as one past the slices) reads
  an index outside the slice selects, but it only picks the select of write
  data bits above the memory's width, which are zero on every branch, because
  the saved word is masked to the width. Row 81 (the inverted read word of the
  scheduler's registers reset to zeros) changes only the read word before the
  first configuration read, and the host takes that word only in the cycle
  after a read, when the read has loaded it. Both scheduler copies carry the
  same change, so their lockstep compare sees none. Two rows of signature mode
  survive as well. Row 66 (the REPAIR SOFT round counter counting down from 1)
  is equivalent, because the counter is only compared with 1 and with the
  round limit, and 1, 0, 3 gives the same decisions as 1, 2, 3. Row 53 (a
  node's signature answer no longer waiting behind a job result) differs only
  when a group holds a job result and a signature answer at once, which the
  centre never allows and reports as a link protocol error.

- The `.ci/run` of version 1.3 took 2,856 s of wall time, past the half hour
  that CI aims at, on an 8-core machine that ran nothing else. Its key-on run
  took 1,562 s of that. The key-on run alone, by the simulator command of `make
  sim-top_keyon/1` on one thread and under varying load on that machine, took
  1,220 s of wall time (1,486 s of CPU time) with the RTL of version 1.3, and
  888 s and 1,385 s (1,243 s and 1,677 s of CPU time) in two runs with the RTL
  of version 1.2, so it sets the length of the run with either version. The
  Verilator build of the small build's top-level testbench took about 1,180 s
  of CPU time (about 990 s on version 1.2), and in the `.ci/run` it waited for
  job slots behind the long simulator runs that start first.
- Every top-level test on the large build and the eight campaign parts (fault
  location and signature detection) run in the simulator alone, so their runs add nothing to the coverage figures. The
  reason is Verilator's compile time, over 20 minutes for the large build and
  for the campaign build. Those tests still pass or fail in every CI run, so
  this is a limit of the coverage figures only.
- The link's CRC-16 finds every error of up to three bits, every burst of up
  to 16 bits (so any error within two adjacent beats) and two beats changed by
  the same value, and misses about 1 in 65,536 of the other patterns. This is
  the residual rate of the check, as every code has one, and no path of the
  design. A single upset can't reach it. A frame that passes with such an
  error can carry a wrong field (a job for another collar, say), and the link
  protocol check catches it only when no state expects the frame, so under a
  multi-beat error of that kind a memory that no RUN selected can be tested.
  The CRC-8 of earlier versions missed 1 in 256 of the patterns that touch two
  beats with different changes, which `link_pairs` now shows dropped and
  retried.
- The Murphi model of the link protocol (`make model`) leaves out slot timing
  and fairness, and checks sequence-number wrap only with one group. This is
  a limit of the proof, with no known fault behind it.
- JTAG: a push within eight TCK cycles of the previous one can be dropped and
  then reads as not accepted, and the crossing needs `clk` at least eight
  times faster than `tck`. The specification gives both as rules for the
  tester, and whole 64-bit scans of CMD always keep them, because they are at
  least 68 TCK cycles apart. `top_jtag_back_to_back` shows every such scan
  taken and run at 50 MHz with the shortest TAP path between them (the
  crossing was idle again at most 6 TCK cycles after a push, as its design
  gives). A dropped push gives no completion record and reads as not accepted
  at the next Capture-DR of CMD, so it neither corrupts data nor hangs.
  `top_jtag_rules` pushes twice 5 to 7 TCK cycles apart: the first word is
  always taken whole, and the second is taken, or dropped and then read as
  not accepted with no record.
- JTAG: a TAP that powers up in Update-DR with CMD selected pushes its random
  register at the first `tck` edge, because the TAP reset is synchronous and
  no reset by `tms` comes before that edge. The specification therefore
  requires `trst_n` low at power-up. Without it the word is refused while
  `clk` is in reset, and otherwise queued, where it nearly always completes
  with INVALID but runs if it happens to be a valid command. `top_jtag_rules`
  shows these cases from the ports, with a word left in `CMD`, the TAP in
  Update-DR and `trst_n` high through a power-up: a first edge during `por_n`
  is refused, and one during the fuse load or after it is queued, completes
  as the model predicts and changes no memory word. A TAP held in reset at
  power-up, as IEEE 1149.1 asks of every TAP, pushes nothing, so with the rule
  kept there is no such word, and the block used as specified sees neither
  corruption nor a hang from it.
- JTAG: a command written by Update-DR shortly before `rst_n` falls is pushed
  after the reset when the reset ends before the next `tck` edge, because its
  request rises only at that edge (a cover of `make formal`). The
  specification counts a push at that edge, so the command is one pushed after
  the reset and runs once with its own completion record.
  `top_jtag_back_to_back` shows such a push refused when its edge comes before
  the first `clk` edge that samples `rst_n` high, and taken after it.
- The microcode entries are cleared by `rst_n`, so you load a user algorithm
  again after a reset, and until then RUN and INFIELD with alg=3 complete with
  INVALID and do nothing else (`top_pause_length`). The specification gives
  this, because `rst_n` resets every register of the `clk` domain except the
  repair and save state of the collars.
- The engine's 2-bit epoch relies on the collars' bounded latency. An old
  answer is never taken for a new one, because a collar answers in issue order
  and every job and window ends only after its collar's exit answer or
  refusal, so no answer of an earlier job is in flight when the next one takes
  a new epoch. Only the watchdog's give-up ends a job without the exit answer,
  and the WATCHDOG fault that it raises aborts all work.
- A collar discards an operation sent while its enter answer is still
  undecided (a protocol violation that its checker flags). The engine sends
  its collar nothing between the enter request and the answer, so this does
  not happen at `nmb_top`.
- A collar that leaves test mode in mid-job marks its exit answer, and the
  engine ends that job as aborted, but an in-field window ignores the mark and
  keeps the progress of that window. Only a reset of the whole `clk` domain
  takes a collar out of test mode at the top, and it ends the mode too. In a
  group used alone, the words after the collar left test mode would count as
  tested without being tested, but they keep their data, because a collar
  outside test mode never touches the memory. `top_infield_reset` shows the
  case of the top: after `rst_n` inside a window no memory enters test mode
  in the next three periods, and every word keeps its data.
- A planted fault that drops the redundancy analysis cascade's wait for a
  pending CAM write is caught by `bira_target` (19 of 5,000 maps disagree and
  a checker assertion fires) but not by the random `bira_large` seed. This is
  a weakness of the random test, not of the design.
- In-field: `top_infield_abort` places ABORT at 7 of the 9 positions of a word
  that the memory port can tell apart, because a stop just before a restoring
  write and one just after it look alike there. This is a limit of the
  top-level test, not of the design.
- In-field: `top_infield_late_frame` drops in-field frames at the top, but in
  the small build the link cannot hold a frame past its group's first window
  time, so a start at a later window time by the late-frame rule is tested in
  `group_infield` only. This is a limit of the top-level test, not of the
  design.
- The top-level model accepts either count for the two cases of an aborted RUN
  that the specification leaves open and the ports do not show: a job that
  ended less than 2 x `TIMEOUT` cycles before the ABORT, and a job on its way
  to the collar of a group that was free. This is a limit of the testbench.
  The two cases change only the payload field that counts a job, never a
  memory word or the progress of a command. The border tests
  (`top_abort_border` and the others of its section in
  [doc/test_plan.rst](doc/test_plan.rst)) count both cases exactly from the
  scheduler's down and up ports inside `nmb_top`, which they read as `job_t`
  and `jres_t` in the low bits of the payloads, and they aim their ABORTs,
  faults and pushes from hand-over and crossing times that they measure first.
- In Verilator, read data outside its cycle is random rather than X. This is
  a limit of Verilator, which has no X, and the simulator runs every
  top-level test with X on read data outside its cycle.
- `top_unreachable_dispatch` reaches four offsets between an `unreachable`
  flag and a job hand-over to another group: the same cycle, the flag 15 and
  45 cycles before the hand-over and 285 cycles after it
  (`make sim-top_unreachable_dispatch/1`). Other offsets are set by the
  link's slot beats and are not swept.

## Testing

The checks that CI runs on every change:

    make -k -j$(nproc) formal test coverage mutants lint elab

A full `.ci/run` of version 1.3 on a clean clone with an empty HOME passed
in 2,856 s of wall time (21,861 s user and 455 s system CPU time on 8 cores),
on a machine that ran nothing else. Sampled every minute, the clone never
took more than 4.3 GB of disk. Every proof, lint and elaboration step passed, all 501 runs of the 171
tests passed, coverage passed (figures above) and the mutant step ended as
described above. The longest chains were the key-on run in the simulator
(1,562 s of wall time, 2,176 s of CPU time) and the Verilator build of the
small build's top-level testbench (1,468 s of wall time, 1,290 s of CPU
time), which every Verilator run of a top-level test waits for (see Known
issues).

`make test` runs every unit and top-level test in the simulator and in
Verilator, except the tests marked for one simulator in
`doc/verification.rst`. Every Verilator binary counts line, branch and cover
points, and every Verilator run writes them into its run folder
(`build/NAME/coverage_SEED.dat`). `make coverage` waits for those runs, merges
their files and fails when the file of a Verilator run that is not marked
as a known issue is missing, when a unit has less than 90% of its lines or
branches reached, or
when a cover property of the checkers in `dv/sva/` is never reached. Lines and
cover properties left out are listed with their reasons in
`dv/coverage/exclusions.tsv`, and the points never reached in
`build/coverage/uncovered.txt`. `make formal` runs the SymbiYosys proofs
described in [doc/formal.rst](doc/formal.rst). `make mutants` waits for the catching
test of every row of `dv/mutants/table.tsv`, then runs every row against its
test (a row whose test has a failing run, even one marked as a known issue,
is reported as not run), and proves
the waived rows equivalent with eqy (see
[dv/mutants/README.rst](dv/mutants/README.rst)). `make lint` runs Verilator
`-Wall` and slang on both builds, with the waivers in `lint/waivers.vlt`, with
both bodies of the RAM wrappers. `make elab` elaborates both builds in
synthesis and refuses latches, combinational loops and undriven or multiply
driven nets. `make model` runs the Murphi model of the link protocol and is not
part of CI. It needs the Debian package rumur (`apt-get install rumur`). The BIRA target needs Python 3 with NumPy. The tools behind each
step are listed in [tools/README.rst](tools/README.rst).

Each seed of a test is a target of its own in each simulator (`sim-NAME/SEED`
and `vl-NAME/SEED`), so `make -j` runs them side by side, and `test-NAME`
collects them. You can run one seed alone, for example
`make vl-top_smoke/2`. Tests that share a testbench, top and build share one
Verilator binary, and its C++ is compiled by a make below yours that shares
the job slots of your `-j`. A simulator run takes one thread unless its test
sets `NAME_SIM_THREADS`, because on a full machine one thread per run costs
the least CPU time. Runs of one testbench, top and build share the
simulator's compiled design in `build/sim_cache`. Every binary compiles the
objects of Verilator's run-time library through ccache when it is installed,
so only the first build compiles them, and a binary whose runs take a few
seconds in all compiles at -O0 (see `doc/verification.rst`). The key-on, fuse
and campaign tests start first, because they take longest. Every build and
run prints its wall and CPU time, and every mutant row its wall time, so a CI
log shows where the time goes. `make mutants` runs `MUTANT_JOBS` rows at a
time, the number of cores by default.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists of both builds |
| `dv/` | Models, unit testbenches, the top-level testbench and its tests, bound checkers, proofs, mutant table, coverage exclusions |
| `doc/` | Interface specification, design notes, design review, verification |
| `model/` | Murphi model of the link protocol |
| `scripts/` | Mutant draw and run, coverage merge, fail-map draw and exhaustive verdict search |
| `syn/` | Timing constraints, synthesis notes, the layout's config, unit list and report check, gate-level tests |
| `sw/` | C register header |
| `tools/` | Commands of the team's own tools |
| `lint/` | Lint waivers, each with its reason |
| `.ci/` | The CI entry point |
