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
make lint test elab mutants coverage formal
```

Builds, tests, mutants and proofs size their parallel jobs from `nproc`
(`JOBS`, `GQ_TEST_JOBS`, `FORMAL_JOBS` and `GQ_MUTANT_JOBS` override it).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design, with and without the checkers. Waivers with reasons are in `rtl/lint/waivers.vlt`. |
| `make test` | Builds the harnesses with coverage (`COVERAGE=0` leaves it out) and runs every test listed in `dv/tests/*_tests.txt` with assertions on, then the C header test. Prints `N passed, N failed`. |
| `make elab` | Yosys `read_slang` of the whole design, failing on a latch, combinational loop, undriven or multiply driven net. |
| `make mutants` | Runs the planted test bugs of `dv/mutants/mutants.tsv`, a copy per row, and proves the rows listed as equivalent (see `dv/mutants/README.rst`). |
| `make coverage` | Rebuilds the harnesses with coverage, runs every test and fails below 90% of RTL lines or branches or on a missed cover point (see `doc/verification.rst`). |
| `make formal` | SymbiYosys proofs of ordering, ownership and nothing lost in the FIFOs, the rx buffer, the event queue and its RAM, the template slots and the match store (see `doc/verification.rst`). |
| `make mutants` | Runs the planted test bugs of `dv/mutants/mutants.tsv`, a copy per row that builds only its test's harness, and proves the rows listed as equivalent (see `dv/mutants/README.rst`). |
| `make coverage` | Merges the coverage data of the tests that passed in `make test` (or runs them first when that build had no coverage) and fails below 90% of RTL lines or branches, on a missed cover point or on a passing test without data (see `doc/verification.rst`). |
| `make formal` | SymbiYosys proofs of ordering, ownership and nothing lost in the FIFOs, the rx buffer, the event queue, the template slots and the match store (see `doc/verification.rst`). |
| `make synth` | ASAP7 synthesis in the OpenROAD flow and timing at the slow and fast corners, of the whole core and of each unit alone (not in CI). |
| `make pnr` | The stock OpenROAD flow on each unit through its block in `syn/blocks/` (`UNIT=gq_fup` for one), checked by `syn/check_pnr.py` for routed nets, router DRC and setup and hold slack at WC and BC (not in CI). |
| `make synth-gl` | The synthesized netlist in Icarus from unknown state, with one short test (not in CI). |

### Run time

Every stage runs on all cores, so the processor time (user and system, with
the z3 processes that `randomize()` starts counted) sets the run time on a
small machine. The figures below are processor times, taken on the
eight-core machine here while other jobs loaded it.

| Item | Before these changes | Now | Measured with |
| --- | --- | --- | --- |
| Five harnesses without coverage | 1,460 s in `make test`, and all five again with coverage in `make coverage` | built once, with coverage, in `make test` | `make sim` |
| `gq_tb_single` with coverage | built in `make coverage` only | 470 s | `make sim` |
| `acc_nominal` | about 450 s (151 s simulator, about 300 s z3) | 242 s, with coverage, of which about 40 s z3 | its line of `make test` run alone |
| `acc_offset` | not measured alone | 238 s, with coverage | its line of `make test` run alone |
| `make coverage` | every test run a second time | a merge of the data files of `make test` | `make coverage` |

Both accuracy tests pass with the new draws and keep the peak errors given
under Measured results. The z3 time of the old run was read from the process
list while it ran.

Once the first row of a harness has run, a mutant copy compiles only the
generated C++ files that its mutation changes. For rows M01, M10 and M15
Verilator writes 271 files for `gq_tb_single`, and only two, one and one of
them differ from those of the original (compared with `cmp`). Rows M20 and
M23 change a generated header, and with it every file, because each one
includes the headers of the whole design, so their copies build from
scratch.

## Place and route

The whole core synthesizes to about 282,000 cells, more than one machine can
route, so `make pnr` lays out each unit alone. Every unit has a thin block in
`syn/blocks/` (for example `gq_fup_blk`) that instantiates the unit's
interfaces and brings every interface signal out as a port. The top and every
block share one configuration (`syn/config.mk`) and one constraint file
(`syn/constraints.sdc`), with the 600 MHz clock and the same port budgets on
every port.

The check fails unless every signal net is routed, the detailed router
reports no DRC violation, and setup and hold slack are not negative at WC and
BC. A missing or unreadable report also fails it. A unit that is too large to
route whole is laid out at a reduced size by setting `GQ_PARAMS_<unit>` in
`syn/config.mk` (for example `ENTRIES 16` for the match store). Each layout
uses up to four cores, set by `GQ_MAX_CORES`.

| Unit | Size | Cells | Area | Setup WNS WC / BC | Hold WNS WC / BC | DRC | Run time, peak memory | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gq_fup | full | 21,937 and 4 RAM macros | 4,059 um² | 328 / 768 ps | 52 / 0.1 ps | 0 | 141 min, 7.8 GB | `make pnr UNIT=gq_fup` |

The other six units have not been laid out yet. The gq_fup layout was made
before this version's area and epoch changes, which left the gq_fup RTL as it
was.

## Measured results

| Quantity | Target | Measured | Make target |
| --- | --- | --- | --- |
| Timestamp error against the continuous-time PHY model, 100,000 frames each way | < 50 ps peak | ingress 0.013 ps, egress 0.018 ps (`acc_nominal`); 0.009 ps and 0.030 ps with the increment 61 ppm off (`acc_offset`) | `make test` |
| Locked time error against a grandmaster, 20 us Syncs | < 2 ns peak | 0.037 ns (+100 ppm, 1 s off), 0.030 ns (+100 ppm, 10 us off), 0.036 ns (-100 ppm, 1 s off), 0.016 ns (-100 ppm, 10 us off) | `make test` (`lock_*`) |
| Servo against a float64 Kalman filter, 4,096 updates | 0.1 ns, 0.01 ppb | worst 0.000015 ns and 0.000040 ppb over the servo unit tests, at Sync intervals from 20 us to 1 s | `make test` (`servo_*`) |
| Servo acquisition from reset, +-100 ppm and 1 s off, 20 us, 62.5 ms and 1 s Syncs | at most one step, locked from the fifth Sync (specification) | one step, no rejected sample, locked from Sync 5 in every case, 0.20 to 0.59 ns peak after lock | `make test` (`servo_acquire_*`) |
| RTL line and branch coverage of the passing tests | >= 90% | 99.9% of lines (2,614 of 2,617), 99.4% of branches (686 of 690), 141 of 141 cover points | `make coverage` |
| Formal runs | every run passes | 19 of 19 pass: 17 proved by k-induction, 2 bounded to 8 cycles (see known issues), 276 s of processor time in all | `make formal` |
| Planted test bugs, all 30 rows | every row killed, proved equivalent or one of two waivers | 24 killed, 4 proved equivalent (M14, M18, M19, M26), 2 waived (M03, M04) | `make mutants` |
| Cells and area after synthesis, before the area changes of this version | none given | 281,929 cells, 45,434 um², 18 RAM macros | `make synth` |
| Worst setup slack at 600 MHz, slow corner, before placement, before the area changes | >= 0 | 240 ps (servo), every unit path group positive | `make synth` |
| Synthesized netlist from unknown state in Icarus, before the area changes | controls known after reset, one test passes | passes | `make synth-gl` |

The per-unit table of `make synth` was taken before the area changes of this
version, except the gq_tx row, which was measured after them. Each unit is
synthesized alone through its block, and the area includes the RAM macros.
version, except for the gq_servo row. Each unit is synthesized alone through
its block. The gq_servo row was measured with the same step of `make synth`
after the servo's registers moved into a RAM macro and its multiplier was
rebuilt. The same step gave 44,990 cells, 5,590 flops and 5,807 um² before.

| Unit | Cells | Flops | Area | RAM macros |
| --- | --- | --- | --- | --- |
| gq_fup | 19,869 | 3,725 | 3,840 um² | 4 |
| gq_servo | 28,112 | 3,591 | 3,996 um² | 1 |
| gq_tod | 17,985 | 4,530 | 2,949 um² | 0 |
| gq_rx | 19,049 | 4,793 | 4,700 um² | 7 |
| gq_tx | 30,816 | 6,893 | 5,687 um² | 4 |
| gq_match | 99,754 | 18,650 | 15,094 um² | 3 |
| gq_regs | 51,245 | 8,902 | 7,927 um² | 4 |

The match store was synthesized alone again before and after it moved its
request payloads and the keys of its age-out records into RAM, with the unit
step that `make synth` runs (the flow's `synth` target with
`GQ_UNIT=gq_match`). The first row includes the earlier narrowing of its
pipeline, so it differs from the table above.

| gq_match | Cells | Flops | Area | RAM macros |
| --- | --- | --- | --- | --- |
| before the payload buffers | 98,959 | 18,152 | 14,879 um² | 3 |
| with the payload buffers and key copy | 69,159 | 14,616 | 13,210 um² | 11 |
The registers unit was synthesized again alone after the area changes, with
the same command that `make synth` runs for each unit. The event queue's
source buffers became shift registers, and the counters take increments only
from the units that own them. The register map and every timing of the
specification are unchanged.

| gq_regs | Cells | Flops | Area | RAM macros |
| --- | --- | --- | --- | --- |
| after the other area changes | 38,000 | 6,494 | 6,156 um² | 4 |
| after the source buffer and counter changes | 29,388 | 6,173 | 5,489 um² | 4 |

OpenSTA on that netlist, with `syn/constraints.sdc` and resets untimed as in
`make synth`, gives a worst setup slack of 321 ps at WC before placement, on
a path from the servo state port through the read multiplexer to `prdata`.

## Known issues

Tests that fail are listed in `dv/tests/known_issues.txt`. `make test` runs
them, reports them as known, and does not fail on them. The list is empty in
this version.

- Release: this version is not a release. Only gq_fup has been laid out, and
  `make synth` and `make synth-gl` were not run again after the area changes
  below, so the synthesis figures above describe the design before them,
  except the gq_match table.
- Area: the request and record storage was narrowed to the fields its
  readers use. The egress path, the event queue's source buffers, the time
  counter's master path and the match store pipeline were narrowed, and the rx
  output buffer moved its frame sideband into a 32-entry frame FIFO, so its
  beat RAM fits five RAM macros instead of seven. The rx frame FIFO holds
  about 3,000 flop bits, more than the two macros it replaces, and the match
  store's CAM keys and request FIFOs, the largest flop storage left, are
  unchanged in size. The egress rewrite pipe keeps its beats in four RAM
  macros, and only frames of two beats or more queue their timestamp, key
  and computed fields. The egress parser, shared in design with the ingress
  path, is now about a third of gq_tx. Only the gq_tx figures of these
  changes have been measured, with the unit synthesis of `make synth`.
- Layout: gq_servo, gq_tod, gq_rx and gq_tx have not been laid out yet.
  gq_tx now synthesizes to about 31,000 cells and can be laid out whole.
  gq_match (about 100,000 cells) and gq_regs (about 51,000 cells before the
  area changes) need reduced sizes or more memory than the 24 GB of the
  machine here, and gq_regs has no size parameter yet.
  (match store)   about 3,000 flop bits, more than the two macros it replaces. The match
  store's ingress and egress FIFOs hold only the operation, key and valid
  bit of each request, and its payloads and age-out keys sit in RAM (see the
  gq_match table above). Its CAM keys, the largest flop storage left, keep
  all 106 bits in flops. Every request compares its whole key with every
  entry, and all 64 entries can hold different port identities (Delay_Req
  from 64 ports), so a narrower tag or a shared table of port identities
  would either save nothing in the worst case or need a search of a RAM.
  The other figures of these changes have not been measured with
  `make synth`.
  counter's master path and the match store pipeline were narrowed. The
  match store's CAM keys and request FIFOs, the largest flop storage left,
  are unchanged in size. The figures of these changes have not been measured
  with `make synth`, except for gq_rx: its output buffer keeps `tkeep` as a
  last-byte index and carries all but 4 sideband bits of a frame in a
  six-macro beat RAM, and the unit alone synthesizes to 18,956 cells, 4,573
  flops, 4,405 um² and 6 RAM macros (design review, R3-4).
  unchanged in size. The figures of these changes have not been measured
  with `make synth`. The servo keeps its 32 registers in one
  `fakeregfile_128x64` macro, the smallest one-read one-write macro that the
  RAM wrapper maps, so 96 of its 128 words are unused. Its measurement queue
  (4 entries of 259 bits) and the readback registers stay in flops.
- Layout: gq_servo, gq_tod and gq_rx have not been laid out yet. gq_match
  (about 69,000 cells), gq_tx and gq_regs (about 55,000 and 51,000 cells
  before the area changes) need reduced sizes or more memory than the 24 GB
  of the machine here, and gq_tx and gq_regs have no size parameter yet.
  unchanged in size. The figures of these changes have not been measured
  with `make synth`.
- Layout: gq_servo, gq_tod, gq_rx and gq_regs have not been laid out yet.
  gq_regs now synthesizes to about 29,400 cells and is meant to be laid out
  whole. gq_match (about 100,000 cells) and gq_tx (about 55,000 cells before
  the area changes) need reduced sizes or more memory than the 24 GB of the
  machine here, and gq_tx has no size parameter yet.
- Set-time epoch: after a reset of the driver, software must copy
  `TIME_STATE.epoch` of an instance with valid time into `SET_SEC_HI[19:16]`
  before the set-time that restarts the bus. Without that copy, the change of
  time can keep the old epoch. No bus field can carry the chip epoch to an
  instance while no instance drives (see the design review, R3-1).
- Servo acquisition assumes a Delay exchange between every two Syncs. With a
  Delay every N Syncs, up to N - 1 Syncs after the first frequency estimate
  are discarded before the one step. A start offset of about 1 s or more can
  add a forced step when the seconds of a Sync are two apart.
- Formal: the match store's entry, slot and output properties are proved by
  k-induction at 4 entries, with the engine using 4 of its 16 slots. The
  order of requests through its FIFOs and pipeline is checked only for 8
  cycles from reset, because two attempts at an induction did not close, and
  the 64-entry store only for 8 cycles and only for its entry properties.
  Every other property is proved by k-induction. The M26 equivalence proof
  runs on the match block at 4 entries.
- The egress path stores `tkeep` as a last-byte index, so `tx_in` must keep
  the `tkeep` rule of the specification (all ones except on the last beat,
  contiguous from bit 0 there). `gq_tx_chk` checks it.
- Run time: the check command has not been timed end to end since the
  changes described under Run time, on eight cores or on two, so the time of
  each stage after them is not known. Before them `.ci/run` took 3,015 s on
  eight cores here, of which `make mutants` and `make coverage` took about 18
  minutes each. The coverage and mutant figures under Measured results were
  taken before these changes.
- Both paths store `tkeep` as a last-byte index, so `rx_in` and `tx_in` must
  keep the `tkeep` rule of the specification (all ones except on the last
  beat, contiguous from bit 0 there). `gq_rx_chk` and `gq_tx_chk` check it.
- The accuracy tests (`acc_*`) draw every burst with `randomize()` and take
  several minutes each, far longer than before. The whole check command took
  56 minutes on eight cores here, of which `make mutants` and
  `make coverage` took about 18 minutes each, and it has not been timed on
  two cores.
