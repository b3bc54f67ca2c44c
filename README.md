# Grassquit-PTP

Grassquit-PTP is the IEEE 1588-2019 two-step boundary-clock hardware of one
100GbE switch port, written in SystemVerilog for ASAP7 at one 600 MHz clock.
A switch chip places eight instances. Each instance timestamps PTP event
messages on its 256-bit AXI4-Stream ingress and egress paths, matches them by
sequenceId in a 64-entry store, fills Follow_Up and Delay_Resp templates from
software, and rebuilds time of day from a chip time bus. The slave port's
Kalman servo drives that bus.

The specification of everything seen at the ports and registers is
`doc/interface.rst`. The design review and the tests that cover each finding
are in `doc/design_review.rst`.

## Block diagram

```
             rx_in (MAC)                                   rx_out (switch)
  ──────────────►┌──────────────────────────────┐─────────────────────►
                 │ gq_rx: parser, capture,      │
                 │ D_RX delay, 64-beat buffer   │──┐ match requests
                 └──────────────────────────────┘  │
                                                   ▼
  tbus_in ──►┌──────────┐ local time  ┌──────────────────┐ measurements ┌──────────┐
             │  gq_tod  │────────────►│    gq_match      │─────────────►│ gq_servo │
  tbus_out ◄─│ counters │◄────────────│ 64-entry store   │              │  Kalman  │
  tod_*    ◄─│ step/slew│  commands   └──────────────────┘              └────┬─────┘
  pps ◄──►   └──────────┘◄──────────────────────────────────────────────────┘
                                        ▲       │ jobs
                              templates │       ▼
                 ┌──────────────────────┴──┐ ┌─────────┐
             ───►│ gq_tx: merge, elastic    │◄│ gq_fup  │ filled Follow_Up
  tx_in (switch) │ rewrite pipe, capture    │ │ 16 slots│ and Delay_Resp
                 └──────────────────────────┘ └─────────┘
                          │ tx_out (MAC)
                          ▼
  APB ◄──► gq_regs: configuration, status, event queue, counters, irq
```

## Features

- 80-bit time of day (48-bit seconds, 30-bit nanoseconds) with a 32-bit
  fractional-nanosecond extension and 8 guard bits, rebuilt in every instance
  from a chip time bus with a fixed loop latency, periodic loads, flywheel on
  the disciplined frequency, and continuous driver handover. Every set-time
  and step gives every instance a new step epoch.
- Phase step with exact nanosecond wrap, slew over 2^SLEW_SHIFT cycles,
  software increment, 1PPS out with width and signed offset, 1PPS in with
  timestamp.
- Ingress and egress timestamps interpolated from the start-of-frame lane and
  the PCS correction, with per-port latency and delayAsymmetry terms.
- Parser for Ethernet II with zero, one or two VLAN tags, PTP over L2 and UDP
  over IPv4 (any IHL) and IPv6.
- Elastic egress rewrite pipe with a saturating 64-bit correctionField add in
  32-bit stages and an incremental UDP checksum update.
- 64-entry match store keyed by class, domain, port identity and sequenceId,
  with duplicates, early and late templates, store-full, age-out and role
  change, and one counter per Sync outcome.
- Follow_Up and Delay_Resp filled from 16 software templates.
- Fixed-point two-state Kalman servo (phase and fractional frequency) on one
  pipelined 36 x 36 multiplier, with outlier gating, step epochs, and an
  acquisition that measures the frequency before its one step.
- APB4 registers, a 64-record event queue, 41 statistics counters, a level
  interrupt, and a C register header (`sw/include/gq_ptp_regs.h`).
- Class-based constrained-random testbench. Frame, template, Delay_Req, gap
  and ready-pattern descriptions are `rand` classes with weights on header
  stacks, VLAN tags, IHL, sequenceId at the wrap, correctionField at both
  saturation limits and body timestamps at a nanosecond rollover. The random
  tests print what they drew and fail when a weighted corner is never drawn.
  Every simulation starts from random initial state
  (`+verilator+rand+reset+2`, seeded from the test's seed).

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `gq_ptp.f` (design) and `gq_ptp_chk.f` (bound checkers) |
| `dv/tb/` | class-based testbench, reference models, harnesses and unit benches |
| `dv/tests/` | test lists, the scapy frame generator and the tshark check; `cases/` holds generated inputs |
| `dv/mutants/` | mutant table and scripts |
| `dv/gl/` | gate-level bench for the synthesized netlist |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis and layout configuration, constraints, timing and layout checks, RAM macro models, and the flat-port unit blocks in `blocks/` |
| `sw/` | register header and its test |
| `doc/` | specification, design review and verification notes |

## Running the checks

The checks need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
gcc, ccache, tshark and Debian's python3-scapy. `.ci/run` installs the
Debian packages and runs:

```
make check
```

`make check` runs lint, test, elab, mutants, coverage and formal in one pool
of `JOBS` jobs (`nproc` by default). The tests of each harness start as soon
as that harness is built, longest first by `dv/tests/test_times.txt` (written
by `make test-times` from a run), and the proofs and mutant copies fill the
pool once every harness is built. Each of these targets also runs alone with
its own output, and `make lint test elab mutants coverage formal` runs them
one after another. `GQ_MUTANT_JOBS` sets the number of mutant jobs.

The design has two builds, which differ only inside `gq_ram_1r1w`. By
default every RAM is a flop array. With `GQ_RAM_MACROS` defined, as
`syn/config.mk` does for synthesis and layout, every RAM over 4,096 bits with
64 or 128 words is built from `fakeregfile` macros, and the smaller ones stay
in flops. Lint and elab cover both builds. The simulations, the coverage, the
proofs and the mutants use the flop-array build only.

| Target | Build | What it does |
| --- | --- | --- |
| `make lint` | both | Verilator `-Wall` and slang on the design, with and without the checkers. The macro build adds the macro models of `syn/models/`. Waivers with reasons are in `rtl/lint/waivers.vlt`. |
| `make test` | flop arrays | Builds the harnesses with coverage (`COVERAGE=0` leaves it out) and runs every test listed in `dv/tests/*_tests.txt` with assertions on, then the C header test. Prints `N passed, N failed`. The C++ is compiled at `-O1` (`SIM_OPT`), and the register unit harness, whose tests run for seconds, without optimization (`SIM_UNOPTIMIZED`). Each harness compiles only the testbench files up to the last one it uses in `dv/tb/tb_order.f`. |
| `make elab` | both | Yosys `read_slang` of the whole design, failing on a latch, combinational loop, undriven or multiply driven net. In the macro build the macros are black boxes, as in synthesis, and their models are read only for their ports. The check fails if no macro is left in that build. |
| `make slang-sim` | flop arrays, as slang reads them | Runs every test of the single-port harness on the netlist that Yosys writes from `read_slang`, the front end of synthesis, in place of the RTL, so that a construct that slang and Verilator elaborate differently fails a test (not in CI, about 40 minutes with `JOBS=2`, see `doc/verification.rst`). |
| `make mutants` | flop arrays | Runs the planted test bugs of `dv/mutants/mutants.tsv`. Each harness is built once in a copy that holds all of its rows behind a run-time selection, a row that does not fit that copy gets a copy of its own, and the rows listed as equivalent are proved (see `dv/mutants/README.rst`). |
| `make coverage` | flop arrays | Merges the coverage data of the tests that passed in `make test` (or runs them first when that build had no coverage) and fails below 90% of RTL lines or branches, on a missed cover point, on a passing test without data or on an exclusion whose lines are hit or gone (see `doc/verification.rst`). |
| `make formal` | flop arrays | SymbiYosys proofs of ordering, ownership and nothing lost in the FIFOs, the rx buffer, the event queue and its RAM, the template slots and the match store, and of the counters' wrap and read latency (see `doc/verification.rst`). |
| `make synth` | macros | ASAP7 synthesis in the OpenROAD flow and timing at the slow and fast corners, of the whole core and of each unit alone (not in CI). |
| `make pnr` | macros | The stock OpenROAD flow on each unit through its block in `syn/blocks/` (`UNIT=gq_fup` for one), checked by `syn/check_pnr.py` for routed nets, router DRC and setup and hold slack at WC and BC (not in CI). |
| `make synth-gl` | macros | The synthesized netlist in Icarus from unknown state, with one test of reset, a frame each way and one event record of every kind and match class (not in CI). |

### Run time

`.ci/run` was timed with `/usr/bin/time` on a clean clone of this version
with an empty HOME, on the eight-core machine here, held to four of its cores
with `taskset`, so `nproc` reported four. The gq_tod layout ran on the other
four cores. The processor time that `/usr/bin/time` gives leaves out the z3
processes that the simulator starts for `randomize()`, because they are
never waited for, so the table also gives the busy time of the four cores
from `/proc/stat`. That figure can include a few minutes of the gq_tx
layout's last steps, which were not held to the other cores. The Debian
packages were already installed, so the install step took seconds. This
version was not timed on two cores. From its processor time, a two-core run
should take about an hour.

| Version | Cores | Wall time | Processor time | Target | Make target |
| --- | --- | --- | --- | --- | --- |
| This version (150 simulation tests, 30 mutant rows, 20 formal runs), a layout on the other four cores | 4 | 32.1 min | 6,115 s without z3, 7,102 s of busy core time | about 30 min | `.ci/run` (`make check`) |
| The version before this one (147 simulation tests) | 2 | 37.1 min | 4,435 s (74 min) | under 75 min | `.ci/run` (`make check`) |
| The version before this one, with a layout on four of the cores | 8 | 18.7 min | 4,188 s without z3 | about 30 min | `.ci/run` (`make check`) |

`make check` keeps the cores busy from the first build to the last mutant.
The tests of a harness start as soon as it is built, the longest first, and
the proofs and the mutant copies take the jobs that the tests leave free once
every harness is built. In the four-core run the five harness builds took
1,624 s of user time in the C++ compiler (`gq_tb_single` 818 s
and `gq_tb_system` 572 s), and the four mutant schemata 346 s.

## Synthesis

`make synth` synthesizes the whole core and then each unit alone through its
block in `syn/blocks/`, and times the whole core before placement at the slow
(WC) and fast (BC) corners with resets untimed. Areas include the RAM macros.
Every RAM over 4,096 bits sits in `fakeregfile_64x64` or `fakeregfile_128x64`
macros behind `gq_ram_1r1w`. The figures below come from `make synth` on
this version, which took 24 minutes on the shared machine beside two
layouts.

| Whole core | Before the area changes | Now |
| --- | --- | --- |
| Cells | 281,929 | 208,693 |
| Area | 45,434 um² | 38,789 um² |
| RAM macros | 18 | 30 (25 x 64x64, 5 x 128x64) |
| Worst setup slack, WC, before placement | 240 ps (servo) | 328 ps (egress checksum update) |

| Unit | Cells before | Cells now | Flops now | Area now | RAM macros now |
| --- | --- | --- | --- | --- | --- |
| gq_fup | 19,869 | 19,869 | 3,725 | 3,840 um² | 4 (128x64) |
| gq_servo | 44,962 | 28,112 | 3,591 | 3,996 um² | 1 (128x64) |
| gq_tod | 17,985 | 16,866 | 4,234 | 2,773 um² | 0 |
| gq_rx | 19,049 | 18,956 | 4,573 | 4,405 um² | 6 (64x64) |
| gq_tx | 54,781 | 31,707 | 6,933 | 5,769 um² | 4 (64x64) |
| gq_match | 99,754 | 69,159 | 14,616 | 13,210 um² | 11 (64x64) |
| gq_regs | 51,245 | 30,162 | 6,211 | 5,531 um² | 4 (64x64) |

The storage changes behind these figures are in the design review (R3-4 to
R3-7). The request records, the event queue's source buffers and the time
counter's master path carry only the fields their readers use. The egress
pipe keeps its beats in RAM. The match store keeps request payloads and the
keys of its age-out records in RAM. The servo keeps its registers in one
macro and uses a radix-4 Booth multiplier. The rx output buffer stores
`tkeep` as a last-byte index, so its beat RAM carries the frame sideband and
its frame FIFO keeps 4 bits a frame. An earlier version that kept the
sideband in a 32-entry flop FIFO had 35,214 cells in gq_rx.

At BC before placement, a few RAM write-data and write-address pins are up to
4 ps short of hold, because the flops that drive them sit next to them with no
clock tree yet. The layouts below repair such paths.

The match store is laid out at a reduced size (see Place and route), set by
two parameters of `gq_match_blk`. `ENTRIES` is the number of entries (64 by
default). `DATA_WORDS` is the depth of the entry data RAM and of the key copy
RAM. It defaults to `ENTRIES` and can be raised to 64. Below 64 words these
two RAMs are built from flops, unlike in the full store, and at 16 entries
they took 40% of the cells. With `DATA_WORDS 64` they stay in the same five
macros as in the full store. Every entry keeps its key register, key compare,
age stamp and state bits, and the request FIFOs, payload buffers, pipeline and
outcome stages keep their full size, so only the number of entries changes.

The parts of the store at `ENTRIES 16` with the entry RAMs in flops, from a
synthesis that keeps the hierarchy (`SYNTH_HIERARCHICAL=1`,
`SYNTH_MINIMUM_KEEP_SIZE=0`), are:

| Part | Cells | Flops |
| --- | --- | --- |
| Entry data RAM in flops (16 x 182) | 15,749 | 3,094 |
| Key copy RAM in flops (16 x 106) | 9,366 | 1,802 |
| Engine request FIFO (16 x 110) | 9,407 | 1,777 |
| Ingress and egress request FIFOs (8 x 115 each) | 10,094 | 1,866 |
| Keys and key compare (`gq_match_cam`) | 8,525 | 1,772 |
| Compare and decision stages, entry state (`gq_match`) | 3,197 | 749 |
| Outcome stages (`gq_match_out`) | 2,989 | 1,505 |
| Age-out and flush (`gq_match_age`) | 2,615 | 367 |
| Arbiter and issue register (`gq_match_arb`) | 636 | 144 |
| Payload buffers (two 64 x 178, six macros and their tie cells) | 10 | 0 |
| Total | 62,588 | 13,076 |

The flat synthesis of the same size gives 61,251 cells. Each entry adds about
690 cells. About 25,000 cells do not depend on the number of entries, and the
three request FIFOs take 19,500 of them. Their depths (8, 8 and 16) are those
of the specification and set the read multiplexer in front of the arbiter, so
no reduced size changes them.

| `GQ_PARAMS_gq_match` | Cells | Flops | Area | RAM macros | Worst setup slack, WC, all paths / flop to flop |
| --- | --- | --- | --- | --- | --- |
| empty (64 entries) | 69,159 | 14,616 | 13,210 um² | 11 (64x64) | 613 / 708 ps |
| `ENTRIES 16` | 61,251 | 12,876 | 10,515 um² | 6 (64x64) | not timed |
| `ENTRIES 16 DATA_WORDS 64` | 36,274 | 7,980 | 8,078 um² | 11 (64x64) | 680 / 954 ps |
| `ENTRIES 8 DATA_WORDS 64` (layout size) | 30,758 | 6,870 | 7,213 um² | 11 (64x64) | 641 / 890 ps |

The slack was taken by hand with OpenSTA on the block netlist against
`syn/constraints.sdc`, with `rst_n` untimed as in `make synth`. The worst
path of every size starts at the `cfg` input port. Flop to flop, the full
store is worst from `valid_q` through the free-entry pick to the forwarding
compare, and that pick is shallower with fewer entries, so a layout at the
reduced size overstates the slack of the pick paths by about 180 ps. At each
size timed, the `rx_req` inputs reach the write data of the ingress payload
macros with no logic between, 30 ps short of the macro's hold time before
placement.

`make synth` clears `GQ_PARAMS_<unit>` and synthesizes every unit whole. To
synthesize the match block alone at its layout size, run:

```
make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk GQ_SYN_DIR=$PWD/build/synu \
  GQ_SYN_SRC=$PWD GQ_UNIT=gq_match GQ_MAX_CORES=2 synth
```

It takes `GQ_PARAMS_gq_match` from `syn/config.mk` (set it on the command
line for another size) and about 2 minutes.

## Place and route

The whole core is far past the 40,000 cells that one layout on the 24 GB
machine here can take, so `make pnr` lays out each unit alone. Every unit has
a thin block in `syn/blocks/` (for example `gq_fup_blk`) that instantiates the
unit's interfaces and brings every interface signal out as a port. The top
and every block share one configuration (`syn/config.mk`) and one constraint
file (`syn/constraints.sdc`), with the 600 MHz clock and the same port budgets
on every port.

The check fails unless every signal net is routed, the detailed router
reports no DRC violation, and setup and hold slack are not negative at WC and
BC. A missing or unreadable report also fails it. A unit that is too large to
route whole is laid out at a reduced size by setting `GQ_PARAMS_<unit>` in
`syn/config.mk`. Only the match store has one (`ENTRIES 8 DATA_WORDS 64`, see
Synthesis). Each layout uses up to four cores, set by `GQ_MAX_CORES`.

Placement keeps one free site on each side of every cell
(`CELL_PAD_IN_SITES_GLOBAL_PLACEMENT` and `CELL_PAD_IN_SITES_DETAIL_PLACEMENT`).
The router works out pin access twice, before global routing and again before
detailed routing, and for every two abutting cells it runs a rule check on
each pair of their access patterns. With abutting cells this took most of the
global routing step. The table gives that step before the padding (from the
full layouts, four threads) and with it (two threads). The gq_tod figures with
padding come from the database of the earlier layout after clock tree
synthesis, legalized again with the padding.

| Unit | Padding | Pin access | Global routing step | Global route length | Setup WNS after global routing |
| --- | --- | --- | --- | --- | --- |
| gq_tod | none | 1,201 s | 1,399 s | 99,007 um | 145 ps |
| gq_tod | 1 site | 29 s | 217 s | 101,557 um | 147 ps |
| gq_rx | none | 706 s | 859 s | 165,487 um | 335 ps |
| gq_rx | 1 site | 29 s | 242 s | 173,148 um | 361 ps |

Every layout below passes `syn/check_pnr.py`. Run times are wall times on the
shared machine, with other builds and simulations running beside them.

| Unit | Size | Padding | Cells | Area | Setup WNS WC / BC | Hold WNS WC / BC | DRC | Run time, peak memory | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gq_fup | full | none | 21,937 and 4 RAM macros | 4,059 um² | 328 / 768 ps | 52 / 0.1 ps | 0 | 141 min, 7.8 GB | `make pnr UNIT=gq_fup` |
| gq_tod | full | 1 site | 18,651 | 2,959 um² | 161 / 438 ps | 30.6 / 22.1 ps | 0 | 37 min, 6.9 GB | `make pnr UNIT=gq_tod` |
| gq_servo | full | none | 28,615 and 1 RAM macro | 4,082 um² | 96 / 390 ps | 26.5 / 16.5 ps | 0 | 157 min, 10.2 GB | `make pnr UNIT=gq_servo` |
| gq_rx | full | 1 site | 20,964 and 6 RAM macros | 4,645 um² | 400 / 572 ps | 2.1 / 3.7 ps | 0 | 138 min, 9.4 GB | `make pnr UNIT=gq_rx` |
| gq_tx | full | 1 site | 34,981 and 4 RAM macros | 6,147 um² | 40 / 418 ps | 35.8 / 11.4 ps | 0 | 146 min (see below), 13.2 GB | `make pnr UNIT=gq_tx` |
| gq_regs | full | 1 site | 34,923 and 4 RAM macros | 6,008 um² | 94 / 410 ps | 35.9 / 23.4 ps | 0 | 142 min, 12.1 GB | `make pnr UNIT=gq_regs` |

The gq_tx, gq_regs and gq_tod layouts were made from the RTL and the
configuration of this version, and ran beside each other and the simulation
builds of the test work. The gq_tx detailed router was stopped for 75
minutes while the gq_regs router held its peak memory, so that the two peaks
did not meet in the 24 GB of the machine, and the run time in the table
leaves that pause out (221 minutes of wall time in all). The first detailed
routing of gq_tod was ended for the same reason and run again on the result
of its global routing, and its run time is that of the flow steps that
finished. The
gq_fup, gq_servo and gq_rx layouts were made from the RTL of the version
before, whose synthesis of those three units gives the same cell counts as
this version's. They used the configuration from before the hold margin, and
gq_fup and gq_servo also from before the cell padding, so `make pnr` on this
version places their cells differently.

`syn/config.mk` sets `HOLD_SLACK_MARGIN` to 20 ps. Without it, an earlier
gq_tx layout left 48 write pins of the egress pipe's RAM macros up to 12.6 ps
short of hold at BC after routing and extraction, although hold repair after
clock tree synthesis had found no violation. Their data comes from `tx_in`
through one multiplexer.

gq_match (69,159 cells) is past what the router can hold here. `make pnr
UNIT=gq_match` lays it out at 8 entries with its entry RAMs at 64 words
(30,758 cells after synthesis), and has not been run yet. 16 entries (36,274 cells) were not chosen because the
layouts so far added about a tenth to the cells of synthesis, which would
bring that size to about 40,000. With fewer entries the free-entry pick is
shallower, so on the paths through it the reduced layout shows more setup
slack than the full store would have (about 180 ps more in synthesis).

## Measured results

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Timestamp error against the continuous-time PHY model, 100,000 frames each way | < 50 ps peak | ingress 0.013 ps, egress 0.018 ps (`acc_nominal`); 0.009 ps and 0.030 ps with the increment 61 ppm off (`acc_offset`) | `make test` |
| Locked time error against a grandmaster, 20 us Syncs | < 2 ns peak | 0.037 ns (+100 ppm, 1 s off), 0.030 ns (+100 ppm, 10 us off), 0.036 ns (-100 ppm, 1 s off), 0.016 ns (-100 ppm, 10 us off); 0.004 and 0.006 ns on either side of a raised step threshold, 0.004 ns with one outlier | `make test` (`lock_*`) |
| Servo against a float64 Kalman filter, 4,096 updates | 0.1 ns, 0.01 ppb | worst 0.000015 ns and 0.000040 ppb over the servo unit tests, at Sync intervals from 20 us to 1 s | `make test` (`servo_*`) |
| Servo acquisition from reset, +-100 ppm and 1 s off, 20 us, 62.5 ms and 1 s Syncs | at most one step, locked from the fifth Sync (specification) | one step, no rejected sample, locked from Sync 5 in every case, 0.20 to 0.59 ns peak after lock | `make test` (`servo_acquire_*`) |
| Simulation tests and the C header test | every test passes | 150 simulation tests and the header test pass, each simulation from random initial state | `make test` |
| RTL line and branch coverage of the passing tests | >= 90% | 99.9% of lines (2,754 of 2,758), 100% of branches (738 of 738), 141 of 141 cover points | `make coverage` |
| Formal runs | every run passes | 20 of 20 pass: 18 proved by k-induction, 2 bounded to 8 cycles (see known issues) | `make formal` |
| Planted test bugs, all 30 rows | every row killed, proved equivalent or one of two waivers | 24 killed, 4 proved equivalent (M14, M18, M19, M26), 2 waived (M03, M04) | `make mutants` |
| Cells and area after synthesis, whole core | none given | 208,693 cells, 38,789 um², 30 RAM macros | `make synth` |
| Worst setup slack at 600 MHz, slow corner, before placement | >= 0 | 328 ps (egress checksum update), every unit path group positive | `make synth` |
| Single-port tests on the design as slang, the front end of synthesis, elaborates it | every test passes | 84 of 84 pass | `make slang-sim` |
| Synthesized netlist from unknown state in Icarus | controls known after reset, every event kind and match class read as specified, the test passes | passes on the netlist of this version: every control output known from the fourth reset cycle, all 10 kinds and 4 classes match, `STATUS` as specified | `make synth-gl` |
| Layout per unit, 600 MHz, WC and BC | every net routed, no DRC violation, setup and hold slack >= 0 | gq_fup, gq_tod, gq_servo, gq_rx, gq_tx and gq_regs pass (setup slack 40 ps or more, hold 0.1 ps or more); gq_match (at 8 entries) has not been laid out | `make pnr` |

## Known issues

Tests that fail are listed in `dv/tests/known_issues.txt`. `make test` runs
them, reports them as known, and does not fail on them. In this version it
is empty.

- Release: this version is not a release. gq_match at its reduced size has
  not been laid out (see Place and route), so `make pnr` has not yet passed
  for every unit. The gq_fup, gq_servo and gq_rx layouts were made without
  the hold margin that `syn/config.mk` now sets.
- Set-time epoch: after a reset of the driver, software must copy
  `TIME_STATE.epoch` of an instance with valid time into `SET_SEC_HI[19:16]`
  before the set-time that restarts the bus. Without that copy, the change of
  time can keep the old epoch. No bus field can carry the chip epoch to an
  instance while no instance drives (see the design review, R3-1).
- Servo acquisition assumes a Delay exchange between every two Syncs. With a
  Delay every N Syncs, up to N - 1 Syncs after the first frequency estimate
  are discarded before the one step. A start offset of about 1 s or more can
  add a forced step when the seconds of a Sync are two apart.
- Formal: the order of requests through the match store's FIFOs and pipeline
  is checked only for 8 cycles from reset, because two attempts at an
  induction did not close, and the 64-entry store only for 8 cycles and only
  for its entry properties. Every other property is proved by k-induction,
  the match store's at 4 entries. The event queue's proofs replace its RAM by a one-bit model,
  which a separate run proves on the flop array of `gq_ram_1r1w`, not on the
  macros. The M26 equivalence proof runs on the match block at 4 entries.
- Builds: `make test`, `make coverage`, `make formal` and `make mutants`
  run on the flop-array build only. In the macro build that is taped out,
  the macro branch of `gq_ram_1r1w` (its tiles, the padding of the last tile
  and the port wiring) is simulated only by `make synth-gl`, which runs one
  test on the netlist and is not in CI, and no proof covers it. A
  simulation of that build would need harness builds of its own (the five
  harness builds take about 1,600 s of processor time), and
  its macros would still be the models in `syn/models/`, because the
  platform's Verilog models of the macros have other ports than their
  liberty cells.
- Elab: `read_slang` gives a variable that nothing drives its initial value
  (X), so `make elab` finds an undriven net but not an undriven `logic`
  variable. Verilator's `UNDRIVEN` warning in `make lint` finds those, in
  both builds.
- Front ends: `make slang-sim` runs only the single-port harness, without
  the checkers and on the flop-array build, and it is not in CI. Where slang
  gives X, Verilator picks a random value for the run, so such a difference
  fails only on some seeds there. The gate-level test of `make synth-gl`
  keeps the X, but checks only what it reads. The formal harness of the
  event queue builds its expected field mask with `evq_source_fields()`,
  the function that the design uses.
- Frame model: the testbench's parser model finds the UDP header of an IPv4
  frame with IHL below 5 at 4 x IHL bytes, where the specification takes the
  IPv4 header as 20 bytes long. Such a frame is malformed and passes
  unchanged, so only the fields that the model reads from a malformed frame
  can differ, and whether a test compares them for such a frame was not
  checked.
- Both stream paths store `tkeep` as a last-byte index, so `rx_in` and
  `tx_in` must keep the `tkeep` rule of the specification (all ones except
  on the last beat, contiguous from bit 0 there). `gq_rx_chk` and `gq_tx_chk`
  check it.
- Top-level reach: every row of the release audit in `doc/verification.rst`
  names a top-level test or says why it has none. Four items stay with a
  unit testbench or a formal run: the cycle in which a template slot is
  freed and taken (`frm_slot_race` checks the outcome), the store's FIFO
  bound and its issue and outcome latencies taken apart (the ports present
  at most one request per cycle and show only the sum), the counter wrap at
  2^32, and the servo against the float model over 4,096 updates (over an
  hour of simulation at the top level, so the lock tests compare 192). The
  read cycle of `servo_en` is swept at the top level for an ingress Sync only,
  not for Follow_Up and Delay_Resp.
- `lock_cmd_pairs` cannot show a software slew meeting a servo step on their
  own word, because the specification drops a slew that meets a step
  whether or not the software command is ignored, and the servo never
  issues an increment alone or a forced step in that test.
- The specification gives no tolerance for `SERVO_STATE6` to 13 against the
  float model. The lock tests allow 1e-6 of each covariance plus 16 units of
  the last place, and compare all sixteen readback registers bit for bit with
  the exact integer model of the specification.
- RAM use: the match store's two payload buffers have 64 words, of which at
  most 12 are in use, because 64 words is what maps them to the macros. Its
  test `match_payload_bound` fails with a 4-word buffer but not with an
  8-word one, so the depth of 12 rests on the bound in the design review
  (R3-6). The servo's 32 registers use 32 of the 128 words of its macro.
- Check time: `.ci/run` took 32.1 minutes on four cores with a layout on
  the other four (see Run time), and this version was not timed on two
  cores. Note that the processor time that `/usr/bin/time` gives for a test leaves out
  the z3 processes of `randomize()`, which are most of the time of the random
  frame tests.
