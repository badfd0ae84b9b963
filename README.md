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

MEASURED

## Not yet built

NOTBUILT

## Known issues

KNOWN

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
