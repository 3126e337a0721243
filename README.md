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
| 512-word shared input buffer per port, per-VC lists, four-descriptor window per VC, 16-word quota per VC, pool credits only to a VC whose packet holds its connection, share limit | built, unit and top-level tests |
| SECDED on buffered words | built, unit test |
| Two header lookups per cycle, table parity | built, unit test |
| Output-VC ownership in a two-stage allocator, per-VN round robin | built, unit and top-level tests |
| Pipelined request, grant and accept matcher: requests and iteration 1, iteration 2 with the read launch, then the commit, with fan-out splitting | built, unit test against its own model (seed 1 in `make test`, seeds 1 to 5 run for this release), top-level tests, random and stress tests on three seeds |
| Multicast all-or-none, one reservation per VN, group adaptive routing | built, unit and top-level tests |
| Source-stall and sink-stall timeouts, owed EEPs, spilling, each spilled packet counted once (second words lost at an output or with its port included) | built, unit and top-level tests |
| Port down, disable and integrity flush | built, unit and top-level tests, random fault tests on three seeds |
| APB4 slave, shadow and live tables, commit of written entries | built, unit and top-level tests |
| In-band configuration on port 0 | built, unit and top-level tests |
| Table scrubbing with repair from the shadow tables | built, unit and top-level tests |
| Statistics counters and interrupts | built, unit and top-level tests |
| Broadcast with repeat suppression and babbling protection, time distribution | built, unit and top-level tests |

## Measured results

The figures below were measured by the make target named, on seed 1. The
latency and release figures were taken on the RTL of this release. The
throughput, isolation and smallest-packet figures were taken on the RTL at
commit ed4318e, with the closed-loop sources of the codec model, and the
one-VC rates again at commit e5f4a9d. This release changes the credit rule
of the input buffer (pool credits only to connected VCs), and none of the
performance targets has been measured on it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, unicast without deletion | within 10 cycles | 9 cycles | `make latency` |
| Latency, unicast with deletion | within 10 cycles | 10 cycles | `make latency` |
| Release of a source stall, unicast and multicast | within the timeout plus 16 cycles | 5 cycles past the timeout | `make release` |
| Release of a sink stall, unicast and multicast | within the timeout plus 16 cycles | 9 cycles past the timeout | `make release` |
| Throughput, eight link ports at line rate, uniform traffic | 99 % of offered load on every output | 89.31 % on the worst output, missed | `make throughput` |
| Isolation, one VN stalled at one sink | every other VN changes by less than 1 % | 6.12 %, missed | `make isolation` |
| Sustained rate, one VC, back-to-back 16-byte packets | line rate (0.977 words per cycle) | 0.668, missed | `make rate` |
| Sustained rate, one VC, back-to-back 24-byte packets | line rate (0.930 words per cycle) | 1.000, met | `make rate` |
| Sustained rate, one VC, back-to-back one-word packets | line rate (0.814 words per cycle) | 0.335, missed | `make rate` |
| Smallest packet at line rate on all eight link ports | 24 bytes | none from 16 to 64 bytes, missed | `make min_packet` |

The synthesis and timing figures are given in the next section.

## Synthesis and timing

`make synth` maps the block onto the SG13G2 standard cells and SRAM macros
with the synthesis step of OpenROAD-flow-scripts (Yosys with the slang front
end) and times it with OpenROAD at two corners. The eight largest units are
synthesized in flow runs of their own, two at a time, and stand as black
boxes in the top-level run, which keeps every port unit as a module of its
own so that ABC maps one unit at a time. OpenROAD links the nine netlists,
so the paths between units are timed. `make synth SYN_TOP=grm_conn` maps and
times one unit with the same constraints, and `make synth_timing` times the
netlists already under `SYN_WORK` (`$TMPDIR/grm_syn` by default) without
synthesizing them again.

The netlist is timed twice by `scripts/sta.tcl`. The first figure is taken
on the netlist as synthesized. For the second, the buffers inserted by ABC
are removed and `repair_design -pre_placement` buffers the netlist against
the slew, capacitance and fanout limits of the library, with no placement.
Both use the default wire-load model of the standard-cell library (1k) on
every net. The second figure is the one a path is judged by, because
synthesis leaves nets of thousands of loads unbuffered and the flow removes
ABC's buffers at floorplan.

`scripts/synth_report.sh` prints both figures side by side and fails in the
cases listed in the following table.

| Check | Fails when |
|---|---|
| Reports | a statistics report or a section of the timing summary is missing |
| Parsing | a line of either report has an unknown form |
| Slack after buffering | any corner, unit or path figure is negative |
| Limits after buffering | a pin is left over a slew, capacitance or fanout limit |
| Reset sources | a reset comes from anything but `rst_n` or its synchronizer |

The corners are listed in the following table. Both are checked for setup
and hold.

| Corner | Standard cells | SRAM macros |
|---|---|---|
| slow | 1.08 V, 125 °C | 1.08 V, 125 °C |
| fast | 1.32 V, -40 °C | 1.32 V, -55 °C |

The constraints of `syn/constraint.sdc` are listed in the following table.

| Constraint | Value |
|---|---|
| Clock `clk` | 10.417 ns (96 MHz) |
| Clock uncertainty | 0.25 ns for setup, 0.10 ns for hold |
| Input delay, every input but `clk` | 3.125 ns maximum, 0.521 ns minimum |
| Output delay, every output | 3.125 ns maximum, 0 ns minimum |
| Input drive | `sg13g2_buf_4` |
| Output load | 20 fF |
| Wire load | `1k` model of the standard-cell library |
| `rst_n` of `grm_top` | false path, because it reaches only the reset synchronizer |

The reset nets are only buffered for real after placement, so
`scripts/sta.tcl` also leaves out the paths from the reset sources (`rst_n`
and the last flop of the synchronizer) and the paths into asynchronous reset
pins. These are to be timed on the placed design.

The units below were synthesized and timed alone with
`make synth SYN_TOP=unit` on main at commit eb9ae82, so every port carries
the input and output delays above. Every figure is in ns, and the worst
setup and hold slacks are given before (synth) and after (buffered) the
buffering.

| Unit | Cells, synth / buffered | Buffers, synth / buffered | Setup slow, synth / buffered | Setup fast, synth / buffered | Hold fast, synth / buffered | Buffering run time |
|---|---|---|---|---|---|---|
| `grm_xbar` | 14,295 / 14,563 | 2,020 / 2,288 | 2.706 / 2.845 | 3.441 / 3.493 | 0.035 / 0.027 | 28 s |
| `grm_rxp` | 2,559 / 2,641 | 205 / 287 | 1.615 / 1.390 | 4.891 / 4.816 | 0.030 / 0.025 | 7 s |
| `grm_txp` | 4,073 / 4,247 | 344 / 518 | 3.491 / 3.623 | 3.746 / 3.817 | 0.030 / 0.025 | 10 s |
| `grm_tmo` | 47,791 / 42,305 | 9,268 / 3,782 | 2.308 / 2.458 | 5.125 / 5.262 | 0.034 / 0.043 | 638 s |
| `grm_bcst` | 18,450 / 19,198 | 1,779 / 2,529 | 2.202 / 2.936 | 3.238 / 3.520 | 0.030 / 0.025 | 198 s |
| `grm_stat` | 48,355 / 42,242 | 10,213 / 4,100 | 2.983 / 2.345 | 5.408 / 5.202 | -0.320 / -0.342 | 1,285 s |

The worst setup paths after buffering, at the slow corner, are given in the
following table.

| Unit | Start point | End point | Logic levels and buffers |
|---|---|---|---|
| `grm_xbar` | `ibuf_xbar_rd_s7[150]` | `xbar_txp_slot_s8[180]` | 6 and 1 |
| `grm_rxp` | `in_word_q[10]` | `rxp_ibuf_write[90]` | 28 and 4 |
| `grm_txp` | `xbar_txp_slot_s8[77]` | `events_q[11]` | 19 and 4 |
| `grm_tmo` | `cfg_tmo_timeout[240]` | `g_port[6].src_prio_q[6]` | 24 and 5 |
| `grm_bcst` | `port_up[2]` | `bcst_codec_msg[100]` | 4 and 2 |
| `grm_stat` | `cfg_stat_req` | `update_op_s1[3]` | 21 and 10 |

The run times were taken on eight cores shared with other jobs (load about
25). The hold figure of `grm_stat` is set by the data input of its SRAM
macro (`u_ram.g_512x32.u_ram/A_DIN[1]`), which a flop drives directly.
`grm_hdr` and the full block have not yet been timed with buffering, for
the reasons given in the known-issues list (section Synthesis and Timing).

A flop that drives an SRAM input directly has less hold than the macro
needs before the clock tree is built, and the hold repair of the layout
flow adds the delay. `scripts/sta.tcl` therefore keeps the SRAM inputs out
of the hold figures of the corners and units, and `scripts/synth_report.sh`
lists, per corner, the number of failing SRAM inputs with the worst pin and
slack instead of failing on them. `make pnr` checks hold at these pins
again on the routed layout. The input buffer timed this way by
`make synth_timing SYN_TOP=grm_ibuf`, on its netlist from the flow's
synthesis of main at commit e5f4a9d, gives the figures in the following
table (in ns).

| `grm_ibuf` | Synth | Buffered |
|---|---|---|
| Cells (buffers) | 43,757 (10,001) | 38,363 (4,607) |
| Setup, slow corner | -0.378 | 0.669 |
| Setup, fast corner | 2.551 | 2.709 |
| Hold without SRAM inputs, slow corner | 0.207 | 0.190 |
| Hold without SRAM inputs, fast corner | 0.030 | 0.025 |
| Hold at SRAM inputs, slow corner | -0.255 (130 pins) | -0.357 (218 pins) |
| Hold at SRAM inputs, fast corner | -0.144 (179 pins) | -0.186 (231 pins) |

The worst SRAM input is `g_bank[0].u_ram.g_256x80.u_low/A_DIN[0]` in every
column. The worst setup path as synthesized runs from the link RAM output
(`u_lists.u_link_ram.g_512x32.u_ram/B_DOUT[11]`) to `err_desc_q` over 9
logic levels and 8 buffers. Buffering took 157 s.

Each unit takes `port_up` of every port from a flop of its own in
`grm_rxp` (`grm_copy_reg`, kept as a module of its own in synthesis so that
the copies are not merged), loaded exactly as the `port_up` flop itself.
The paths from `rxp_port_up` in the tables below were measured before this
change, and the full block has not been synthesized since.

A full `make synth` of the RTL at the start of this release (commit
ed4318e, with the pipelined matcher but before the changes of this release
to the allocator, the matcher's paths and the spill count) ran 2 h 22 min on
shared cores up to the timing as synthesized, with ABC's mapping of
`grm_conn` taking 66 min. Its buffered timing had not finished when this
release was made. The figures as synthesized are given in the following
table.

| Figure | Measured |
|---|---|
| Cells | 1,972,062, of which 841,692 are ABC buffers |
| Cell area, macros included | 24.92 mm² |
| Worst setup slack, slow and fast corner | -44.036 ns and -9.119 ns |
| Worst hold slack, slow and fast corner | -0.708 ns and -0.320 ns |

The worst setup slack per unit at the slow corner is given in the following
table. Every path listed starts at the `rxp_port_up` flop of one port, a net
of thousands of loads that synthesis leaves unbuffered.

| Unit | Setup slack, slow (ns) | Logic levels and ABC buffers | End point |
|---|---|---|---|
| `grm_xsch` | -44.036 | 39 and 52 | `xsch_tmo_src_run[51]` |
| `grm_conn` | -36.704 | 22 and 17 | `u_ovc.ovc_prio_q[283]` |
| `grm_ibuf` | -33.440 | 26 and 12 | `u_descq.req_addr_byte[7]` |
| `grm_cfg` | -29.927 | 11 and 11 | `u_inband.in_credit_q[32]` |
| Output ports | -19.795 | 4 and 3 | `bc_tx_msg[329]` |
| `grm_txp` | -19.387 | 4 and 0 | `vc_state[11]` |
| `grm_bcst` | -18.098 | 16 and 9 | `entry_s1[14]` |
| `grm_rxp` | -17.280 | 15 and 2 | `outstanding_q[31]` |
| `grm_hdr` | +1.409 | 29 and 38 | `hdr_conn_result[47]`, from `pick_valid_q[0]` |
| `grm_stat` | +3.397 | 0 and 0 | `ram_data_s2[0]`, from the SRAM output |
| `grm_tmo` | +4.961 | 22 and 17 | `src_prio_q[4]`, from `cfg_timeout[281]` |

The block figures below were measured by `make synth` before the second
figure was added, on the RTL at the start of this release, before the
register port was decoded a cycle ahead, the allocator was split and the
input buffer's accounting was pipelined.
The cell counts and areas include the buffers that ABC inserts on nets of
high fanout, which the flow removes at floorplan. The slacks include the
delay of nets that synthesis leaves unbuffered, and on the worst paths of
`grm_cfg`, `grm_bcst`, `grm_stat` and the output ports most of the delay sits
on a few nets of 500 to 4,820 loads.

| Figure | Measured |
|---|---|
| Cells | 1,720,624, of which 728,568 are buffers |
| Cell area, macros included | 22.73 mm² |
| SRAM macros | 52, 4.13 mm² |
| Worst setup slack, slow corner | -137.087 ns |
| Worst hold slack, slow corner | -0.789 ns |
| Worst setup slack, fast corner | -59.551 ns |
| Worst hold slack, fast corner | -0.349 ns |
| Run time on eight shared cores | 2 h 15 min, of which ABC's mapping of `grm_conn` took 2 h 8 min |

The cells, area and worst slacks of each unit are given in the following
table. A unit with ten instances shows the sum of their cells and area and
the worst slack among them.

| Unit | Instances | Cells | Buffers | Area (mm²) | Setup slack, slow (ns) | Hold slack, fast (ns) |
|---|---|---|---|---|---|---|
| `grm_conn` | 1 | 529,172 | 276,308 | 4.82 | -24.305 | 0.076 |
| `grm_ibuf` | 10 | 332,541 | 76,186 | 7.84 | -23.946 | -0.198 |
| `grm_xsch` | 1 | 303,156 | 158,190 | 2.91 | -20.433 | 0.129 |
| `grm_cfg` | 1 | 274,297 | 145,882 | 3.16 | -137.087 | -0.313 |
| `grm_hdr` | 1 | 89,376 | 42,967 | 1.21 | 1.837 | 0.127 |
| `grm_tmo` | 1 | 47,791 | 9,268 | 0.62 | 5.522 | 0.082 |
| `grm_txp` | 10 | 41,218 | 3,427 | 0.63 | 1.200 | 0.029 |
| `grm_stat` | 1 | 41,005 | 10,033 | 0.72 | -72.522 | -0.349 |
| `grm_rxp` | 10 | 25,782 | 2,112 | 0.33 | 1.061 | 0.057 |
| `grm_bcst` | 1 | 19,991 | 2,009 | 0.29 | -72.590 | 0.028 |
| `grm_xbar` | 1 | 14,295 | 2,020 | 0.18 | 9.019 | 0.028 |
| `grm_rst_sync` | 1 | 3 | 0 | 0.00 | 9.736 | 0.023 |
| `grm_top` wiring | 1 | 1,997 | 166 | 0.02 | − | − |
| Output ports | − | − | − | − | -73.832 | 0.030 |

Units synthesized alone on this release's RTL with `make synth SYN_TOP=unit`
give the figures in the following table, with input and output delays of a
third of the period on every port.

| Unit | Cells | Setup slack, slow (ns) | Setup slack, fast (ns) |
|---|---|---|---|
| `grm_ibuf` | 34,251 | +0.007 | 0 or more |
| `grm_stat` | not recorded | +3.387 | +5.495 |
| `grm_cfg` | not recorded | -113.8 | not recorded |

`make synth` therefore fails. The failing paths and their RTL statements are
listed in `doc/known_issues.rst`.

## Layout

`make pnr` takes the units of `PNR_UNITS` (by default `grm_ibuf`, `grm_xbar`,
`grm_rxp` and `grm_txp`) one at a time through the whole OpenROAD flow, from
`syn/config.mk` and `syn/constraint.sdc`, because the block is far past the
40,000 cells that route in about an hour. A unit is laid out alone, so
every port carries the input and output delays of the constraints. The
SRAM macros are placed by the flow's macro placer with the kit's LEF,
Liberty and GDS views, and `syn/pdn.tcl` joins their `VDD!`, `VDDARRAY!`
and `VSS!` bars on Metal4 by Metal5 stripes to the TopMetal1 stripes of the
core grid. After the flow's final report, `syn/pnr_signoff.tcl` writes the
slack of each corner on the extracted layout, the unrouted nets and the
size, and `scripts/pnr_report.sh` fails on an unrouted net, a router DRC
violation, negative setup or hold slack at the slow or fast corner, or a
missing report or line.

`grm_rxp` (with the `port_up` copies) passes `make pnr`, which took 58 min
on eight cores shared with other builds. Its figures on the routed and
extracted layout are given in the following table.

| `grm_rxp` | Slow corner | Fast corner |
|---|---|---|
| Setup slack | 0.538 ns | 4.432 ns |
| Hold slack | 0.244 ns | 0.177 ns |

The die is 109,273 um² with 39,302 um² of cells (45.7 %) in 8,207
instances, and its 3,216 signal nets are routed with no router DRC
violation. The other units did not finish in the runs of this release. The
state each unit reached with `make pnr` on main at commit e5f4a9d is given
in the following table, with the slack from the flow's report after clock
tree synthesis and its repair, worst over both corners.

| Unit | Cells placed | Die | Setup after CTS | Hold after CTS | Hold buffers | Reached |
|---|---|---|---|---|---|---|
| `grm_ibuf` | 45,929 and 5 macros at floorplan | 1,541 x 1,541 um | -0.06 ns (TNS -0.21 ns) | 0.20 ns | 2,064 | failed global routing |
| `grm_rxp` | 2,810 synthesized | core 85,921 um² | 0.11 ns | 0.20 ns | 171 | passed |
| `grm_txp` | − | − | − | − | − | stopped in synthesis |
| `grm_xbar` | − | − | − | − | − | not started |

The worst setup path of `grm_ibuf` after clock tree synthesis runs from the
output of the link RAM (`u_lists.u_link_ram.g_512x32.u_ram`) to
`u_lists.g_vc[7].u_descq.count[1]` at the slow corner. The hold failures at
its SRAM inputs before clock tree synthesis (section Synthesis and timing)
were repaired by the flow's hold buffers. Global routing of `grm_ibuf`
ended with an overflow of 3,514 at an average use of 17 % (Metal2 1,012,
Metal3 559, Metal4 1,436, Metal5 507), so its congestion is local, and it
was run once. `scripts/pnr_report.sh` was
checked on the stock `gcd` design of the flow, where it fails on the
negative setup slack of that design at the slow corner.

## Use

The test command is `make -j4 lint test elab mutants formal coverage`, which
CI runs through `.ci/run` with `JOBS` set to a quarter of the cores and
`TOP_JOBS`, the compiler jobs of the top-level build, to half of them. Every
testbench is built once, with coverage, and `make coverage` merges the data
that the runs of `make test` wrote. Verilator keeps every file of its split
C++ an object of its own (`--output-groups 0`), because by default it joins
them into one file per build job, and each such file of the top level took
over 20 minutes to compile. A run of `.ci/run` in a clean clone of this
release took 22 min 44 s on eight cores shared with two other top-level
builds, of which the top-level build took 9 min 14 s with four compiler
jobs and an empty compiler cache. It passed
lint, elaboration, 113 tests with 4 known failures, 30 of 30 mutants killed
or waived, 6 of 6 proofs, and coverage of 848 of 851 lines (99.6 %) and 846
of 854 branches (99.1 %).

| Target | Function |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, slang also with the bound checkers |
| `make test` | unit testbenches and top-level tests on fixed seeds, random tests on three seeds, with assertions and coverage on, each run writing its own coverage data |
| `make elab` | Yosys elaboration: undriven and multiply driven nets module by module, no latch, no combinational loop in the flattened design |
| `make mutants` | applies the deliberate test faults of `dv/mutants/mutants.tsv` to copies of the source, `MUTANT_JOBS` copies at a time, and names the check that caught each |
| `make latency`, `make release` | measure the unloaded latency and the release of stalled wormholes |
| `make rate`, `make throughput`, `make isolation`, `make min_packet` | measure the performance figures (outside CI, each fails when its target is missed) |
| `make formal` | SymbiYosys proofs at three ports and two VCs, four tasks side by side, each with its result and depth |
| `make coverage` | runs `make test`, merges its coverage data and checks line and branch coverage of the shipped RTL apart (90 % each), the exclusions of `dv/coverage/exclusions.tsv` and the cover points of the bound checkers |
| `make synth` | synthesis with the OpenROAD flow and timing at two corners, `SYN_TOP=grm_conn` for one unit (outside CI) |
| `make pnr` | layout of the units of `PNR_UNITS` one at a time with the OpenROAD flow, checked by `scripts/pnr_report.sh` (outside CI) |
| `make gates` | unit test of the synthesized `grm_ibuf` netlist in Verilator and its reset from X in Icarus, both with the kit's cell and SRAM models (outside CI, fails in the unit test, see the known-issues list) |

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
