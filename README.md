# Grommet-RSW

Grommet-RSW is a ten-port, non-blocking wormhole routing switch for a
SpaceFibre-class payload network, written in SystemVerilog for IHP SG13G2 at
96 MHz. Ports 1 to 8 meet SpaceFibre port codecs, port 9 is an internal stream
port and port 0 is the configuration port. Every port has eight virtual
channels, and each <port,VC> belongs to one of 64 virtual networks. The
interface specification is `doc/interface.rst`.

## Block diagram

```
            +-------+   +---------+                        +-------+
 codec ---->| rxp p |-->| ibuf p  |--+   +----------+   +-->| txp q |----> codec
 credits <--|       |   | 2 banks |  |   |   xbar   |   |   |       |<---- credits
            +-------+   +---------+  +-->| 10 x 10  |---+   +-------+
                            |   ^         +----------+
                            v   |              ^
            +-------+   +---------+       +----------+
            |  hdr  |-->|  conn   |------>|   xsch   |
            | 2/cyc |   | owners  |       | 2 iter.  |
            +-------+   +---------+       +----------+
                ^
            +-------+                     +--------+
 APB4 ----->|  cfg  |-------------------->|  stat  |----> irq
            |tables |                     |counters|
            +-------+                     +--------+
```

## Features

The table lists what the RTL does today. Features of the specification that
are not built yet are listed in `doc/known_issues.rst`.

| Feature | State |
|---|---|
| Path addressing (1 to 9) and logical addressing (32 to 255) with per-output header deletion | built, top-level tests |
| Per-VC credit flow control with `link_up` and `port_ready` | built, top-level tests |
| Framing and credit error handling at ingress | built, unit test |
| 512-word shared input buffer per port, per-VC lists, quota, pool and share limit | built, unit test |
| SECDED on buffered words | built, unit test |
| Two header lookups per cycle, table parity | built, unit test |
| Output-VC ownership and pipelined two-iteration request, grant and accept matcher | built, unit and top-level tests |
| Multicast all-or-none and group adaptive routing | built, top-level test |
| APB4 slave, shadow and live tables, commit of written entries | built, unit and top-level tests |
| Statistics counters and interrupt registers | built, unit test |
| Timer run conditions, sink closes and source aborts in the matcher | built, not yet driven by a timer |
| Timeouts, spilling, broadcast, time, in-band configuration, scrubbing | not built |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, unicast without deletion | within 10 cycles | 8 cycles | `make latency` |
| Latency, unicast with deletion | within 10 cycles | 9 cycles | `make latency` |
| Sustained rate, one VC of one-word packets | line rate (0.814 words per cycle) | 0.335 words per cycle, missed | `make test` (`rate_one_vc`) |
| Sustained rate, one VC of 16 and 24-byte packets | line rate (0.977 and 0.930 words per cycle) | 1.000 words per cycle, whole and deleted | `make test` (`rate_one_vc`) |
| Sustained rate, one VC of deleted 23 and 31-byte packets | line rate (0.814 words per cycle) | 0.751 and 0.801 words per cycle, missed | `make test` (`rate_one_vc`) |

Throughput, isolation and release are not measured yet. The known-issues list
gives every failing test and missed target.

## Use

The test command is `make lint test elab mutants`, which CI runs through `.ci/run`.

| Target | Function |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, with and without the bound checkers |
| `make test` | unit testbenches and top-level tests on fixed seeds, with assertions on |
| `make elab` | Yosys elaboration: no latch or combinational loop (undriven and multiply driven nets are caught by the lint) |
| `make latency` | measures the unloaded latency |
| `make mutants` | applies the deliberate test faults of `dv/mutants/mutants.tsv` |
| `make synth` | synthesis with the OpenROAD flow and corner timing (outside CI) |

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, and for
synthesis OpenROAD-flow-scripts with the IHP SG13G2 kit (`FLOW_HOME`,
`PDK_ROOT`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `grm.f` file list, `chk/` bound checker modules and `grm_chk.f` |
| `dv/` | unit testbenches, top-level testbench, C reference model, mutant table |
| `doc/` | interface specification, design review, known issues |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header |
| `scripts/` | test runner, mutant and synthesis helpers |
