Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported each fault
with the case that shows it. A second review of the plan added the cases R2-1
to R2-6, and a review of the change that registers the scheduler's stop inputs
and adds the link protocol fault added R3-1 to R3-4, and a review of signature
mode added S-1 to S-5. A review of the failing settings that REPAIR SOFT
keeps in slots and of the reset tree added RS-1 to RS-12, of which RS-5 to
RS-12 concern rules that those changes left as they were and stay open. A
review of the rule that a microcode write sets the lost flag of every memory
with a slot of alg 3 added RS-13 to RS-18. RS-16 and RS-17 are fixed, RS-13
to RS-15 are limits of the rule that stay open, and RS-18 concerns a rule
that the change left as it was. The cases from L-1 on were found
later, during unit testing. Every fix is part of the specification.

Each row names the tests and runs that cover its case. You run a test with
``make test-<name>``, and each of them also runs in ``make test``. ``make
formal`` runs in CI as well, while ``make model`` runs the link protocol model
outside it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Two fails at one new address in consecutive cycles (two reads in one
       element, or the reads at a direction turn at the last address) missed
       each other in the log's first stage. Two entries of count 1 appeared
       instead of one of count 2, and the log filled twice as fast.
     - Wrong result
     - The first stage also compares with the keys in stages two and three,
       and a match is a hit with the map and count forwarded. The redundancy
       analysis keeps its allocation state in one stage and reads its points
       through a bypass of the pending write.
     - ``make test-diag`` (stuck bit at address 0 and at the last address
       under March C and under up(r0,r0), one entry with the model's count
       and map), ``make test-group`` (stuck bits at address 0 and at the last
       address under March C), ``make test-top_faults``, ``make test-bira``
       and ``make test-bira_large`` (one new address in consecutive cycles
       counted once), ``make formal`` (the fail log proof, one entry per key
       holding the OR of its fail maps and their count, with a fail in any
       cycle)
   * - DR-2
     - Redundancy analysis counted fails on lines it had just allocated. A
       stuck I/O became a must-repair column, and then each later word with
       one more failing bit a must-repair row, giving unrepairable where one
       column, or two columns and a row, repair it. The row test also let one row put up to
       32 points in the CAM.
     - Wrong result
     - Fail words are masked by the lines allocated in the job, and only a
       spare loaded at job start can be marked defective. The row test counts
       distinct uncovered columns, and the CAM holds 2 x ``SPARE_ROWS`` x
       ``SPARE_COLS`` points (8 in the large build).
     - ``make test-bira`` and ``make test-bira_large`` (stuck I/O alone, with
       three later cells, with a column already loaded), ``make
       test-bira_target`` (5,000 random maps against an exhaustive search),
       ``make test-review_analysis`` (stuck I/O alone, with a cell, with the
       spare column in use), ``make test-top_repair_rows_cols`` (stuck I/O in
       every row plus one cell, small build), ``make test-top_fuse_retire``
       (stuck I/O in every row, large build)
   * - DR-3
     - A window judged a collar idle from a registered view. A functional
       request raised a cycle or two later met the save read, so either the
       functional access was lost or the engine waited for a save read that
       never came.
     - Data corruption or hang
     - The collar grants or refuses test mode through an enter handshake, in
       the first cycle without a functional request, and the group issues
       nothing before the answer.
     - ``make test-collar`` (functional requests in every cycle around entry
       and exit, refusal), ``make test-review_group`` (enter scenario),
       ``make test-top_refusal`` (functional requests around every enter
       handshake of a RUN), ``make test-top_infield_edges`` (a functional
       request on each edge from 10 before to 4 after an in-field window's
       start and from 4 before to 1 after its end, a memory held busy refused
       while the round robin moves on), ``make formal`` (the collar ownership
       proof, with the port owned by one side and ``func_busy`` raised only
       after a cycle without a request)
   * - DR-4
     - ABORT while a command's acknowledgement was on the ring made the next
       RUN reuse a sequence number. The group took it for a duplicate and
       never ran it, and the centre waited for good.
     - Hang
     - A stop resets the sequence numbers and retry state at both ends, and
       duplicates are detected on epoch and sequence number together.
     - ``make model`` (a stop while an acknowledgement is on the ring),
       ``make test-link_dr4`` (ABORT while the acknowledgement is on the
       ring, then a command that must run once), ``make test-top_abort`` (a
       RUN pushed right behind a JTAG ABORT), ``make test-top_abort_dispatch``
       (ABORT 0 to 63 cycles after a RUN, then a RUN at once), ``make
       formal`` (the link node proof, with the sequence numbers cleared at
       every stop and each command handed to the group once)
   * - DR-5
     - Two aborts within one ring lap returned the one-bit epoch to its old
       value, so a command frame still on the ring was accepted and ran March
       C on a live memory with no weight reserved.
     - Data corruption
     - After a stop the centre sends the group nothing for ``QUIET`` cycles,
       one ring round trip. A stop within that interval restarts it without
       toggling the epoch again.
     - ``make model`` (a second stop while a command of the first epoch is
       on the ring), ``make test-link_dr5`` and ``make
       test-link_directed_large`` (two or three stops a few cycles apart, then
       a command that must run once), ``make test-top_abort_dispatch`` (two
       ABORTs 2 to 6 cycles apart at eight delays after a RUN, then a RUN)
   * - DR-6
     - A spare burned at wafer sort and later found defective could not be
       retired. Every power-up enabled both it and its replacement on one
       row, giving spares exhausted at every key-on.
     - Wrong result
     - FUSE PROGRAM writes a retire record for a defective spare. FUSE LOAD
       restores its defective flag and never enables it at the repair port.
     - ``make test-top_fuse_retire`` (large build, in which a burned spare row goes
       dead, is retired by REPAIR SOFT and the next FUSE PROGRAM, and after
       power-up the retired spare stays disabled and a RUN passes), ``make
       test-repair`` and ``make test-repair_large`` (a burned spare retired,
       then marked defective and not enabled after power-up)
   * - DR-7
     - A segment cut off during FUSE PROGRAM (verify failure, ABORT or reset)
       had no valid CRC, so every later FUSE LOAD failed for the life of the
       part.
     - Wrong result
     - The header with the record count is programmed first and the three
       commit bits last, once the CRC reads back. FUSE LOAD skips an
       uncommitted segment and reports it, and FUSE PROGRAM appends after it.
     - ``make test-top_fuse_cut`` (verify failure and ABORT in mid-program,
       FUSE LOAD, FUSE PROGRAM again), ``make test-top_safety_fuse_engine``
       and ``make test-top_safety_fuse_sched`` (lockstep fault in the header,
       the records, the CRC and the read-back before the commit mark), ``make
       test-repair`` and ``make test-repair_large`` (a bit that never
       verifies, ABORT and ``rst_n`` in mid-program, each followed by a load)
   * - DR-8
     - A group marked unreachable after lost acknowledgements kept testing
       while the centre released its weight and dispatched others, drawing
       36 units against a budget of 24.
     - Budget exceeded
     - The centre raises the group's own stop line and holds its weight until
       the group's ``idle`` is high 16 or more cycles after the stop, for at
       most ``STOP_BOUND`` (1024) cycles. The group's remaining memories are
       reported not tested.
     - ``make test-sched`` (its ``unreachable`` case, the weight held until
       idle and for the bound), ``make test-link_unreachable``, ``make
       test-top_link_errors`` (every acknowledgement of one group dropped in
       mid-RUN under budget 3, the drawn-power monitor on), ``make formal``
       (the scheduler power budget proof, every dispatch within the budget
       with a stopped group's weight drawn until its idle line or the
       bound)
   * - DR-9
     - A reset of ``clk`` alone between the inverting and the restoring write
       of a transparent word left that live word inverted.
     - Data corruption
     - While ``rst_n`` is low, a collar whose dirty flag is set writes the
       saved word back and holds ``func_busy`` high until it has done so.
       ``rst_n`` must last at least two cycles.
     - ``make test-collar`` (``rst_n`` at each cycle offset of a transparent
       word), ``make test-top_infield`` (``rst_n`` at 24 points of a
       transparent word of RUN alg=2), ``make test-top_infield_reset``
       (``rst_n`` at each cycle of an in-field window and at random points of
       a window with read latency 3, then every word and every functional
       read checked), ``make formal`` (the collar ownership proof, the saved
       word written back while ``rst_n`` is low and at exit before
       ``func_busy`` falls)
   * - DR-10
     - The INFIELD acceptance check compared operations with cycles
       (period=512 window=64 was accepted, yet windows ran 77 cycles and
       overlapped), and a window shorter than one word never advanced.
     - Wrong result
     - INFIELD is refused when the period divided by the group count is below
       the window bound in cycles, ``W + ((W >> 1) << 3) + 64``, or when the
       window holds fewer operations than one word.
     - ``make test-top_infield_bound`` (the period just below the bound, 512
       with window 64 and windows shorter than one word refused, the period
       at the bound accepted, and a group share one cycle above the bound
       running 80 periods with traffic and no windows overlapping)
   * - DR-11
     - The fault campaign, one fault per RUN, needed 41M to 655M simulated
       cycles, and the large-build schedule test over 1.4M cycles on the full
       design, far beyond the CI time.
     - Missed CI time
     - The campaign puts one fault in every memory of a RUN, on small
       geometries, and splits its RUNs over four parallel processes. The
       key-on schedule runs as a process of its own.
     - ``make test-top_campaign_0``, ``make test-top_campaign_32``, ``make
       test-top_campaign_63``, ``make test-top_campaign_94`` and ``make
       test-top_keyon`` (in the simulator, its own process). Each run prints
       its wall and CPU time in the CI log. A full CI run of
       version 1.0 took 1,296 s, within the half-hour aim.
   * - R2-1
     - ``rst_n`` alone during an in-field window on a row held by a soft
       repair was followed by an automatic FUSE LOAD. It dropped the soft
       repair, so the data held in the spare was lost while ``repair_ready``
       reported success.
     - Data corruption
     - The repair update registers are reset only by ``por_n``. After
       ``rst_n`` alone the image is rebuilt from the chain without FUSE LOAD.
     - ``make test-collar`` (``por_n`` behaviour of the repair register),
       ``make test-top_repair_reset`` (``rst_n`` alone in mid-traffic on a
       soft-repaired row), ``make test-top_fuse_reset`` (the same on a row
       repaired from the fuses), ``make test-top_infield_repair_reset``
       (``rst_n`` at 16 points of an in-field word on a soft-repaired row,
       then the repair port, every word and every functional read checked),
       ``make test-repair`` and ``make test-repair_large`` (``rst_n`` alone
       and in mid-shift, no fuse access, the image rebuilt from the chain)
   * - R2-2
     - A weaker later RUN (March C after a retention fail) replaced the
       failing verdict with clean, so a found fault was never repaired, and a
       re-test with other settings could call a memory repaired.
     - Wrong result
     - The image keeps each memory's allocation, its worst verdict and the
       settings of every failing RUN since its last confirmed repair. A RUN
       starts the analysis from that allocation, and REPAIR SOFT re-tests
       with each failing algorithm and the union of the failing backgrounds.
     - ``make test-top_repair_retention`` (RUN alg=1 finds a retention
       fault, a March C RUN passes, and REPAIR SOFT re-tests with the 9N
       March and its pause), ``make test-bira`` and ``make test-bira_large``
       (fails only on kept lines give repairable)
   * - R2-3
     - A wordline fail crossing a column replaced by a loaded spare condemned
       that good spare and gave spares exhausted where the free spare row
       repairs it.
     - Wrong result
     - A fail on a replaced line is an ordinary point, and a loaded spare is
       marked defective only when no solution covers its fails otherwise.
     - ``make test-top_repair_wordline``, ``make test-review_analysis``,
       ``make test-bira`` and ``make test-bira_large`` (row 7 failing in
       every bit across a loaded column)
   * - R2-4
     - With ``tck`` stopped, the TAP kept random power-up state, and a request
       flop at 1 pushed a random command at the end of ``rst_n``.
     - Data corruption
     - The request is a level with a four-phase handshake, and the ``clk``
       side ignores it after reset until it has seen it low.
     - ``make test-host`` (``tck`` stopped in each TAP state with random
       flops), ``make test-top_tck_stopped``, ``make formal`` (the JTAG push
       crossing proof, which starts every flop at an arbitrary power-up
       value, lets ``tck`` stop at any time and finds only words written by
       Update-DR pushed, each at most once)
   * - R2-5
     - One weak commit bit sensed 0 made a committed segment look
       uncommitted, so its repairs were skipped silently.
     - Wrong result
     - The commit mark has three bits. Only all three clear means
       uncommitted, and any other value sends the segment through the CRC
       check.
     - ``make test-top_fuse_commit_weak`` (one and then two commit bits that
       always sense 0, the segment still checked and applied, by command and
       at power-up), ``make test-repair`` and ``make test-repair_large`` (a
       weak commit bit)
   * - R2-6
     - In-field fail events had no flow control. A full result FIFO stopped
       the acknowledgements, the group was marked unreachable and its healthy
       memories were no longer tested.
     - Wrong result
     - Event frames are always acknowledged. The centre keeps one pending
       event per memory, merges repeats into it and writes its EVENT record
       when the result FIFO has room.
     - ``make test-top_infield_events`` (a stuck bit under INFIELD with the
       result FIFO full for 140 periods, in which every memory keeps its
       windows, no group becomes unreachable, the fault is MEMORY and
       nothing is aborted, and EVENT records report every fail once the FIFO
       is read)
   * - R3-1
     - ABORT acts one cycle after its push, because the scheduler takes it
       through a register at its border. A job loaded for the link in the
       push cycle was taken by the link in the abort cycle while the open
       jobs were swept. The job was left open, and the next RUN waited for
       its group for good, or it was missed by the aborted count.
     - Hang or wrong result
     - A job that the link takes up to and including the abort cycle is
       stopped on the ring, counts in no field of the payload and has the
       outcome aborted, and the sweep runs after every such hand-over. A job
       still held at the down port is withdrawn and counts as not tested. A
       fault acts in the cycle after ``fault`` rises, with the same rules.
     - ``make test-top_abort_border`` (ABORT pushed in each cycle from 3
       before to 3 after the hand-over, with the link ready and with the
       link quiet after an earlier ABORT, each followed by a RUN),
       ``make test-top_fault_border`` (the same with a lockstep fault),
       ``make test-top_unreachable_dispatch`` (an ``unreachable`` flag rising
       next to a hand-over to the other group),
       ``make test-sched`` (its ``abort_dispatch`` case, with the abort cycle
       from three before to three after a dispatch, link ready and not
       ready)
   * - R3-2
     - A job waiting at the link through a stop, or handed over during the
       quiet interval of an earlier stop with a second stop merged into it,
       was sent in the new epoch and ran after ABORT or under a latched
       fault, drawing power that nothing reserved.
     - Budget exceeded, wrong result
     - Every stop, merged or not, drops what the centre holds unsent for the
       group (a job at the down port, a command waiting for its slot, the
       retry copy). Only the epoch toggle and the quiet interval merge.
     - ``make test-top_stop_quiet`` (a fault, and separately a second ABORT,
       at points across the quiet interval of an ABORT while a new RUN's job
       waits for the link, after which no memory enters test mode for over
       2,000 cycles and the RUN completes as ABORTED, with the drawn-power
       monitor on), ``make test-sched`` (its ``abort_dispatch`` case, where a
       fault in the quiet interval with a RUN waiting sends no job, and its
       ``ucode_stop`` case, where a microcode copy that a stop drops is sent
       again), and the link checker's
       ``a_nothing_held`` in every link and top-level test
   * - R3-3
     - A result frame of the old epoch still on the ring after ABORT raised
       the new link protocol fault, so nearly every ABORT during a RUN would
       latch a false fault.
     - False fault
     - A protocol error is only a frame that passes its check, carries the
       current epoch of its group, is no repeat and is expected by no state.
       Everything else is dropped silently, also while the stop line is high.
     - ``make test-link_protocol`` and ``make test-link_protocol_large``
       (forged frames, where stray acknowledgements and unexpected frames of
       the current epoch are reported and the same frames of the old epoch,
       during a stop, with broken check beats or as repeats are not),
       ``make test-top_abort_results`` (ABORT at six delays after a failing
       job's result leaves each group, and at four delays after a DIAG
       fragment, with no fault and exact payloads, then a RUN and a DIAG),
       ``make test-top_protocol_error`` (a stray acknowledgement, a DIAG
       fragment with no DIAG running and a command out of sequence at the
       start of an epoch, each written onto the ring with good check beats,
       must raise LINK_PROTOCOL and abort the RUN, a later lockstep fault
       keeps the code, and a RUN after the clear passes), ``make formal``
       (the link node proof, ``protocol_error`` only for a frame of the
       current epoch with good check beats that no state expects). Every other link test
       fails on any protocol error, and every top-level test on a fault that
       it does not expect.
   * - R3-4
     - A RUN pushed in the cycle after an ABORT met the registered queue
       clear and vanished without a record, or a command taken from the
       queue in the push cycle of ABORT escaped the clear.
     - Wrong result
     - The host and both scheduler copies act on ABORT in the same cycle, the
       abort cycle after its push. Only the commands queued at the start of
       that cycle are dropped, and a command taken from the queue in the push
       cycle completes with ``ABORTED`` as the running command.
     - ``make test-top_abort_push`` (a RUN pushed by JTAG around an APB ABORT
       and by APB around a JTAG ABORT, in each cycle from 2 before to 3 after
       it, while another RUN runs),
       ``make test-sched`` (its ``abort_queue`` case, words popped, queued and
       pushed around ABORT and a safety fault)
   * - S-1
     - Memory 37 holds the expected signature of March C with every
       background, and RUN mem=37 alg=1 compared the 9N March's signature
       with it, so a good memory failed and ANALYZE called it unrepairable.
     - Wrong verdict
     - The expected signature carries a setting key (algorithm, start,
       background mask). A job whose setting differs, or whose chunks or key
       are not all written, finds no expected signature and its memory is not
       tested. A microcode write clears every key of algorithm 3.
     - ``make test-top_sig_not_tested`` (a missing chunk, a key of another
       setting, a microcode write before an alg 3 signature RUN, each not
       tested), ``make test-misr`` (key compare and the key clear)
   * - S-2
     - A 144-bit signature and its outcome in the job result no longer fit
       the one slot that a job result takes, which stop-and-wait, duplicate
       detection and the stop flush rely on.
     - Slot budget
     - The signature stays in the group's store, the job result carries only
       the outcome, and DIAG fetches the signature chunk by chunk.
     - ``make test-link_signature`` and ``make test-link_signature_large``
       (slot lengths of both builds checked at start, SIGNATURE frames and
       fetches with retries and stops), ``make test-top_sig_latency`` (DIAG
       streams every chunk equal to the model's signature),
       ``make test-top_sig_element_cost`` and ``make test-group`` (element
       cost N x k + 0 in signature mode)
   * - S-3
     - The signature compare's equality output stuck at equal let a memory
       with a stuck cell pass its signature job, because the job-start check
       exercised only the collar's comparator.
     - False pass, no fault
     - Every signature job drives the signature compare with the signature
       against its inverse. The difference must be all ones over the MISR
       width, and a missing mismatch is a comparator-check fault.
     - ``make test-top_sig_check_stuck`` (the compare forced stuck in the
       testbench raises ``CHECK_MISSED``), ``make test-safe_group`` and
       ``make test-group``
   * - S-4
     - Memory 52 failed a RUN with the misr bit, then a compare RUN found a
       repairable fault, but the signature-fail flag still made ANALYZE say
       unrepairable and REPAIR SOFT skip it, and nothing cleared the flag.
     - Wrong verdict
     - A later compare job whose setting covers the failing one clears the
       flag and its fails reach the analysis. A matching signature job also
       clears it.
     - ``make test-top_sig_fail_repair`` (signature fail, compare RUN of the
       same setting, ANALYZE repairable, REPAIR SOFT repaired after its
       re-test), ``make test-sched`` (its signature cases)
   * - S-5
     - Memories without compare data in the build tables capped the
       fault-location figure, so the 98% target was missed by construction.
     - Target missed
     - The location target counts memories with compare data only, and the
       campaign build has none without. A separate campaign counts the faults
       that change a signature, by class.
     - ``make test-top_campaign_0`` and its three other parts (location),
       ``make test-top_sig_campaign_0`` and its three other parts (signature
       detection by class)
   * - RS-1
     - A RUN whose ``pause`` field is 0 ran with the ``PAUSE`` register, and
       the failing setting did not say which pause length it kept, so a later
       write of ``PAUSE`` could shorten a retention re-test.
     - Wrong result
     - A setting keeps the pause length that its job ran, the register's value
       for a zero field.
     - ``make test-top_retest_pause_register``
   * - RS-2
     - Rules about the ``clk`` domain in reset named the ``rst_n`` and
       ``por_n`` pins, which disagree with the delayed interval of the reset
       tree in the two cycles after each edge (an APB write to ``CMD_HI`` in
       the cycle after ``rst_n`` falls).
     - Ambiguity
     - Every rule names the interval of the domain in reset, which the Resets
       section defines.
     - ``make test-top_reset_edges``, ``make test-top_reset_traffic``, ``make
       test-top_reset_jtag_pending``
   * - RS-3
     - A memory whose lost flag is set can't be confirmed by REPAIR SOFT until
       a FUSE LOAD or ``rst_n`` clears its failing settings, although its
       allocation is shifted in and FUSE PROGRAM burns it.
     - Wrong result
     - None in this version. The specification gives the outcome (not run,
       never repaired), and Known issues lists the limit.
     - ``make test-top_retest_lost``
   * - RS-4
     - A write of the user microcode between a failing RUN with alg 3 and
       REPAIR SOFT makes the slot's re-test run other code than the one that
       failed, and the memory can be called repaired.
     - Wrong result
     - A microcode write makes every used slot of alg 3 stale and sets the
       lost flag of its memory, so the memory counts as not run. The
       scheduler keeps one stale flag per slot and memory in flops, set by
       the write, and no loop walks the image.
     - ``make test-top_retest_ucode`` (the case above on memory 15, and the
       same input without the write, which repairs), ``make test-sched``
       (``ucode_lost``)
   * - RS-5
     - ``rst_n`` in the middle of a fuse program pulse cuts the pulse short,
       and a bit that then senses differently on each read makes every later
       load fail.
     - Data corruption
     - Not changed in this version. Listed in Known issues.
     - None
   * - RS-6
     - A compare job with the same algorithm, ``start`` and mask but a shorter
       pause clears the signature-fail flag of a failing retention signature.
     - Wrong result
     - Not changed in this version. Listed in Known issues.
     - None
   * - RS-7
     - ``por_n`` pulsed while power stays up, during an in-field window,
       clears the save state without a write-back and leaves a word inverted.
     - Data corruption
     - Not changed. The specification requires ``por_n`` only at power-up, and
       Known issues lists the case.
     - None
   * - RS-8
     - ABORT during a re-test pass of long retention jobs is read as waiting
       for the whole pass, which would keep collars in test mode far past the
       stop bound.
     - Ambiguity
     - Not worked through in this version. Listed in Known issues.
     - None
   * - RS-9
     - Resets lists what ``rst_n`` keeps without the image's burned flags,
       which the FUSE LOAD section keeps.
     - Ambiguity
     - Not changed. The image sits in a RAM, which no reset clears, and the
       FUSE LOAD section states that the rebuild keeps the burned flags.
     - None
   * - RS-10
     - A JTAG push edge within a fraction of a ``clk`` cycle of the reset's
       start or end is dropped or taken by the one-cycle rule, which two
       synchronizer flops can't resolve exactly.
     - Ambiguity
     - Not changed in this version. Listed in Known issues.
     - ``make test-top_jtag_back_to_back``, ``make test-
       top_reset_jtag_pending``
   * - RS-11
     - The three REPAIR SOFT counts give no precedence when a memory fails a
       re-test in one round and has one not tested in the next.
     - Ambiguity
     - Not changed in this version. Listed in Known issues.
     - None
   * - RS-12
     - Which image fields a passing re-test writes (``analysed``, ``tested``)
       is not listed, so an ABORT between passes leaves it open whether the
       next REPAIR SOFT takes the memory.
     - Ambiguity
     - Not changed in this version. Listed in Known issues.
     - None
   * - RS-13
     - Small build, memory 15 with the cell at 0x050 stuck at 0 in bit 5 and
       good spares. ``UCODE[0]`` = 0x00003 and ``UCODE[1]`` = 0x20001
       (up(w1), up(r1)) are loaded, RUN ``0x1E00043C00000024`` fails and fills
       slot 0, and ANALYZE ``0x3000000800000000`` reports the memory
       repairable. ``UCODE[4]`` = 0x2039C then loads a transparent algorithm
       for INFIELD and sets the lost flag, although entries 0 and 1 are
       unchanged. REPAIR SOFT ``0x4000000000000000`` re-tests up(w1), up(r1)
       exactly as it failed, and the re-test passes, yet the memory counts as
       not run and the command completes with ``NOT_TESTED``. A write of the
       value that an entry already holds, as from a script that loads its
       algorithm before every RUN, does the same.
     - Wrong result
     - None in this version. Any write counts, because telling which writes
       reach a slot's code would need each slot's ``start`` in flops or a walk
       of the image. The memory counts as not run, so no repair is called
       confirmed wrongly. Listed in Known issues.
     - ``make test-top_retest_ucode``, ``make test-top_retest_ucode_slots``
       (an entry written with the value it holds), ``make
       test-top_retest_ucode_march`` (an entry outside the code, by CONFIG)
   * - RS-14
     - The same memory and code. RUN ``0x1E00043C00000024`` fails and fills
       slot 0. ``UCODE[0]`` = 0x00002 and ``UCODE[1]`` = 0x20000 set the lost
       flag, and ``UCODE[0]`` = 0x00003 and ``UCODE[1]`` = 0x20001 then put
       the failing code back. The same RUN fails again and merges into slot
       0, and ANALYZE reports repairable. REPAIR SOFT repeats the failing
       setting exactly and passes, but the lost flag stays set. The memory
       counts as not run at every REPAIR SOFT until FUSE LOAD, which drops the
       allocation that was not burned, or ``rst_n``, which clears the user
       algorithm.
     - Wrong result (repair never confirmed)
     - None in this version. The memory is held as with RS-3 until a FUSE
       LOAD or ``rst_n``, never called repaired. A check of the code in every
       slot key is a larger change. Listed in Known issues.
     - ``make test-top_retest_ucode``
   * - RS-15
     - Memory 15 as in RS-13. SIGNATURE ``0xB18F00000000C001`` writes the key
       of alg 3, ``start`` 0 and background 0x1, and chunks 0 and 1 take the
       model's fault-free signature of that code. RUN ``0x1E00043C00000026``
       (the ``misr`` bit) fails and sets the flag in ``SIG[15]``. ``UCODE[0]``
       = 0x00003 writes the entry again, unchanged. RUN
       ``0x1E00043C00000024`` then fails and its fail reaches the analysis,
       but the job no longer covers the failing setting. ANALYZE reports
       unrepairable with the signature bit, and REPAIR SOFT leaves the memory
       out. Only a passing signature job can now clear the flag, and none
       passes while the stuck cell is not repaired (except one of a setting
       that misses it, see RS-18), so memory 15 is held until ``rst_n``. This
       is the case of S-4 again.
     - Wrong verdict
     - None in this version. The flag stays set, so the memory is never
       called repaired without the failing setting, which is the safe side.
       Listed in Known issues.
     - ``make test-top_sig_ucode``
   * - RS-16
     - Memory 15 fails RUN ``0x1E00043C00000024`` with up(w1), up(r1) in
       entries 0 and 1, and ANALYZE reports repairable. ``UCODE[1]`` = 0x00001
       drops the last flag, and entries 2 to 31 were never written, so a RUN
       of alg 3 from entry 0 would complete with ``INVALID``. REPAIR SOFT
       still re-tests slot 0 from entry 0, because the slot stays used, and
       the specification gives no outcome for a user algorithm without a last
       flag. An engine that runs on past entry 31 keeps making progress, so
       the watchdog never ends the pass and REPAIR SOFT never completes.
     - Ambiguity, or a hang
     - REPAIR SOFT re-tests no stale slot. A memory whose only settings are
       stale slots takes part in the shift without a re-test and counts as
       not run.
     - ``make test-top_retest_ucode_unterminated`` (the case above, which
       completes with memory 15 not run and no re-test job), ``make
       test-sched`` (``ucode_lost``, a stale slot whose code has no last flag
       beside March C, and a stale slot beside one taken after the write)
   * - RS-17
     - Memory 15 with the cell at 0x050 stuck at 0 in bit 5 and the cell at
       0x0A0 stuck at 1 in bit 2. With up(w1), up(r1) in entries 0 and 1 and
       its key and signature written, RUN ``0x1E00043C00000026`` fails on the
       first cell. ``UCODE[0]`` = 0x00002 and ``UCODE[1]`` = 0x20000 load
       up(w0), up(r0), its key and signature are written, and the same RUN
       fails on the second cell and sets the flag again with the same
       setting. RUN ``0x1E00043C00000024`` then fails on the second cell
       only. The specification covers the setting only if the microcode was
       not written since "the failing job", and does not say whether that is
       the job that set the flag or the last one that failed. With the last
       one the flag clears, ANALYZE reports repairable, REPAIR SOFT repairs the
       second cell, its re-test with up(w0), up(r0) passes, and the memory is
       called repaired with the first cell still stuck.
     - Ambiguity, and a wrong verdict under one reading
     - The mark of a microcode write follows the job that set the flag. A
       later failing signature job that finds the flag set replaces the
       setting and keeps the mark, so only a passing signature job clears the
       flag.
     - ``make test-top_sig_ucode_second_fail``, ``make test-sched``
       (``sig_code``)
   * - RS-18
     - Large build, memory 37 (no compare data) with a cell that loses a 1
       within 2,000,000 cycles. SIGNATURE writes its expected signature of
       alg 1 with background 0x1 (key ``0xB1A5000000004001`` and the model's
       chunks), and RUN ``0x1A000494007A1200`` fails and sets the flag.
       SIGNATURE then writes its March C signature with every background (key
       ``0xB1A50000000001FF``), and the key-on RUN ``0x100803FC60000000``
       passes on memory 37, because March C has no pause. A passing signature
       job clears the flag whatever its setting, so ANALYZE
       ``0x300003FC00000000`` reports memory 37 clean, and only bits 15:0 of
       ``SIG[37]`` still show the failing setting. After a microcode write
       this is the only way to clear the flag of a setting of alg 3, so a
       weaker user algorithm clears it in the same way.
     - Wrong verdict
     - None in this version, which left this rule as it was. Listed in Known
       issues with RS-6.
     - None
   * - L-1
     - ``por_n`` low alone at a group's collars in mid-job took the collar out
       of test mode. Its later reads were answered clean without touching the
       memory, the engine kept making progress, and the job passed untested.
     - Wrong result
     - The collar sets ``fail`` on an exit answer given outside test mode, and
       the engine ends such a job as aborted.
     - ``make test-review_por_midjob``, ``make test-collar`` (``por_n`` alone
       in test mode on every collar, then the exit)
   * - L-2
     - A save read while the saved word was still inverted moved the save
       address and cleared the dirty flag, so the earlier word stayed inverted
       for good. The engine's word-serial order never sends it.
     - Data corruption
     - The collar refuses such a save read. It keeps the saved word, its
       address and the flag until the restoring write, and marks the answer.
       The collar checker asserts both.
     - ``make test-collar`` and ``make test-collar_large`` (a refused save at
       a new word and at the saved word, then the exit or a restoring write)
   * - L-3
     - A job that was already open within two cycles after ``rst_n`` counted
       its watchdog down from 2^24 - 1 instead of from ``WATCHDOG``, because
       the counter and the registered limit reset to all ones. A collar that
       never answered held its group for about 31 ms.
     - Late fault
     - The counter takes the ``WATCHDOG`` input while ``rst_n`` is low, and the
       limit register follows the input in every cycle.
     - ``make test-safe_group`` (the exact give-up cycle of jobs open in the
       first and second cycle after reset, and after a reset in mid-job)
