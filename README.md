# Dunkery-ZS

Dunkery-ZS is the zero-suppression and readout subsystem of a calorimeter front-end ASIC in
ASAP7. It takes 14-bit samples of 128 physics channels and 4 shadow channels at 40 MHz,
tracks each channel's pedestal, restores the baseline, finds hits, keeps every hit with its
tower neighbours over plus or minus one crossing, holds 512 crossings of trigger latency and
sends triggered events as CRC-protected frames on a 32-bit valid/ready link. Twelve lanes, each
time-sharing 11 channel slots, run on one 440 MHz clock. Configuration arrives over APB4 and is
triplicated with scrubbing.

```
 adc_sample ──► input capture ──► lane x12 ───────────────► latency buffer ──► event builder
 adc_strobe      (slot mux,        (pole-zero filter,         (3 words per        │
 fast commands    masks, flags)     pedestal, hit finder,      crossing, SECDED,   ▼
      │                             history, packer)           2048x72 per lane) derandomizer
      ▼                               │        ▲                                   │
 phase lock ─► trigger and timing     ▼        │ keep, gate                        ▼
               (BCID, accept queue) neighbour keep ◄─► edge_left/right_in/out   link framer
                                      (spatial OR, S history)                 (CRC-32, skid)
 APB4 ──► apb regs ──► cfg regs (staged, TMR, commit, counters) ──► lane banks    │
                            │          ▲ verdicts                                 ▼
                            ▼          │                          link_data/valid/last/ready
                       shadow self-test ──► shadow slots of the last four lanes
                       (schedule, shapes,   (hit, keep and pedestal taps back)
                        verdict)
```

## Features

- 128 physics and 4 shadow channels of 14 bits, 12 lanes of 11 slots, one slot per cycle per
  lane, never stalled.
- Pole-zero tail cancellation with 16-bit coefficients and clamped guard bits; pedestal
  tracking with weight 2^-k (k = 4 to 12), a carried remainder and a noise estimate;
  acquisition after reset, unmask and ungating.
- Thresholds in counts or noise units, local-peak and time-over-threshold qualification.
- Neighbour keep through a programmable map of 4 or 8 entries per channel across lanes and
  across the two adjacent chips, with fixed keep and gate delays.
- 512 crossings of latency in SECDED-protected single-port macros, 16 outstanding triggers,
  overlapping windows of 1 to 8 samples, truncation instead of stalls.
- Frames with header, bitmap, flag section, packed samples, status and Ethernet CRC-32.
- APB4 register file with staged registers committed at an orbit boundary, triplicated active
  copies, scrubbing, SEU and trigger counters.
- Shadow self-test: four stored pulse shapes replayed through the four shadow slots on a
  programmed schedule, with their hit bits, keep bits and pedestal checked against stored
  expected results, mismatch counters, `alarm` and a frame status bit. Shadow slots never reach
  a physics result.
- Clock gates on every configuration table copy, the monitor counters, the capture register,
  the tracker's update stages, the histories, the neighbour keep, the buffer control, the
  derandomizer, the framer and each latency-buffer memory, each opened only on its events.

The ports and registers are specified in the interface specification (`doc/interface.rst`),
the unit boundaries and internal timing in the microarchitecture notes
(`doc/microarchitecture.rst`), the review of the plan in the design review
(`doc/design_review.rst`) and the tests in the test plan (`doc/test_plan.rst`). Formal proofs
are described in `formal/README.rst` and the deliberate test faults in `dv/mutants/README.rst`.
The C register header is `sw/dky_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `dky_rtl.f` (synthesis list), `dky_sim.f` (with memory models and checkers), and the shipped builds `build_default.f`, `build_min.f` and `build_c100.f` |
| `rtl/wrappers/` | RAM, clock gate, reset synchroniser, TMR register, SECDED, CRC-32 step, FIFO |
| `rtl/checkers/` | bound checker modules with concurrent assertions |
| `dv/` | C++ harness, reference model, top-level tests, unit testbenches |
| `doc/` | specification and design notes |
| `sw/` | register header |
| `syn/` | constraints and the layout flow configuration |
| `formal/` | formal proof wrappers and their configurations |
| `tools/` | tool commands, versions and which tool runs each step |

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make formal & make lint elab test coverage mutants
```

The proofs run beside the other targets, each task on one core, and the run fails when either
command fails.

`make lint` runs Verilator `-Wall` and slang on the three shipped builds: the default build,
the minimum build (32 channels, 4 neighbours, 128 crossings of latency) and the partial build
(100 channels, 8 neighbours, 256 crossings, with unused slots between the physics and shadow
slots). `make elab` runs the synthesis tool's lint on the same builds and refuses latches
outside the clock gate, loops, and undriven or multiply driven nets. `make test` runs the unit
testbenches under `dv/unit/` and the top-level tests of `dv/tests/tests.list` in the simulator,
with assertions on and a random initial state. It ends with a line `test: N passed, N failed`;
the tests that fail for a listed reason are counted apart and named in
`dv/tests/known_issues.list`. `make coverage` runs the same suite in plain Verilator, the
second simulator, with line, branch and cover-point coverage, and fails below 90% of lines or
branches or on a cover point of the test plan that no run hits. `make formal` runs the proofs
of `formal/`, and `make mutants` the deliberate test faults of `dv/mutants/mutants.tsv` with
the equivalence proofs named there.

Outside CI:

| Target | What it runs |
|---|---|
| `make test-plain` | the suite on the binaries of `make coverage`, without the coverage summary |
| `make long` | `dv/tests/long.list`: random configurations on seeds 21 to 60 of each build and the throughput run over more than 1,000 triggers |
| `make synth` | synthesis of the default build, with cells, flops and area by unit |
| `make power` | power of the synthesized netlist with the activity of the two runs of `dv/tests/power.list` |
| `make netlist-test` | the synthesized netlist of `make synth` in the simulator: `e2e_basic` on seed 1 against the model, and the reset bench `dv/netlist/dky_netlist_reset_tb.sv` in four states from an unknown start (test plan, section "Netlist tests") |
| `make pnr UNIT=NAME` | synthesis and layout of one unit to a routed design, its timing at the WC and BC corners, the equivalence check of the routed netlist against the unit's RTL, and its row of the layout table |
| `make pnr-all` | `make pnr` for every unit of `PNR_UNITS`, then the whole table |
| `make pnr-power` | power of every routed unit with the activity of each of its instances in the same two runs, by unit and in total |

The tools behind each step are listed in `tools/README.rst`.

## Measured results

Only what was measured is listed, with the target or test that measured it. The simulation
figures come from `make test` (the test named in the last column); the synthesis figures from
`make synth` (default build, ASAP7 slow corner, 2272 ps clock, no layout). The simulation,
coverage, formal and mutant figures are from one run of `.ci/run` on the final RTL and tests,
and the long runs from `make long` on the same RTL. The synthesis and synthesized-netlist figures
(size, slack, `make power`, `make netlist-test`) were made on the RTL before the accept queue's
clock gate and the realignment changes. The layout tables name the RTL of each row.

| Figure | Result | Requirement | Measured by |
|---|---|---|---|
| Pedestal error, 1.2 counts RMS noise, slow drift, k = 4 / 8 / 12 | 0.222 / 0.054 / 0.016 counts RMS | at most 0.3 | `pedestal` unit test |
| Pedestal error, 1.2 counts RMS noise, fast drift (a sine of 1.5 counts amplitude and 20,000 crossings period), k = 4 / 8 / 12 | 0.220 / 0.101 / 0.935 counts RMS | at most 0.3 | `ped_accuracy` |
| Pedestal bias at 20% occupancy | 0.068 counts | under 0.2 | `ped_accuracy` |
| Filter output within one count of the double-precision model and of `scipy.signal.lfilter` | 100% of 219,560 samples | 99.9% | `pz_filter` unit test |
| Charge of clusters with a seed over threshold that appears in the output, 20% occupancy | 100% | at least 99.5% | `retention_volume` |
| Output volume against unsuppressed (keep-all) readout, 20% occupancy | 27.7% | at most 35% | `retention_volume` |
| Truncated events, Poisson triggers at 1 MHz, 30% kept occupancy, ready on 8 of 11 cycles | 0; peak derandomizer fill 94 items of 256 | none truncated | `throughput` |
| The same over 1,049 frames | 0 truncated in the measured window, peak derandomizer fill 123 items; the run's first frames, before its counters are cleared, are not counted and 21 of them were truncated | none truncated | `throughput_long` in `make long` |
| Random configurations checked against the model | 60 of 60 runs in `make test` (seeds 1 to 20 of the default, minimum and partial builds) and 120 of 120 in `make long` (seeds 21 to 60 of each build); `make long` gave 126 passed and 0 failed with the listed `pedestal_k12` unit run failing as listed | at least 20 seeds a build | `random_config` |
| Line and branch coverage of the RTL, every unit and top-level run of the four builds in plain Verilator (165 passed, 0 failed, the 2 listed known issues failing as listed, as in `make test`), checkers, macro models and the listed constant functions left out | 99.6% of lines (2,688 of 2,698), 98.3% of branches (767 of 780), by unit and by reason in the test plan | 90% each | `make coverage` |
| Cover points of the test plan, counted from the coverage data | 38 of 38 hit | every point hit or listed with its reason | `make coverage` |
| Power, 20%-occupancy traffic with Poisson triggers at 1 MHz and ready on 8 of 11 cycles, 2,200 crossings | 44.6 mW (lanes 21.4, latency-buffer macros 12.0, channel banks 2.6, derandomizer macros 2.4, input capture 1.5); synthesized netlist at the slow corner with ideal clocks, so no clock tree and no wires from layout; 197,646 of 922,748 nets annotated from the run (every flop output but one, every clock gate output, macro read port and input), the rest propagated | at most 120 mW, routed | `make power` |
| Power, PEDESTAL mode with no triggers over the same traffic | 33.1 mW (lanes 21.3, latency-buffer macros 3.1 of leakage, channel banks 2.6), 74.2% of the run above; the two runs were reported in two sessions side by side, each with `make power` on a list of one run, and the ratio taken from their totals | at most 45% of the run figure | `make power` |
| Routed power, 20%-occupancy run, every routed unit and instance, slow corner, clock trees of the units | 68.459 mW (9.550 mW of it clock trees); 79.106 mW with the estimated top-level wiring and clock | at most 120 mW | `make pnr-power` |
| Routed power, PEDESTAL mode | 55.648 mW, 81.3% of the run above (82.9% with the estimates) | at most 45% of the run figure | `make pnr-power` |
| Synthesized netlist, `e2e_basic` seed 1 against the model, random start state | pass: 224 frames and the counters and lane values checked, 118,710 cycles, no error; netlist of 904,159 cells | passes one top-level test | `make netlist-test` |
| Synthesized netlist from an unknown start, reset held 8 cycles, then 220 cycles of strobes | pass: reset outputs zero and known from before the first clock edge to the release, a read of `ID` in reset not answered and one in the first cycle after it answered with the specified value, every control output known | every control output known after reset; `apb_pready` and `link_valid` low in reset | `make netlist-test` |
| Cells, registers, area | 903,736 cells, 193,616 flops and latches, 834 clock gates, 226,168 um2 (36 macros); by unit below | | `make synth` |
| Worst setup slack in the synthesized netlist's timing check | +29.1 ps, no failing end | 0 or more | `make synth` |
| Formal proofs (FIFO order and no loss, a tracked accept from its decision to its pop with its fields, the builder's descriptor order, one frame done for each descriptor the link framer takes, in order, TMR vote and scrub, SECDED single and double errors) | 11 of 11 tasks proved, unbounded or exhaustive: the accept queue at depths 2, 4 and 16, the descriptor queue at event-queue depths 2 and 4, the FIFO at 4 and 16, the link framer at 32 and 128 channels, TMR and SECDED. `make formal` alone took 91 s of processor time and 1 minute 54 s of wall time with `JOBS=2` on a machine shared with other builds; the longest task took 39 s of processor time | all | `make formal` |
| Deliberate one-line faults (mutants) | 30 rows: 26 killed and 4 proved equivalent, none waived, with every named test passing unmodified; 534 s in CI | all but two, each waived with a reason | `make mutants` |

### Power by unit

Power of each unit from `make power` in the two runs above (synthesized netlist, slow corner, ideal clocks).
"Other" is the top level's own cells and nets.

| Unit | 20%-occupancy run (mW) | PEDESTAL mode (mW) |
|---|---|---|
| channel bank | 2.566 | 2.566 |
| configuration | 0.156 | 0.156 |
| derandomizer | 0.162 | 0.055 |
| derandomizer, macros | 2.434 | 1.547 |
| event builder | 0.232 | 0.058 |
| input capture | 1.490 | 1.491 |
| lane | 21.426 | 21.348 |
| latency buffer | 0.738 | 0.090 |
| latency buffer, macros | 11.971 | 3.094 |
| link framer | 0.749 | 0.022 |
| neighbour keep | 0.627 | 0.616 |
| other | 1.040 | 1.033 |
| self-test | 0.012 | 0.012 |
| trigger and timing | 1.034 | 1.046 |
| total | 44.627 | 33.130 |

### Routed power by unit

Power of the routed units from `make pnr-power`, with the activity of the two runs above on the
final RTL (`6c4276b`). Each unit's routed netlist is read with its parasitics at the slow corner,
its own clock tree included, and its power is reported once for every instance of the unit in the
top, with that instance's activity from each run. Rows are summed over the instances. The clock
tree columns are OpenSTA's clock group of each unit: the buffers before a clock gate switch with
the clock, and those behind a gate with the activity propagated from the gate output. The last
column is the last RTL commit of the unit's layout run. The units laid out from `545056c` have
the same RTL files in both commits. The lane's units were laid out for lane 0, and each lane's
activity is mapped onto that layout (in the default build the lanes differ only in constants).
The walker and packer are counted in the link framer and the builder lanes in the event builder.

| Unit | Instances | 20%-occupancy run (mW) | of it clock tree | PEDESTAL mode (mW) | of it clock tree | Layout RTL |
|---|---|---|---|---|---|---|
| phase lock | 1 | 0.012 | 0.002 | 0.012 | 0.002 | `545056c` |
| trigger timing | 1 | 0.529 | 0.154 | 0.524 | 0.152 | `545056c` |
| APB block | 1 | 0.031 | 0.008 | 0.031 | 0.008 | `545056c` |
| configuration registers with their submodules | 1 | 0.225 | 0.078 | 0.224 | 0.078 | `545056c` |
| input capture | 1 | 2.510 | 0.301 | 2.509 | 0.301 | `545056c` |
| lane, own logic | 12 | 3.828 | 0.669 | 3.791 | 0.669 | `6c4276b` |
| lane, channel bank | 12 | 3.596 | 0.703 | 3.596 | 0.703 | `6c4276b` |
| lane, pole-zero filter | 12 | 14.116 | 2.613 | 14.113 | 2.613 | `545056c` |
| lane, pedestal tracker | 12 | 9.557 | 1.589 | 9.648 | 1.601 | `6c4276b` |
| lane, hit finder | 12 | 6.727 | 1.253 | 6.729 | 1.253 | `545056c` |
| lane, history | 12 | 8.164 | 1.368 | 7.898 | 1.304 | `6c4276b` |
| neighbour keep | 1 | 1.456 | 0.092 | 1.444 | 0.089 | `6c4276b` |
| self-test | 1 | 0.022 | 0.006 | 0.022 | 0.006 | `545056c` |
| latency buffer with macros | 1 | 13.676 | 0.441 | 3.344 | 0.137 | `545056c` |
| event builder with its lanes | 1 | 0.540 | 0.134 | 0.067 | 0.003 | `545056c` |
| derandomizer with macros | 1 | 2.714 | 0.098 | 1.678 | 0.051 | `545056c` |
| link framer with walker and packer | 1 | 0.757 | 0.042 | 0.016 | 0.001 | `545056c` |
| sum of the routed instances | | 68.459 | 9.550 | 55.648 | 8.970 | |

Over the routed instances the PEDESTAL-mode run draws 81.3% of the 20%-occupancy run, against
at most 45% (see the known issues). Every written pin of every instance was annotated. In the
event builder the layout removed 8 flops that the register record keeps, `pileup_q[10]` and
`saturated_q[10]` of builder lanes 8 to 11 (the shadow slots): each feeds only its own next state,
so the synthesized netlist has no path from it to an output, and the layout's floorplan step
deleted them with their 8 gates (16 cells, as its log counts). They are named in the event
builder's mapping reports and draw no power.

The sum leaves out the top level's own cells (the reset synchroniser and the logic that synthesis
keeps at the top) and the wiring and clock tree between units, which are estimates. From the
routed units' own wires (0.157 fF/um, 547,525 um2 of dies) we take each input bit of every instance as
one net half the side of a square holding every die long (370 um). That gives 9.807 mW of top-level
wiring in the 20%-occupancy run (1,938 input toggles a cycle) and 9.054 mW in PEDESTAL mode (1,789 toggles).
The clock between units, one such branch for each of the 83 instances, gives 0.840 mW of wire,
buffers not counted. With these estimates the runs come to 79.106 mW and 65.542 mW (82.9%), against at
most 120 mW for the 20%-occupancy run.

### Size by unit

Flops, cells and area of each unit from `make synth` (`units.txt`), summed over its copies;
the lane units have twelve copies.

| Unit | Copies | Flops | Cells | Area (um2) |
|---|---|---|---|---|
| `top` | 1 | 0 | 14,949 | 1,077 |
| `u_apb_regs` | 1 | 52 | 110 | 26 |
| `u_cfg_regs` | 1 | 97 | 8,257 | 835 |
| `u_cfg_regs.u_commit_ctrl` | 1 | 7 | 26 | 5 |
| `u_cfg_regs.u_global` | 1 | 1,072 | 4,378 | 703 |
| `u_cfg_regs.u_monitor` | 1 | 549 | 2,902 | 430 |
| `u_cfg_regs.u_selftest` | 1 | 4,482 | 17,449 | 2,853 |
| `u_derandomizer` | 1 | 9,537 | 24,053 | 8,540 |
| `u_event_builder` | 1 | 7,466 | 30,335 | 4,437 |
| `u_input_capture` | 1 | 4,868 | 17,989 | 3,098 |
| `u_lane` | 12 | 3,387 | 55,215 | 6,436 |
| `u_lane.u_channel_bank` | 12 | 73,453 | 357,670 | 55,808 |
| `u_lane.u_hit_finder` | 12 | 7,536 | 34,953 | 5,496 |
| `u_lane.u_lane_history` | 12 | 44,268 | 147,538 | 25,760 |
| `u_lane.u_pedestal_tracker` | 12 | 14,652 | 61,912 | 10,302 |
| `u_lane.u_pz_filter` | 12 | 15,396 | 79,020 | 12,921 |
| `u_latency_buffer` | 1 | 1,860 | 10,894 | 82,093 |
| `u_link_framer` | 1 | 566 | 6,169 | 925 |
| `u_link_framer.u_packer` | 1 | 218 | 3,103 | 441 |
| `u_link_framer.u_walker` | 1 | 186 | 2,047 | 243 |
| `u_neighbor_keep` | 1 | 1,363 | 16,505 | 2,289 |
| `u_phase_lock` | 1 | 12 | 33 | 7 |
| `u_reset_sync` | 1 | 2 | 3 | 1 |
| `u_self_test` | 1 | 224 | 1,854 | 277 |
| `u_trigger_timing` | 1 | 2,363 | 6,372 | 1,164 |
| total | | 193,616 | 903,736 | 226,168 |

### Layout by unit

The default build is about 900,000 cells, so the layout runs unit by unit from one flow
configuration (`syn/config.mk`) and one SDC (`syn/unit.sdc`), with the unit chosen by `UNIT`.
Each unit is synthesized alone, with the libraries and dont-use list of `make synth`, and then
placed, routed and timed at 2272 ps. The SDC gives every unit port a maximum and a minimum
delay by port class, named after the unit that drives or loads the port, with the reason for
each class. The reset is timed from clock tree synthesis on. Units with macros have their
floorplan settings in `syn/units/`.

We laid out every unit type outside the lane at the default parameters (128 channels,
8 neighbours, 512 crossings of latency). No unit outside the lane is over 40,000 cells in its
synthesized netlist, so none is split or reduced. The link framer was laid out whole, and its
walker and packer also on their own. The configuration units (global registers, commit control,
self-test configuration, staged copy, monitor) were laid out one by one. The configuration
registers as a whole (`dky_cfg_regs`, with its own decode and readback logic) were not laid out
(see the known issues). The event builder was laid out whole and its per-lane part also on its own. The
lane's units are in the second table below.

The table below is printed by `make pnr-report` from the reports of `make pnr UNIT=NAME` for
each unit.

| unit | cells | macros | area (um2) | util. (%) | setup WC | hold WC | setup BC | hold BC | unrouted | DRC | slew/cap | gates / worst slew (ps) | power (mW) | equivalence | closed |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `dky_phase_lock` | 151 | 0 | 14 | 73.7 | 40.0 | 41.1 | 239.2 | 6.1 | 0 | 0 | 0 | 0 / 0 | 0.024 | pass | yes |
| `dky_apb_regs` | 812 | 0 | 75 | 99.2 | 591.0 | 43.1 | 672.6 | 3.2 | 0 | 0 | 0 | 0 / 0 | 0.056 | pass | yes |
| `dky_commit_ctrl` | 132 | 0 | 11 | 67.1 | 161.2 | 38.1 | 296.4 | 1.5 | 0 | 0 | 0 | 0 / 0 | 0.011 | pass | yes |
| `dky_cfg_staged` | 415 | 0 | 40 | 79.3 | 1068.7 | 18.6 | 1200.2 | 4.2 | 0 | 0 | 0 | 0 / 0 | 0.036 | pass | yes |
| `dky_link_walker` | 2669 | 0 | 283 | 50.0 | 765.3 | 31.0 | 1058.7 | 7.1 | 0 | 0 | 0 | 0 / 0 | 0.545 | pass | yes |
| `dky_link_packer` | 1868 | 0 | 238 | 49.1 | 743.9 | 44.4 | 1044.1 | 5.7 | 0 | 0 | 0 | 0 / 0 | 4.997 | pass | yes |
| `dky_self_test` | 4093 | 0 | 445 | 64.3 | 410.8 | 44.9 | 641.6 | 7.1 | 0 | 0 | 0 | 1 / 22 | 0.097 | pass | yes |
| `dky_monitor` | 4861 | 0 | 571 | 52.4 | 463.8 | 30.1 | 913.8 | 5.8 | 0 | 0 | 0 | 21 / 31 | 0.495 | pass | yes |
| `dky_cfg_global` | 9134 | 0 | 1087 | 51.9 | 176.5 | 44.5 | 480.2 | 5.6 | 0 | 0 | 0 | 5 / 40 | 0.507 | pass | yes |
| `dky_cfg_selftest` | 37674 | 0 | 4534 | 51.6 | 51.1 | 69.3 | 423.6 | 5.5 | 0 | 0 | 0 | 5 / 30 | 1.847 | pass | yes |
| `dky_trigger_timing` | 14600 | 0 | 1776 | 53.7 | 149.3 | 66.7 | 530.6 | 4.3 | 0 | 0 | 0 | 1 / 24 | 1.473 | pass | yes |
| `dky_link_framer` | 12326 | 0 | 1353 | 60.5 | 107.6 | 65.0 | 268.5 | 5.3 | 0 | 0 | 0 | 1 / 19 | 6.785 | pass | yes |
| `dky_event_builder_lane` | 3816 | 0 | 441 | 54.4 | 275.2 | 47.3 | 343.6 | 5.4 | 0 | 0 | 0 | 0 / 0 | 0.548 | pass | yes |
| `dky_event_builder` | 51048 | 0 | 6150 | 56.9 | 130.6 | 68.7 | 279.3 | 4.6 | 0 | 0 | 0 | 1 / 22 | 4.893 | pass | yes |
| `dky_input_capture` | 51070 | 0 | 6044 | 76.0 | 73.5 | 69.5 | 245.4 | 4.3 | 0 | 0 | 0 | 133 / 28 | 2.848 | pass | yes |
| `dky_neighbor_keep` | 22959 | 0 | 2675 | 47.3 | 482.0 | 44.9 | 754.7 | 7.2 | 0 | 0 | 0 | 14 / 31 | 0.841 | pass | yes |
| `dky_latency_buffer` | 53732 | 24 | 85743 | 51.8 | 91.4 | 64.1 | 798.6 | 7.0 | 0 | 0 | 0 | 15 / 62 | 12.428 | pass | yes |
| `dky_derandomizer` | 79944 | 12 | 13291 | 55.3 | 86.1 | -89.6 | 722.1 | -89.0 | 0 | 0 | 0 | 14 / 39 | 28.619 | pass | no |

- Cells are the standard cells of the routed unit, with taps and the buffers added by layout,
  without fillers. Utilization is that of the core.
- Slacks are in ps, from OpenSTA on the routed netlist with the extracted parasitics and
  propagated clocks. Slew/cap counts the nets over a slew or capacitance limit at either
  corner.
- Power is the WC-corner figure of OpenSTA with its default activity on every input, not the
  activity of a test run. It ranks the units and is not the routed power of the requirements.
- Equivalence is the check of the routed netlist against the unit's RTL. Only a pass counts.
- The trigger timing was laid out again with its accept queue behind a clock gate, and its row
  is from that run. The synthesized netlist before the gate missed setup by 117.6 ps with ideal
  clocks and wire loads, and its routed layout met it with 92.4 ps at WC.
- The input capture, latency buffer and event builder rows come from the RTL before the last
  changes of the realignment rules (see the known issues).

The lane's units were laid out one by one for lane 0. The lane's own logic was laid out with its
five units cut out of its netlist as ports (`syn/units/dky_lane.boxes`), and its routed netlist
was proved equal to the RTL with the units pasted back. The pedestal tracker and the lane's own
logic were laid out again after the realignment changes, and their rows are from that run. The
report of the other four lane units has no column for the clock-gate outputs.

| unit | cells | macros | area (um2) | util. (%) | setup WC | hold WC | setup BC | hold BC | unrouted | DRC | slew/cap | gates / worst slew (ps) | power (mW) | equivalence | closed |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `dky_lane` (own logic) | 5144 | 0 | 498 | 87.5 | 8.7 | 48.4 | 99.3 | 8.6 | 0 | 0 | 0 | 1 / 23 | 0.322 | pass | yes |
| `dky_channel_bank` | 43481 | 0 | 5686 | 48.2 | 782.2 | 76.0 | 1062.1 | 6.5 | 0 | 0 | 0 | not reported | 0.395 | pass | yes |
| `dky_pz_filter` | 9210 | 0 | 1229 | 47.1 | 674.2 | 61.4 | 780.0 | 2.0 | 0 | 0 | 0 | not reported | 0.884 | pass | yes |
| `dky_pedestal_tracker` | 8062 | 0 | 1084 | 48.9 | 76.6 | 50.5 | 247.9 | 7.2 | 0 | 0 | 0 | 12 / 23 | 0.562 | pass | yes |
| `dky_hit_finder` | 4459 | 0 | 572 | 48.6 | 56.5 | 54.6 | 243.5 | 5.7 | 0 | 0 | 0 | not reported | 0.427 | pass | yes |
| `dky_lane_history` | 23568 | 0 | 3106 | 52.8 | 33.8 | 54.5 | 298.9 | 6.9 | 0 | 0 | 0 | not reported | 0.909 | pass | yes |

Cells and area are those of one lane; the default build has twelve.

The synthesized netlists, before layout, have these sizes (`make pnr-synth UNIT=NAME`, slow
corner, ideal clocks):

| Unit | Cells | Flops | Area (um2) | Worst setup slack (ps) |
|---|---|---|---|---|
| `dky_phase_lock` | 55 | 12 | 8 | 123.8 |
| `dky_apb_regs` | 199 | 52 | 32 | 570.1 |
| `dky_commit_ctrl` | 56 | 7 | 7 | 206.2 |
| `dky_cfg_staged` | 133 | 33 | 21 | 947.7 |
| `dky_link_walker` | 1,881 | 186 | 229 | 447.0 |
| `dky_link_packer` | 1,263 | 221 | 197 | 545.6 |
| `dky_self_test` | 1,824 | 224 | 279 | 326.0 |
| `dky_monitor` | 2,969 | 586 | 440 | 223.1 |
| `dky_cfg_global` | 5,923 | 1,072 | 844 | 144.9 |
| `dky_cfg_selftest` | 25,040 | 4,482 | 3,520 | 159.6 |
| `dky_trigger_timing` | 8,672 | 2,362 | 1,328 | -117.6 |
| `dky_link_framer` | 6,256 | 970 | 897 | 57.6 |
| `dky_event_builder_lane` | 2,294 | 554 | 328 | 214.5 |
| `dky_event_builder` | 30,150 | 7,454 | 4,333 | 267.4 |
| `dky_input_capture` | 19,160 | 4,868 | 3,189 | 87.1 |
| `dky_neighbor_keep` | 17,292 | 1,363 | 2,270 | 137.9 |
| `dky_latency_buffer` | 11,050 | 1,860 | 82,085 | 542.5 |
| `dky_derandomizer` | 35,788 | 9,531 | 9,553 | 517.9 |

## Known issues

| Item | Reason |
|---|---|
| Pedestal accuracy at k = 12 under the fast drift | The bench drift in `ped_accuracy` is a sine of 1.5 counts amplitude and 20,000 crossings period. A 2^-12 average follows it with 0.84 counts RMS of steady error, and the measured window, two time constants after the switch from k = 8, adds 0.09 of unfinished settling (0.935 measured, 0.933 from the double-precision model on the same timeline). Listed tests: `pedestal_k12` (unit) and `ped_accuracy`. The slow-drift run meets the target at every k. |
| Power in PEDESTAL mode | After two rounds of RTL changes the PEDESTAL-mode run draws 33.1 mW, 74.2% of the 44.6 mW of the 20%-occupancy run, against at most 45% (`make power`). The first round gated every configuration copy and the idle back end; the second gated the clock of each latency-buffer memory, which took its macros from 28.4 mW to 0 in PEDESTAL mode and to 8.9 mW in the run. The lanes, channel banks, capture and neighbour OR run in PEDESTAL mode by the specification's run-mode table, and they alone draw about 26 mW, more than 45% of the run figure. The PEDESTAL figure is below 45% of the 120 mW target. |
| Routed power | `make pnr-power` reports 68.459 mW in the 20%-occupancy run and 55.648 mW in PEDESTAL mode over every instance of every routed unit on the final RTL, 81.3% against at most 45%. With the estimated top-level wiring and clock the runs come to 79.106 and 65.542 mW (82.9%). The miss has the reason given for the synthesized figure: the lanes, channel banks, capture and neighbour OR run in PEDESTAL mode by the specification's run-mode table, and the twelve lanes' units alone draw about the same in both runs. The top-level wiring, the clock between units and the top level's own cells are estimates or left out. |
| Routed units and the last RTL changes | The accept queue's clock gate, the realignment rules of the specification (capture, lane, pedestal tracker, latency buffer, trigger timing) and the cover points changed the RTL after most units were laid out. The trigger timing, the pedestal tracker and the lane's own logic were laid out again on the final RTL and closed (`make pnr`). The layout rows of the input capture and latency buffer, and every row of the routed power, come from the RTL before those changes; a second layout of the input capture was stopped to leave the machine to the CI run. The other units' RTL did not change, but for the builder's queue depth, now a parameter with the same default. |
| Derandomizer hold after layout | The routed derandomizer misses hold at two write-data pins of lane 10's memory (`wd_in[19]` by 89.6 ps and `wd_in[15]` by 55.7 ps at WC, 89.0 ps at BC, total -145 ps at WC). Every other end meets hold, setup meets with 86.1 ps at WC, and the routed netlist is proved equal to the RTL (`make pnr UNIT=dky_derandomizer`). A second run with 30 ps of hold margin (`HOLD_SLACK_MARGIN`) missed by more, 98.5 ps at WC and 94.5 ps at BC on the same memory, so the settings and figures are those of the first run. The next step is a register or a delay cell on those write-data bits in the RTL or a look at the macro's clock pin latency in the floorplan. The unit also grows from 35,788 synthesized cells to 79,944 with hold buffers. |
| Hold padding in the layout | The SDC's 50 ps clock uncertainty applies to hold as well as setup, and the top-level inputs have a minimum delay of 0 against a unit clock tree with its own latency, so the layout pads hold with buffers: 26,460 of the 51,070 cells of the routed input capture, 16,319 of the 51,048 of the event builder and 8,657 of the 37,674 of the self-test configuration (`make pnr`). The latency buffer, whose hold repair keeps 30 ps in hand, grows from 11,050 synthesized cells to 53,732. Their area and power include these buffers. A hold uncertainty of its own and minimum input delays that follow the clock tree latency were not tried. |
| Configuration registers as a whole | `dky_cfg_regs` with its submodules was not laid out: its run was stopped at global placement to keep to one large layout run at a time. Its submodules were laid out one by one, so its own decode, request and readback logic (about 8,300 cells in `make synth`) has no routed figure. |
| Lane layout | The lane units were laid out for lane 0 (`LANE_INDEX` 0). Every lane of the default build uses all 11 slots, so the other lanes differ only in constants. The lane's own logic was laid out with its five units cut out as ports (`syn/units/dky_lane.boxes`), and its slack is thin (11.0 ps of setup at WC, 1.1 ps of hold at BC). Hold at BC is between 1.1 and 6.9 ps in every lane unit (`make pnr`). |
| Port budgets of the units | The SDC classes a unit port by the unit that drives or loads it (0.15, 0.25, 0.4 or 0.6 of the period), written from the port names. The default classes (0.4 of the period in and out) are not complementary, so a combinational output feeding a combinational input of another unit can overrun the period between two unit runs. Inside the lane the routed arrival times were summed across the units, which left at least 590 ps. The units outside the lane were not checked that way, and no timing run of the whole chip exists. |
| Drive limits in the synthesis report | The synthesis report lists 4,722 nets over the slew limit, the worst being clock-gate outputs of the ideal clock network, and 16 nets of the latency buffer of up to 512 ps against 320 ps (`make synth`). In the routed units outside the lane no net is over a slew or capacitance limit at either corner, and the worst clock-gate output slew is 62 ps against 320 ps (`make pnr`, columns slew/cap and gates of the layout table). The flow's repair buffers those nets, so no RTL change was made for them. |
| A realignment and the pedestal | By the specification a realigning strobe at phase p does not make the pedestal updates prepared from that phase on (slots p + 6 to 10 of n - 8 and max(p - 5, 0) to 5 of n - 7), and at phase 1 or 2 the second of two close updates of slot 6 (and 7) is dropped rather than applied after the first, because the tracker reads its accumulator before the first update has written it. Windows that reach the cut crossing are never covered and ship as partial. These are rules of the design, tested by `phase_realign`, `realign_l1a` and `realign_acquire`. |
| Acquisition load cut by a realignment | When a realigning strobe cuts the update that would load an acquiring slot, the slot stays acquiring, with its hit bit forced to zero, until its next acquisition start (an unmask, an ungating or leaving OFF). The specification states this and `realign_acquire` checks it against the model, but a slot blinded until the next such event is a weakness to fix before a release. |
| Counter edges seen only inside | `counter_clear_edge` lands a `COUNTER_CLEAR` with the event in each of the last three cycles of the access for every counter whose event is seen at the ports. `TRUNCATED_EVENTS`, the ECC counters and `TMR_CORRECTED` have events that the ports do not show at a known cycle, so their edge rule is checked only by the monitor checker's assertions. |
| Frame-done chain | The frame done is an input of the trigger-timing proof, so that every pop gets exactly one frame done is assumed there. The builder, descriptor-queue FIFO and link framer proofs each prove their part of it. The wiring between these units, the lock step of the derandomizer's two descriptor FIFOs and that queue's clock gate are not proved, and are checked in simulation by `done_after_pop` and `outstanding_until_done`. Progress of the link framer within a bound was tried with abc pdr and left undecided after 20 minutes, so it is checked in simulation only. |
| Netlist tests | The bound checkers bind to RTL modules, which the flat netlist does not keep, so `make netlist-test` checks only the ports. It runs one traffic test (`e2e_basic`, seed 1) and one reset bench, in the simulator alone, because plain Verilator has no unknown values. A planted XOR-to-XNOR fault in the link framer's arithmetic of a netlist copy was not caught by `e2e_basic`. The netlist was synthesized from the RTL before the last changes. |
| Cover points | Only the 38 cover points of the test plan's list are counted. The other entries of the test plan's cover-point column are not yet written as cover points. |
| Time of CI | `.ci/run` on a clean clone took 42.3 minutes of wall time on this 8-core machine, with `make long` running beside it at the lowest priority, and 15,517 s of processor time. On a 2-core machine that is about 129 minutes, over the 120-minute limit. The coverage builds (about 2,800 s of processor time from an empty folder) and the simulator's builds of the same four harnesses are the largest parts. The proofs now take 91 s of processor time in all (`make formal`), where the BCID task of the accept-queue proof alone had taken 1,195 s of its 1,800 s limit and on a loaded machine stopped at that limit undecided. |
| Synthesis and power of the synthesized netlist | `make synth` and `make power` were not run on this tree. The size table and the synthesized-netlist power come from the RTL before the accept queue's clock gate and the realignment changes. `make synth` on the RTL at the start of this work gave 904,159 cells and +57.5 ps of worst setup slack. |
| Simulation speed | With every checker bound the simulator runs the default build about 25 to 60 times slower than without checkers. Rewriting the checkers that are bound many times, so that one property covers every slot, doubled the speed (`e2e_basic` from 769 s to 350 s on a loaded machine); the cost grows with the number of assertion instances bound together. The remaining candidates are listed in `tools/README.rst`. |
| Frame gaps under bursts | Builder writes win over prefetch reads in each lane's derandomizer memory, so under a sustained burst of events the words of a frame come with gaps. The link rate is met in the 1 MHz throughput run. |
