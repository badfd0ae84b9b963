# Neapolis-MBIST

Neapolis-MBIST is a memory built-in self-test, diagnosis and repair subsystem
in SystemVerilog for up to 128 embedded SRAMs of up to 16K words by 144 bits,
at 533 MHz on ASAP7. A central unit takes 64-bit command words from APB or
JTAG, schedules the tests under a power budget and sends them over a serial
ring to group controllers. Each group controller runs March microcode on one
memory at a time, through a collar that sits at every memory, and logs every
fail with its exact fail map.

```
            APB   JTAG
             |     |
        +----+-----+-----+      +-----------------+
        |    nmb_host    |      |                 |
        | queue, FIFO,   |<---->|   nmb_sched     |
        | TAP, registers |      | dispatch, power |
        +----------------+      | budget, records |
                                +--------+--------+
                                         |
                                 nmb_link_central
                                         |
              +-----------serial ring----+-------------+
              |                          |             |
      +-------+--------+        +--------+-------+
      | nmb_link_node  |        | nmb_link_node  |    ...
      | nmb_group      |        | nmb_group      |
      |  nmb_march     |        |                |
      |  nmb_agen      |        |                |
      |  nmb_diag      |        |                |
      +--+----+----+---+        +----------------+
         |    |    |  forward bus / return bus
    nmb_collar x 8 or 16 (one per memory, nmb_dgen inside)
         |    |    |
       SRAM SRAM SRAM   (functional port, memory port, repair port)
```

## Features

- Two builds from one source: large (8 groups of 16 memories, up to
  16K x 144, 2 spare rows and 2 spare columns, 9 backgrounds) and small
  (2 groups of 8, up to 4K x 72, 1 and 1, 8 backgrounds), chosen by
  `rtl/large.f` or `rtl/small.f`.
- Command words through APB (two writes) or the JTAG command register, an
  8-word command queue, a 32-record result FIFO, ABORT and STATUS bypassing
  the queue, interrupts.
- March engine with one operation per cycle: March C, the 9N March with
  retention pauses and transparent March C in ROM, 32 user microcode entries,
  up and down, row-fast and column-fast, address complement, four data
  patterns, every word background of the build with its inverse.
- Collar at every memory: functional/test multiplexer with no register in the
  functional path, enter handshake, read latency 1 to 3, comparator and fail
  map, forced-mismatch check, save register with write-back, repair register
  segment.
- 64-entry fail log per group that merges repeat fails at one address, with
  counts, first element and background, and a per-memory overflow flag.
- Scheduling under a power budget with per-memory weights, and a serial ring
  with parity, sequence numbers, retry and per-group stop lines.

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
| Key-on schedule, large build, budget 24 | at least 85% of the budget in use, never exceeded | not measured in this version | `make test-top_keyon` (outside `make test`) |
| BIRA verdicts against exhaustive search | at least 98% of 5,000 fail maps | not measured, analysis not built | |

Mutants (`make mutants`, the 30 rows of `dv/mutants/table.tsv`): in one run of
this version, 18 of the first 25 rows finished were killed by their unit's own
test, and 7 survived: rows 7 and 8 (return-bus merge elaboration bounds), 13,
14 and 15 (link centre output load, node slot ownership, node command buffer
flag), and 21 and 25 (scheduler dispatch search). The other five rows had not
finished in that run.

Synthesis of both builds and of every unit at the slow corner is described in
[syn/README.rst](syn/README.rst), with its caveat on the memory limit.

## Not yet built

- Redundancy analysis (`nmb_bira`): ANALYZE completes with NOT_AVAILABLE.
- Repair unit and eFuse controller (`nmb_repair`): REPAIR SOFT, FUSE PROGRAM
  and FUSE LOAD complete with NOT_AVAILABLE. The repair chain through the
  collars is built and held idle, the fuse outputs are held low, and
  `repair_ready` rises in the first cycle after reset.
- In-field test: INFIELD completes with NOT_AVAILABLE, and its window and
  period are not yet checked against the window bound. RUN with algorithm 2
  runs the transparent pass, and the collar's save register, dirty flag and
  write-back are built, but there are no in-field windows or events.
- Safety unit (`nmb_safe`): no lockstep engine or scheduler copies, no
  watchdog, `fault` and `fault_code` are held low. The engine already checks
  the collar's comparator with a forced mismatch at every job start.
- RAM wrapper bodies that map arrays over 4,096 bits to the PDK's register
  files, so `make synth` stops at the memory limit on the fail log's array.
- The coverage, formal and pnr targets.

## Known issues

- `top_reset_clk` (seed 1): after `rst_n` in mid-traffic the host's bound
  checker fires `a_release_after_request` (clk side releases an answer while
  the request is still high).
- `top_link_errors`: the test cannot inject ring errors yet, so it fails by
  design until it forces the ring hop signals `ring_hop[g]` of `nmb_top`.
- `top_keyon` is not run by `make test` because it takes over 20 minutes in
  the simulator, so the key-on schedule target is not measured.
- `review_por_startup` and `review_por_midjob`: with `por_n` low alone at the
  group's own ports, a job waits forever for the enter answer, or passes
  untested because a collar outside test mode answers reads clean. `nmb_top`
  resets the whole clk domain on `por_n`, so the top never drives this case,
  but the engine has no bound on its answer waits.
- An unreachable group stays stopped until the next ABORT, instead of being
  tried again at the next command.
- The link's slot parity misses an even number of wrong bits in one bit
  position. The in-field event store (one pending event per memory, always
  acknowledged) is not built. The Murphi model leaves out slot timing and
  fairness, and checks sequence-number wrap only with one group.
- JTAG: a RESULT capture up to three TCK cycles after `rst_n` falls can return
  the record held before it. A push within about eight TCK cycles of the
  previous one is dropped and reads as not accepted. The crossing needs `clk`
  at least eight times faster than `tck`. A TAP that powers up in Update-DR
  with CMD selected pushes its random register at the first `tck` edge, so
  `trst_n` must reset the TAP first. APB sees no results while RESULT is
  selected in the TAP.
- A trailing pause of 0 or 1 cycles lasts one cycle. The microcode entries are
  cleared by `rst_n`. The engine's 2-bit epoch relies on the collars' bounded
  latency.
- A collar discards an operation sent while its enter answer is still
  undecided (a protocol violation that its checker flags), and a save read
  clears the dirty flag even if another word is still inverted.
- A log read-out has no bound on its wait under a read-heavy algorithm that
  fails in every cycle. The log's per-memory fail counters have no reader yet.
- Timing paths with little margin in the ideal-clock estimate of the large
  build: the scheduler's dropped-memory count and result-group update, the
  log's read-out search, the group's result valid into the link node, the
  host's `prdata` and the link centre's round robin. Synthesis timed no hold
  and no fast corner, and no layout was run. Five array reads can pass the
  end of their array (scheduler `map_chunks` and `weight`, link `request` and
  `up_msg`), which simulation shows as X.
- The reference model does not predict aborts, refusals, unreachable groups
  or the order of STATUS records. In Verilator, read data outside its cycle is
  random rather than X.
- The campaign and key-on runs use the simulator alone, not Verilator.
- Seven mutants survive their unit's own test (rows 7, 8, 13, 14, 15, 21 and
  25 of `dv/mutants/table.tsv`). Each needs a new test or a proof that it is
  equivalent.

## Testing

The checks that CI runs on every change:

    make -k -j$(nproc) lint test elab mutants

`make lint` runs Verilator `-Wall` and slang on both builds, with the waivers
in `lint/waivers.vlt`. `make test` runs every unit and top-level test in the
simulator and in Verilator. `make elab` elaborates both builds in synthesis
and refuses latches, combinational loops and undriven or multiply driven nets.
`make mutants` runs the mutants of `dv/mutants/table.tsv` for every unit whose
own tests passed. `make model` runs the Murphi model of the link protocol and
is not part of CI. The tools behind each step are listed in
[tools/README.rst](tools/README.rst).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists of both builds |
| `dv/` | Models, unit testbenches, the top-level testbench, bound checkers, mutant table |
| `doc/` | Interface specification, design notes, design review, verification |
| `model/` | Murphi model of the link protocol |
| `syn/` | Timing constraints and synthesis notes |
| `sw/` | C register header |
| `tools/` | Commands of the team's own tools |
