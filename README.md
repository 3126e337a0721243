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
            +-------+   +---------+       +----------+     +-------+
            |  hdr  |-->|  conn   |------>|   xsch   |<--->|  tmo  |
            | 2/cyc |   | 2 stage |       | 2 iter.  |     |timers |
            +-------+   +---------+       +----------+     +-------+
                ^
            +-------+                     +--------+       +-------+
 APB4 ----->|  cfg  |-------------------->|  stat  |-> irq | bcst  |<--> bc
 port 0 <-->|tables |                     |counters|       | time  |---> time
            +-------+                     +--------+       +-------+
```

## Features

The table lists what the RTL does today and where it is tested. Open gaps,
failing tests and missed targets are listed in `doc/known_issues.rst`.

| Feature | State |
|---|---|
| Path addressing (1 to 9) and logical addressing (32 to 255) with per-output header deletion | built, top-level tests |
| Per-VC credit flow control with `link_up` and `port_ready` | built, top-level tests |
| Framing and credit error handling at ingress | built, unit and top-level tests |
| 512-word shared input buffer per port, per-VC lists, quota, pool and share limit | built, unit test |
| SECDED on buffered words | built, unit test |
| Two header lookups per cycle, table parity | built, unit test |
| Output-VC ownership in a two-stage allocator, per-VN round robin | built, unit and top-level tests |
| Request, grant and accept matcher with two iterations and fan-out splitting | built, top-level tests on three seeds, its unit test fails |
| Multicast all-or-none, one reservation per VN, group adaptive routing | built, unit and top-level tests |
| Source-stall and sink-stall timeouts, owed EEPs, spilling | built, unit and top-level tests, three stall tests fail |
| Port down, disable and integrity flush | built, top-level tests, the flush test fails |
| APB4 slave, shadow and live tables, commit of written entries | built, unit and top-level tests |
| In-band configuration on port 0 | built, unit and top-level tests |
| Table scrubbing with repair from the shadow tables | built, unit and top-level tests |
| Statistics counters and interrupts | built, unit and top-level tests |
| Broadcast with repeat suppression and babbling protection, time distribution | built, unit and top-level tests |

## Measured results

The figures below were measured on the RTL of this release by the make
target named, on seed 1.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, unicast without deletion | within 10 cycles | 9 cycles | `make latency` |
| Latency, unicast with deletion | within 10 cycles | 10 cycles | `make latency` |
| Release of a source stall, unicast and multicast | within the timeout plus 16 cycles | 3 cycles past the timeout | `make release` |
| Release of a sink stall, unicast and multicast | within the timeout plus 16 cycles | 6 cycles past the timeout | `make release` |
| Throughput, eight link ports at line rate, uniform traffic | 99 % of offered load on every output | 95.35 % on the worst output, missed | `make throughput` |
| Isolation, one VN stalled at one sink | every other VN changes by less than 1 % | 1.51 %, missed | `make isolation` |
| Sustained rate, one VC, back-to-back 16-byte packets | line rate (0.977 words per cycle) | 0.751, missed | `make rate` |
| Sustained rate, one VC, back-to-back 24-byte packets | line rate (0.930 words per cycle) | 0.668, missed | `make rate` |
| Sustained rate, one VC, back-to-back one-word packets | line rate (0.814 words per cycle) | 0.251, missed | `make rate` |
| Smallest packet at line rate on all eight link ports | 24 bytes | none from 16 to 64 bytes, missed | `make min_packet` |

`make release` fails on a multicast source stall that cuts one branch where
two are expected, after printing the figures. The full block has not been
through synthesis: `make synth` did not finish (see the known-issues list).

## Use

The test command is `make -j4 lint test elab mutants`, which CI runs through
`.ci/run`. A run in a clean clone with an empty HOME took 16 min 54 s on eight
cores, past the aim of ten minutes.

| Target | Function |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, slang also with the bound checkers |
| `make test` | unit testbenches and top-level tests on fixed seeds, random tests on three seeds, with assertions on |
| `make elab` | Yosys elaboration: undriven and multiply driven nets module by module, no latch, no combinational loop in the flattened design |
| `make mutants` | applies the deliberate test faults of `dv/mutants/mutants.tsv` to copies of the source |
| `make latency`, `make release` | measure the unloaded latency and the release of stalled wormholes |
| `make rate`, `make throughput`, `make isolation`, `make min_packet` | measure the performance figures (outside CI, each fails when its target is missed) |
| `make formal` | SymbiYosys proofs at three ports and two VCs, one task at a time, each with its result and depth (outside CI) |
| `make synth` | synthesis with the OpenROAD flow and corner timing (outside CI) |

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, ccache where
present, and for synthesis OpenROAD-flow-scripts with the IHP SG13G2 kit
(`FLOW_HOME`, `PDK_ROOT`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `grm.f` file list, `chk/` bound checker modules and `grm_chk.f` |
| `dv/` | unit testbenches, top-level testbench, C reference model, mutant table |
| `doc/` | interface specification, design review, known issues |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header |
| `scripts/` | test runner, mutant and synthesis helpers |
