Signature unit
==============

Every group has one signature unit, ``nmb_misr``. It folds the read answers of
a signature job into the group's signature register, keeps an expected and a
last signature for every memory of the group, and at the end of the job runs
the forced check, compares the signature with the expected one and stores it as
the memory's last signature. The engine and the group safety unit reach it
through ``nmb_sig_if``. The SIGNATURE chunk writes, the microcode writes and
the signature fetches come from the node.

Ports
-----

The node side takes the signals of ``nmb_job_if`` one by one, under their own
names, so you connect each port to the field of ``job`` with the same name
(``.sig_valid(job.sig_valid)``, ``.sig(job.sig)``, ``.ucode_valid(job.ucode_valid)``
and so on). No modport is added.

=============== ======================= ===========================================
Port            Type                    Description
=============== ======================= ===========================================
``clk``         in                      Clock
``rst_n``       in                      Synchronous active-low reset
``ctl``         ``nmb_sig_if.misr``     Job side (``start`` to ``outcome``) and
                                        the compare check (``check_valid``,
                                        ``check_diff``, ``check_mask``)
``sig_valid``   in                      A chunk write is offered, held until taken
``sig``         in ``sig_wr_t``         Memory, chunk index and data
``sig_ready``   out                     The chunk write is taken at this edge
``ucode_valid`` in                      A microcode entry is written in this cycle
``sreq_valid``  in                      A fetch is offered, held until taken
``sreq``        in ``sig_req_t``        Memory and chunk of the last signature
``sreq_ready``  out                     The fetch is taken at this edge
``srsp_valid``  out                     The fetch answer, held until taken
``srsp``        out ``sig_rsp_t``       Valid and matched flags, chunk and data
``srsp_ready``  in                      The answer is taken at this edge
``stop``        in                      The group's stop line
=============== ======================= ===========================================

``sig_ready`` and ``sreq_ready`` are low while ``rst_n`` is low and while
``stop`` is high. ``sig_ready`` depends on ``sig.collar`` in the same cycle.
``sreq_ready`` depends on no field of the request.

Driving a job
-------------

The engine drives a signature job as follows:

- ``start`` is high for one cycle with ``collar`` and ``key``. The register is
  cleared at that edge. The start cycle carries no fold and no finish. A job
  starts only while no other runs (before the first job, in or after the cycle
  of ``done``, after an abort) or in the cycle of an abort.
- ``fold`` is high for one cycle per read answer, with the answer on
  ``answer`` masked to the memory's width, in the order the reads return. A
  fold can come in every cycle from the cycle after ``start``. The engine
  should drive ``fold`` and ``answer`` from flops.
- ``finish`` is high for one cycle, in the cycle of the last fold or in any
  later cycle. A job without reads has a finish and no fold.
- ``abort`` can come in any cycle. It ends the stages of the job without a
  store, and it clears the valid flag of the memory of the last started job,
  also after ``done`` and until the next start. The engine raises it for a
  signature job that is stopped before its result is handed to the link, and
  when the safety unit reports ``check_error``.
- ``done`` is high for one cycle, 3 x ``SIG_CHUNKS`` + 2 cycles after the
  cycle of ``finish`` (8 cycles in the small build, 11 in the large build),
  with the outcome on ``outcome``. The engine waits for it before the job
  result.

The unit gives ``JR_PASS``, ``JR_FAIL`` or ``JR_NO_SIGNATURE`` and never
``JR_CHECK_ERROR``. The safety unit judges the check and reports
``check_error`` to the engine, which gives ``JR_CHECK_ERROR`` and aborts the
unit. The last ``check_valid`` comes 2 x ``SIG_CHUNKS`` + 1 cycles before
``done``, so a registered ``check_error`` normally reaches the engine before
the store ends. An abort after ``done`` still clears the valid flag.

Stages
------

After ``finish`` the unit runs through its stages one chunk per cycle. F is
the cycle of ``finish`` and N is ``SIG_CHUNKS``.

============ ====================== ===============================================
Stage        Cycles                 Work
============ ====================== ===============================================
Fold         after start, up to F   One fold per ``fold`` cycle
Check        F+1 to F+N             Chunk k of the signature against its inverse
                                    into the difference register. The key and
                                    written flags are compared in F+1.
Compare      F+N+1 to F+2N          Chunk k against the expected chunk, read from
                                    the store in the cycle before
Reduce       F+2N+1                 The last difference is reduced. The memory's
                                    valid flag falls at the end of this cycle.
Store        F+2N+2 to F+3N+1       Chunk k written to the memory's last signature.
                                    The valid and matched flags rise at the end of
                                    the last cycle.
Done         F+3N+2                 ``done`` and ``outcome``
============ ====================== ===============================================

``check_valid`` is high in cycles F+2 to F+N+1, with ``check_diff`` equal to
the difference register and ``check_mask`` holding the chunk's bits below
``MISR_W``. The safety unit requires ``check_diff | ~check_mask`` to be all
ones. Each compared chunk is XORed into the difference register and OR-reduced
in the next cycle, and the key compare is registered in F+1, so no cycle
compares a whole signature.

================== =================== ================================
Key and flags      Chunks              Outcome, matched flag
================== =================== ================================
Written and equal  All equal           ``JR_PASS``, matched
Written and equal  One differs         ``JR_FAIL``, not matched
Otherwise          Not looked at       ``JR_NO_SIGNATURE``, not matched
================== =================== ================================

The key is written and equal when the key's written flag and every chunk's
written flag are set and the key equals the job's ``key``.

Store layout
------------

The expected and last signatures of every memory sit in one ``nmb_ram_1r1w``
with rows of ``SIG_CHUNK_W`` (48) bits. Row ``{collar, which, chunk}`` holds
chunk ``chunk`` of the expected signature (``which`` 0) or of the last
signature (``which`` 1). The chunk field has ``$clog2(SIG_CHUNKS)`` bits, so
the large build leaves one row of four unused. Every chunk is written whole, so
no write needs a mask. A last signature is stored with zeros at and above
``MISR_W``.

====== ============== ======= =============================================
Build  Rows           Bits    Body
====== ============== ======= =============================================
Small  32             1,536   Flops
Large  128 (96 used)  6,144   One ``fakeregfile_128x64`` per group
====== ============== ======= =============================================

The keys, the chunk and key written flags and the valid and matched flags of
the last signatures are flops, reset by ``rst_n``. The store itself is not
reset. A reset leaves its words but clears every flag, so nothing of them is
seen again.

The compare reads the read port and the fetch uses it outside the check and
compare stages. The store writes the write port and chunk writes wait while it
does. Each port therefore serves one request per cycle.

Aborts
------

============================ =================================================
Abort in                     Effect
============================ =================================================
Fold, check, compare, reduce The stages end and nothing is stored. The valid
                             flag of the job's memory is cleared.
Store                        The remaining chunks are not written. The valid
                             flag stays low. A row written in the abort cycle
                             itself is never seen.
``done`` cycle or later      The valid flag of the job's memory is cleared.
                             The rows stay as stored.
The cycle of a start         The abort acts on the old job and the start opens
                             the new one.
============================ =================================================

An abort never changes an expected signature, its key or their written flags.

Requests on one store
---------------------

==================================================== ==========================================
Case                                                 Result
==================================================== ==========================================
Chunk write of the job's memory in the check or      Waits (``sig_ready`` low) until the
compare stage                                        compare ends, so the compare sees the
                                                     expected signature whole, before or after
Chunk write of any memory in the store stage         Waits, the store has the write port
Chunk write in any other cycle                       Taken, written at the edge with its flag
Key write in the cycle of a microcode write          The key is kept written
Microcode write                                      Clears the key written flag of every
                                                     memory whose key has alg 3
Chunk index at or above ``SIG_CHUNKS``, not the key  Taken and dropped
Fetch in the check or compare stage                  Waits (``sreq_ready`` low)
Fetch of the job's memory from the first store cycle Answers not valid, data zero
to the last
Fetch of a memory without a valid last signature     Answers not valid, data zero
Fetch of a chunk at or above ``SIG_CHUNKS``          Answers the flags, data zero
Chunk write and fetch in the same cycle              Independent, they touch different rows
``stop``                                             No request is taken, a fetch answer held
                                                     or on its way is dropped
==================================================== ==========================================

A fetch is answered two cycles after it is taken, and the next is taken only
after the answer. The answer takes the valid and matched flags as they are in
the cycle the fetch is taken.

Verification
------------

``make test-misr`` and ``make test-misr_large`` run the unit testbench
(``dv/unit/misr/``) in the simulator and in Verilator, and ``RAM_MACROS=1``
runs it on the macro body. It checks the unit against its own fold and store
model through directed steps (every outcome, every written flag, microcode
writes, an abort in every stage and after ``done``, a stop with an answer held)
and 1,500 random jobs with random chunk writes, fetches, microcode writes,
stops and resets on every port. The bound checker ``nmb_misr_chk`` runs in
every test that contains the unit, and ``make formal-misr`` proves the unit
(see Formal proofs).
