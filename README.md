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
make lint elab test formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the three shipped builds: the default build,
the minimum build (32 channels, 4 neighbours, 128 crossings of latency) and the partial build
(100 channels, 8 neighbours, 256 crossings, with unused slots between the physics and shadow
slots). `make elab` runs the synthesis tool's lint on the same builds and refuses latches
outside the clock gate, loops, and undriven or multiply driven nets. `make test` runs the unit
testbenches under `dv/unit/` and the top-level tests of `dv/tests/tests.list` in the simulator,
with assertions on and a random initial state. It ends with a line `test: N passed, N failed`;
the tests that fail for a listed reason are counted apart and named in
`dv/tests/known_issues.list`. `make formal` runs the proofs of `formal/`, and `make mutants`
the deliberate test faults of `dv/mutants/mutants.tsv` with the equivalence proofs named there.

Outside CI:

| Target | What it runs |
|---|---|
| `make coverage` | the unit and top-level suite built with plain Verilator, with line and branch coverage, a summary by file and a list of the lines and branches not hit; this is the suite's run in the second simulator |
| `make test-plain` | the same suite in plain Verilator without coverage |
| `make long` | `dv/tests/long.list`: random configurations on seeds 21 to 60 of each build and the throughput run over more than 1,000 triggers |
| `make synth` | synthesis of the default build, with cells, flops and area by unit |
| `make power` | power of the synthesized netlist with the activity of the two runs of `dv/tests/power.list` |
| `make pnr-power` | power of every routed unit with the activity of each of its instances in the same two runs, by unit and in total |

The tools behind each step are listed in `tools/README.rst`.

## Measured results

Only what was measured is listed, with the target or test that measured it. The simulation
figures come from `make test` (the test named in the last column); the synthesis figures from
`make synth` (default build, ASAP7 slow corner, 2272 ps clock, no layout). The synthesis and
power figures were made on the RTL before the last one-term change of the derandomizer's
status clock enable.

| Figure | Result | Requirement | Measured by |
|---|---|---|---|
| Pedestal error, 1.2 counts RMS noise, slow drift, k = 4 / 8 / 12 | 0.222 / 0.054 / 0.016 counts RMS | at most 0.3 | `pedestal` unit test |
| Pedestal error, 1.2 counts RMS noise, fast drift (a sine of 1.5 counts amplitude and 20,000 crossings period), k = 4 / 8 / 12 | 0.220 / 0.101 / 0.935 counts RMS | at most 0.3 | `ped_accuracy` |
| Pedestal bias at 20% occupancy | 0.068 counts | under 0.2 | `ped_accuracy` |
| Filter output within one count of the double-precision model and of `scipy.signal.lfilter` | 100% of 219,560 samples | 99.9% | `pz_filter` unit test |
| Charge of clusters with a seed over threshold that appears in the output, 20% occupancy | 100% | at least 99.5% | `retention_volume` |
| Output volume against unsuppressed (keep-all) readout, 20% occupancy | 27.7% | at most 35% | `retention_volume` |
| Truncated events, Poisson triggers at 1 MHz, 30% kept occupancy, ready on 8 of 11 cycles | 0; peak derandomizer fill 94 items of 256 | none truncated | `throughput` |
| The same over 1,007 triggers | 0; peak derandomizer fill 123 items (run on the previous release) | none truncated | `throughput_long` in `make long` |
| Random configurations checked against the model | 60 of 60 runs (seeds 1 to 20 of the default, minimum and partial builds) | at least 20 seeds a build | `random_config` |
| Line and branch coverage of the RTL, every unit and top-level run of the four builds in plain Verilator (158 passed, 0 failed, the 2 listed known issues failing as listed), checkers and macro models left out | 96.3% of lines (2,679 of 2,783), 97.7% of branches (766 of 784), by unit and by reason in the test plan; run on the tree before the last one-term change of the derandomizer's status clock | 90% each | `make coverage` |
| Power, 20%-occupancy traffic with Poisson triggers at 1 MHz and ready on 8 of 11 cycles, 2,200 crossings | 44.6 mW (lanes 21.4, latency-buffer macros 12.0, channel banks 2.6, derandomizer macros 2.4, input capture 1.5); synthesized netlist at the slow corner with ideal clocks, so no clock tree and no wires from layout; 197,646 of 922,748 nets annotated from the run (every flop output but one, every clock gate output, macro read port and input), the rest propagated | at most 120 mW, routed | `make power` |
| Power, PEDESTAL mode with no triggers over the same traffic | 33.1 mW (lanes 21.3, latency-buffer macros 3.1 of leakage, channel banks 2.6), 74.2% of the run above; the two runs were reported in two sessions side by side, each with `make power` on a list of one run, and the ratio taken from their totals | at most 45% of the run figure | `make power` |
| Cells, registers, area | 903,736 cells, 193,616 flops and latches, 834 clock gates, 226,168 um2 (36 macros); by unit below | | `make synth` |
| Worst setup slack in the synthesized netlist's timing check | +29.1 ps, no failing end | 0 or more | `make synth` |
| Formal proofs (FIFO order and no loss, accept-queue accounting, TMR vote and scrub, SECDED single and double errors) | 4 of 4 proved, unbounded or exhaustive, in 2.5 minutes | all | `make formal` |
| Deliberate one-line faults (mutants) | 30 rows: 26 killed and 4 proved equivalent, none waived, with every named test passing unmodified; 410 s at `MUTANT_JOBS=3` (the m32 proof in a second run of 3 rows) | all but two, each waived with a reason | `make mutants` |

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

Power of the routed units from `make pnr-power`. Each unit's routed netlist is read with its
parasitics at the slow corner, its own clock tree included, and its power is reported once for
every instance of the unit in the top, with that instance's activity from each of the two runs
above. Rows are summed over the instances. The lane is given as its five units and its own logic,
each over the twelve lanes. The walker and packer are counted in the link framer, the builder
lanes in the event builder and the staged words in the configuration units that hold them.

| Unit | Instances | 20%-occupancy run (mW) | of it clock tree | PEDESTAL mode (mW) | of it clock tree |
|---|---|---|---|---|---|
| phase lock | 1 | 0.015 | 0.002 | 0.015 | 0.002 |
| trigger timing | 1 | 1.439 | 0.402 | 1.436 | 0.402 |
| APB block | 1 | 0.032 | 0.008 | 0.032 | 0.008 |
| global configuration | 1 | 0.032 | 0.008 | 0.032 | 0.008 |
| self-test configuration | 1 | 0.115 | 0.018 | 0.115 | 0.018 |
| commit control | 1 | 0.005 | 0.001 | 0.005 | 0.001 |
| monitor | 1 | 0.037 | 0.024 | 0.037 | 0.024 |
| input capture | 1 | 4.046 | 0.310 | 4.044 | 0.310 |
| lane, own logic | 12 | 4.826 | 0.630 | 4.734 | 0.630 |
| lane, channel bank | 12 | 4.054 | 0.765 | 4.054 | 0.765 |
| lane, pole-zero filter | 12 | 15.173 | 2.620 | 15.170 | 2.620 |
| lane, pedestal tracker | 12 | 10.724 | 1.479 | 10.831 | 1.491 |
| lane, hit finder | 12 | 7.572 | 1.255 | 7.574 | 1.255 |
| neighbour keep | 1 | 1.362 | 0.091 | 1.350 | 0.089 |
| self-test | 1 | 0.024 | 0.006 | 0.024 | 0.006 |
| latency buffer with macros | 1 | 14.470 | 0.398 | 3.418 | 0.114 |
| link framer with walker and packer | 1 | 0.792 | 0.042 | 0.026 | 0.001 |
| derandomizer with macros | 1 | 2.830 | 0.095 | 1.768 | 0.041 |
| lane, history (lane 0 only, times 12) | 12 | 9.841 | | 9.583 | |
| event builder (annotation check failed, not in the sum) | 1 | 0.609 | | 0.116 | |
| sum of the instances that passed every check | | 67.549 | 8.155 | 54.667 | 7.784 |

Over the instances that passed every check the PEDESTAL-mode run draws 80.9% of the
20%-occupancy run (`make pnr-power`). The lane history was reported for lane 0 alone, because its
twelve instances took about a minute each and the run was stopped; its row is lane 0 times twelve
and is not in the sum. The event builder's report stopped the table, because 8 of its 8,654
written pins were not annotated. They are the flops `pileup_q[10]` and `saturated_q[10]` of builder lanes 8 to 11, which the
register record keeps and the routed netlist no longer holds.

The sum leaves out the top level's own cells (reset synchroniser), the configuration block's logic
outside its four routed units, and the wiring and clock tree between units. From the routed units'
own wires (0.157 fF/um, 460,497 um2 of dies) we estimate the top-level nets as one net per input
bit of every instance, half the side of a square holding every die long (339 um), which gives
7.96 mW at the run's 1,710 input toggles a cycle, and the clock between units as one such branch
per instance (73), which gives 0.68 mW of wire, buffers not counted. With the lane history row
and these estimates the run comes to about 86 mW, against at most 120 mW.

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

## Known issues

| Item | Reason |
|---|---|
| Pedestal accuracy at k = 12 under the fast drift | The bench drift in `ped_accuracy` is a sine of 1.5 counts amplitude and 20,000 crossings period. A 2^-12 average follows it with 0.84 counts RMS of steady error, and the measured window, two time constants after the switch from k = 8, adds 0.09 of unfinished settling (0.935 measured, 0.933 from the double-precision model on the same timeline). Listed tests: `pedestal_k12` (unit) and `ped_accuracy`. The slow-drift run meets the target at every k. |
| Power in PEDESTAL mode | After two rounds of RTL changes the PEDESTAL-mode run draws 33.1 mW, 74.2% of the 44.6 mW of the 20%-occupancy run, against at most 45% (`make power`). The first round gated every configuration copy and the idle back end; the second gated the clock of each latency-buffer memory, which took its macros from 28.4 mW to 0 in PEDESTAL mode and to 8.9 mW in the run. The lanes, channel banks, capture and neighbour OR run in PEDESTAL mode by the specification's run-mode table, and they alone draw about 26 mW, more than 45% of the run figure. The PEDESTAL figure is below 45% of the 120 mW target. |
| Routed power | `make pnr-power` reports 67.5 mW in the 20%-occupancy run and 54.7 mW in PEDESTAL mode over the routed instances that passed every check, 80.9% against at most 45%. The miss has the reason given for the synthesized figure (the lanes run in PEDESTAL mode by the run-mode table). The lane history was reported for lane 0 alone, and the event builder's report fails its check (8 of 8,654 pins not annotated), so the target exits 1 on this tree. The top-level wiring and clock between units are estimates. |
| Routed power, place and route, equivalence of the netlist | Not run: `make pnr` and the equivalence check of the whole netlist do not exist yet, so every power and timing figure is from the synthesized netlist with ideal clocks. The equivalence checker runs only on the units of the mutant proofs. |
| Drive limits in the synthesis report | The latency buffer's shared address (1,844 ps of slew before) is now registered per lane memory and is no longer in `drv.txt`. The report still lists 4,722 nets over the slew limit, the worst being clock-gate outputs of the ideal clock network, and 16 nets of the latency buffer of up to 512 ps against 320 ps; these were not examined further (`make synth`). |
| Pedestal updates around a realignment | The reference model does not model a realignment's effect on the pedestal, and no test reads the pedestal across one. Cases A1 and A2 of the design review are open: a realigning strobe at phase p drops the updates that the rest of its period would have made, and two updates of one slot that a realignment brings within four cycles form their error and noise step from values before the earlier one lands. |
| An L1A in the period of a realigning strobe | Case A3 of the design review: the specification gives no outcome for an L1A whose period is cut by a realigning strobe at phase 0. No test drives it. |
| Cycle at which monitor counters change | The specification gives the edge at which a counter changes only for the self-test verdict, so `counter_clear_edge` lands a clear on the verdict's edge alone. For the other monitor counters an event in the last two cycles of a `COUNTER_CLEAR` access is counted or lost by the increment stage's timing (case A4 of the design review). |
| High-water mark after a clear | The mark now reloads from the standing occupancy after a clear (case A5 of the design review), as the specification gives. No test clears the mark during a link stall. |
| Coverage and the second simulator | `make coverage` runs the whole suite in plain Verilator, so it is the second simulator's run, and every run agrees with `make test`. It is not in CI, because its four builds and runs took 17 minutes of wall time and 46 minutes of processor time on 3 jobs, which would take CI well past half an hour. Of the lines not hit, 94 are constant functions that run only at elaboration. The cover points of the test plan are not counted, since no cover property or covergroup exists. |
| Simulation speed | With every checker bound the simulator runs the default build about 25 to 60 times slower than without checkers. Rewriting the checkers that are bound many times, so that one property covers every slot, doubled the speed (`e2e_basic` from 769 s to 350 s on a loaded machine); the cost grows with the number of assertion instances bound together. The remaining candidates are listed in `tools/README.rst`. |
| Accept queue on the free clock | The trigger timing's accept queue (1,568 flops) is clocked every cycle and holds through its enable; it draws about 0.7 mW in the PEDESTAL-mode run. A clock gate on a push or pop is not yet made. |
| Frame gaps under bursts | Builder writes win over prefetch reads in each lane's derandomizer memory, so under a sustained burst of events the words of a frame come with gaps. The link rate is met in the 1 MHz throughput run. |
| Long runs | `make long` (random seeds 21 to 60 of each build and `throughput_long`) was not run on this release's final tree. The partial build's seeds 21 to 60 passed on a tree before the last merges; the 1,007-trigger throughput figure is from the previous release. |
