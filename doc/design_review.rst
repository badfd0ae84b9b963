Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who worked concrete cases through it. A second review of the plan
added the cases R2-1 to R2-6, and a review of the change that registers the
scheduler's stop inputs and adds the link protocol fault added R3-1 to R3-4.
The cases from L-1 on were found later, during unit testing. Each row gives
the failing case, its severity, the fix and the test or run that covers it.
Every fix is part of the specification. Every ``test-`` target named here
runs in ``make test`` and ``make formal`` runs in CI, while ``make model``
runs outside it.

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
       each other in the log's first stage, giving two entries of count 1.
     - Wrong result
     - The first stage also compares with the keys in stages two and three,
       and a match is a hit with the map and count forwarded.
     - ``make test-diag`` (stuck bit at address 0 and at the last address
       under March C and under up(r0,r0)), ``make test-group``,
       ``make test-top_faults``, ``make test-bira`` and ``make
       test-bira_large`` (one new address in consecutive cycles counted once)
   * - DR-2
     - Redundancy analysis counted fails on lines it had just allocated, so a
       stuck I/O turned into must-repair rows and an unrepairable verdict.
     - Wrong result
     - Fail words are masked by lines allocated in the job, the row test counts
       distinct uncovered columns, and the CAM holds 2 x rows left x columns
       left points.
     - ``make test-bira`` and ``make test-bira_large`` (stuck I/O alone, with
       three later cells, with a column already loaded), ``make
       test-bira_target`` (5,000 random maps against an exhaustive search),
       ``make test-review_analysis``, ``make test-top_repair_rows_cols``
       (stuck I/O in every row plus one cell, small build), ``make
       test-top_fuse_retire`` (stuck I/O in every row, large build)
   * - DR-3
     - A window judged a collar idle from a registered view, so a functional
       request raised a cycle later met the save read.
     - Data corruption or hang
     - The collar grants or refuses test mode through an enter handshake.
     - ``make test-collar`` (functional requests in every cycle around entry
       and exit, refusal), ``make test-review_group`` (enter scenario),
       ``make test-top_refusal`` (functional requests around every enter
       handshake of a RUN),
       ``make test-top_infield_edges`` (a functional request on each edge
       from 10 before to 4 after an in-field window's start and from 4 before
       to 1 after its end, a memory held busy refused while the round robin
       moves on), ``make formal`` (collar ownership: the port owned by one
       side, ``func_busy`` raised only after a cycle without a request)
   * - DR-4
     - ABORT while a command's acknowledgement was on the ring made the next
       RUN reuse a sequence number, so the group dropped it as a duplicate.
     - Hang
     - A stop resets sequence numbers and retry state at both ends, and
       duplicates are detected on epoch and sequence together.
     - ``make model``, ``make test-link_dr4``, ``make test-top_abort``,
       ``make test-top_abort_dispatch``
   * - DR-5
     - Two aborts within one ring lap returned a one-bit epoch to its old
       value, so an old command frame was accepted.
     - Data corruption
     - After a stop the centre sends that group nothing for one ring round
       trip, and stops within it merge.
     - ``make model``, ``make test-link_dr5``, ``make test-top_abort_dispatch``
   * - DR-6
     - A burned spare found defective later could not be retired.
     - Wrong result
     - Fuse records that retire a spare, and loads that never enable it.
     - ``make test-top_fuse_retire`` (large build)
   * - DR-7
     - A segment cut off during FUSE PROGRAM made every later load fail.
     - Wrong result
     - Header first, commit mark last, uncommitted segments skipped.
     - ``make test-top_fuse_cut`` (verify failure and ABORT in mid-program,
       FUSE LOAD, FUSE PROGRAM again), ``make test-top_safety_fuse_engine``
       and ``make test-top_safety_fuse_sched`` (lockstep fault in the header,
       the records, the CRC and the read-back before the commit mark)
   * - DR-8
     - A group marked unreachable kept testing while its weight was released.
     - Budget exceeded
     - Stop line per group, weight held until the idle line or the bound.
     - ``make test-sched`` (weight held until idle or the bound),
       ``make test-link_unreachable``, ``make test-top_link_errors`` (every
       acknowledgement to one group dropped in mid-RUN under budget 3, the
       drawn-power monitor on)
   * - DR-9
     - A reset of ``clk`` between the inverting and the restoring write of a
       transparent word left it inverted.
     - Data corruption
     - The collar writes the saved word back during reset while its dirty flag
       is set.
     - ``make test-collar`` (``rst_n`` at each cycle offset of a transparent
       word) and ``make test-top_infield`` (``rst_n`` at 24 points of a
       transparent word of RUN alg=2), ``make test-top_infield_reset``
       (``rst_n`` at each cycle of an in-field window and at random points of
       a window with read latency 3, then every word and every functional
       read checked), ``make formal`` (collar ownership: the saved word written
       back while ``rst_n`` is low and at exit before ``func_busy`` falls)
   * - DR-10
     - The INFIELD acceptance check compared operations with cycles, and a
       window shorter than one word never advanced.
     - Wrong result
     - A bound in cycles, and a window shorter than one word is refused.
     - ``make test-top_infield_bound`` (the period one below the bound, 512
       with window 64 and windows shorter than one word refused, the period
       at the bound accepted, and a period one group share above it running
       80 periods with traffic and no overlap)
   * - DR-11
     - The fault campaign and the large-build schedule needed far more
       simulated cycles than CI allows.
     - Missed CI time
     - One fault per memory per RUN on small geometries in parallel processes,
       and the schedule as its own process.
     - ``make test-top_campaign_0`` and its three siblings, ``make
       test-top_keyon`` (in the simulator, its own process). The CI log
       prints the wall and CPU time of each run
   * - R2-1
     - A functional reset dropped soft repairs that were not yet burned, and a
       reload from the fuses returned the row to its faulty cells.
     - Data corruption
     - The repair update registers are reset only by ``por_n``. After
       ``rst_n`` alone the image is rebuilt from the chain without FUSE LOAD.
     - ``make test-collar`` (``por_n`` behaviour of the repair register),
       ``make test-top_repair_reset`` (``rst_n`` alone in mid-traffic on a
       soft-repaired row), ``make test-top_fuse_reset`` (the same on a row
       repaired from the fuses), ``make test-top_infield_repair_reset``
       (``rst_n`` at 16 points of an in-field word on a soft-repaired row,
       then the repair port, every word and every functional read checked)
   * - R2-2
     - A later RUN without the failing test's settings replaced an earlier
       failing verdict, so a found fault was never repaired.
     - Wrong result
     - Analysis state and failing settings are kept until the memory is
       repaired, and REPAIR SOFT repeats every failing setting.
     - ``make test-top_repair_retention``, ``make test-bira`` and ``make
       test-bira_large`` (fails only on kept lines give repairable)
   * - R2-3
     - A new wordline fault crossing a column replaced by a loaded spare
       condemned that good spare.
     - Wrong result
     - A fail on a replaced line is an ordinary point, and the spare is marked
       defective only if the solution must replace the line again.
     - ``make test-top_repair_wordline``, ``make test-bira`` and ``make
       test-bira_large`` (row 7 failing in every bit across a loaded column)
   * - R2-4
     - With ``tck`` stopped, the TAP kept random power-up state, and a request
       flop at 1 pushed a random command after ``rst_n``.
     - Data corruption
     - Level request with a four-phase handshake, and the ``clk`` side ignores
       the request after reset until it has seen it low.
     - ``make test-host`` (``tck`` stopped in each TAP state with random
       flops), ``make test-top_tck_stopped``
   * - R2-5
     - One misread commit bit made a committed segment look uncommitted, so it
       was skipped without a CRC check.
     - Wrong result
     - A commit mark of three bits, any value but all clear is checked.
     - ``make test-top_fuse_commit_weak``
   * - R2-6
     - In-field fail events had no flow control, so a full result FIFO made a
       healthy group unreachable.
     - Loss of test
     - Event frames are always acknowledged, with one pending event per
       memory at the centre.
     - ``make test-top_infield_events`` (a stuck bit under INFIELD with the
       result FIFO full for 140 periods: every memory keeps its windows, no
       group becomes unreachable, the fault is MEMORY, nothing is aborted,
       and EVENT records report every fail once the FIFO is read)
   * - R3-1
     - ABORT pushed in the cycle before a job hand-over: the scheduler sees
       ABORT one cycle later through its border register, so the link takes
       the job in the abort cycle while the open jobs are swept. The job was
       left open, and the next RUN waited for its group for good, or it was
       missed by the aborted count.
     - Hang or wrong result
     - Every job that the link takes up to and including the abort cycle is
       stopped on the ring and counts in no field, and the sweep runs after
       every such hand-over. A fault acts in the cycle after ``fault`` rises,
       with the same rules.
     - ``make test-top_abort_border`` (ABORT pushed in each cycle from 3
       before to 3 after the hand-over, with the link ready and with the
       link quiet after an earlier ABORT, each followed by a RUN),
       ``make test-top_fault_border`` (the same with a lockstep fault),
       ``make test-top_unreachable_dispatch`` (an ``unreachable`` flag rising
       next to a hand-over to the other group),
       ``make test-sched`` (``abort_dispatch``: the abort cycle from three
       before to three after a dispatch, link ready and not ready)
   * - R3-2
     - A job waiting at the link through a stop, or handed over in the quiet
       interval of an earlier stop with a second stop merged into it, was
       sent in the new epoch and ran after ABORT or under a latched fault,
       drawing power that nothing reserved.
     - Budget exceeded, wrong result
     - Every stop, merged or not, drops what the centre holds unsent for the
       group. Only the epoch toggle and the quiet interval merge.
     - ``make test-top_stop_quiet`` (a fault, and separately a second ABORT,
       at seven points of the quiet interval of an ABORT while a new RUN's job
       waits for the link: no memory enters test mode for 2,300 cycles, the
       RUN completes as ABORTED, and the drawn-power monitor is on),
       ``make test-sched`` (``abort_dispatch`` and ``ucode_stop``: a microcode
       copy that a stop drops is sent again), and the link checker's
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
       (forged frames: stray acknowledgements and unexpected frames of the
       current epoch are reported, the same frames of the old epoch, during a
       stop, with broken check beats or as repeats are not),
       ``make test-top_abort_results`` (ABORT at six delays after a failing
       job's result leaves each group, and at four delays after a DIAG
       fragment: no fault, exact payloads, then a RUN and a DIAG),
       ``make test-top_protocol_error`` (a stray acknowledgement, a DIAG
       fragment with no DIAG running and a command out of sequence at the
       start of an epoch, each written onto the ring with good check beats,
       must raise LINK_PROTOCOL and abort the RUN, a later lockstep fault
       keeps the code, and a RUN after the clear passes). Every other link
       test fails on any protocol error, and every top-level test on a fault
       that it does not expect.
   * - R3-4
     - A RUN pushed in the cycle after an ABORT met the registered queue
       clear and vanished without a record, or a command popped in the ABORT
       cycle escaped the clear.
     - Wrong result
     - Host and scheduler act on one registered abort. It drops only the
       commands queued at the start of its cycle, and the sweep covers a
       command popped in the ABORT cycle.
     - ``make test-top_abort_push`` (a RUN pushed by JTAG around an APB ABORT
       and by APB around a JTAG ABORT, in each cycle from 2 before to 3 after
       it, while another RUN runs),
       ``make test-sched`` (``abort_queue``: words popped, queued and pushed
       around ABORT and a safety fault, and a fault in a word's decode cycle)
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
