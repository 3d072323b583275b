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

The tools behind each step are listed in `tools/README.rst`.

## Measured results

Only what was measured is listed, with the target or test that measured it. The simulation
figures come from `make test` (the test named in the last column); the synthesis figures from
`make synth` (default build, ASAP7 slow corner, 2272 ps clock, no layout).

| Figure | Result | Requirement | Measured by |
|---|---|---|---|
| Pedestal error, 1.2 counts RMS noise, slow drift, k = 4 / 8 / 12 | 0.222 / 0.054 / 0.016 counts RMS | at most 0.3 | `pedestal` unit test |
| Pedestal error, 1.2 counts RMS noise, fast drift (a sine of 1.5 counts amplitude and 20,000 crossings period), k = 4 / 8 / 12 | 0.220 / 0.101 / 0.935 counts RMS | at most 0.3 | `ped_accuracy` |
| Pedestal bias at 20% occupancy | 0.068 counts | under 0.2 | `ped_accuracy` |
| Filter output within one count of the double-precision model and of `scipy.signal.lfilter` | 100% of 219,560 samples | 99.9% | `pz_filter` unit test |
| Charge of clusters with a seed over threshold that appears in the output, 20% occupancy | 100% | at least 99.5% | `retention_volume` |
| Output volume against unsuppressed (keep-all) readout, 20% occupancy | 27.7% | at most 35% | `retention_volume` |
| Truncated events, Poisson triggers at 1 MHz, 30% kept occupancy, ready on 8 of 11 cycles | 0; peak derandomizer fill 94 items of 256 | none truncated | `throughput` |
| The same over 1,007 triggers | 0; peak derandomizer fill 123 items (run before the last merges of this release) | none truncated | `throughput_long` in `make long` |
| Random configurations checked against the model | 40 of 40 runs (seeds 1 to 20 of the default and minimum builds) | | `random_config` |
| Line and branch coverage of the RTL, all 132 top-level runs of the four builds merged, checkers and macro models left out | 96.3% of lines (2,709 of 2,813), 97.4% of branches (760 of 780), by unit and by reason in the test plan | 90% each | `make coverage` |
| Power, 20%-occupancy traffic with Poisson triggers at 1 MHz and ready on 8 of 11 cycles, 2,200 crossings | 61.8 mW (latency-buffer macros 32.2, lanes 18.4, derandomizer 2.6, channel banks 2.2); synthesized netlist at the slow corner with ideal clocks, so no clock tree and no wires from layout; 198,646 of 924,286 nets annotated from the run (every flop output but one, every clock gate output, macro read port and input), the rest propagated | at most 120 mW, routed | `make power` |
| Cells, registers, area | 905,348 cells, 194,631 flops and latches, 821 clock gates, 226,429 um2 (36 macros); by unit below | | `make synth` |
| Worst setup slack in the synthesized netlist's timing check | -55.0 ps (549 failing ends, all in the pedestal tracker's accumulator step); the synthesis estimate with layout effects meets 2272 ps by 3 ps | 0 | `make synth` |
| Formal proofs (FIFO order and no loss, accept-queue accounting, TMR vote and scrub, SECDED single and double errors) | 4 of 4 proved, unbounded or exhaustive (the TMR proof with two new properties on the per-copy clocks) | all | `make formal` |
| Deliberate one-line faults (mutants) | 25 of 29 rows killed and 4 proved equivalent, none waived, with every named test passing unmodified, in 625 s at `MUTANT_JOBS=3` on a loaded machine. m01 and m25 left the table with their lines | all but two, each waived with a reason | `make mutants` |

### Size by unit

Flops, cells and area of each unit from `make synth` (`units.txt`), summed over its copies;
the lane units have twelve copies.

| Unit | Copies | Flops | Cells | Area (um2) |
|---|---|---|---|---|
| `top` | 1 | 0 | 15,471 | 1,093 |
| `u_apb_regs` | 1 | 52 | 108 | 26 |
| `u_cfg_regs` | 1 | 97 | 8,208 | 840 |
| `u_cfg_regs.u_commit_ctrl` | 1 | 7 | 27 | 5 |
| `u_cfg_regs.u_global` | 1 | 1,072 | 4,417 | 704 |
| `u_cfg_regs.u_monitor` | 1 | 549 | 2,975 | 435 |
| `u_cfg_regs.u_selftest` | 1 | 4,482 | 17,505 | 2,851 |
| `u_derandomizer` | 1 | 9,537 | 24,308 | 8,552 |
| `u_event_builder` | 1 | 7,917 | 31,786 | 4,658 |
| `u_input_capture` | 1 | 4,868 | 18,199 | 3,101 |
| `u_lane` | 12 | 3,388 | 53,737 | 6,336 |
| `u_lane.u_channel_bank` | 12 | 73,453 | 357,441 | 55,778 |
| `u_lane.u_hit_finder` | 12 | 7,488 | 34,817 | 5,469 |
| `u_lane.u_lane_history` | 12 | 45,132 | 148,458 | 26,024 |
| `u_lane.u_pedestal_tracker` | 12 | 14,364 | 61,263 | 10,155 |
| `u_lane.u_pz_filter` | 12 | 15,444 | 79,158 | 12,947 |
| `u_latency_buffer` | 1 | 1,728 | 10,505 | 82,023 |
| `u_link_framer` | 1 | 566 | 6,256 | 931 |
| `u_link_framer.u_packer` | 1 | 218 | 3,123 | 443 |
| `u_link_framer.u_walker` | 1 | 186 | 2,012 | 238 |
| `u_neighbor_keep` | 1 | 1,363 | 16,904 | 2,302 |
| `u_phase_lock` | 1 | 12 | 33 | 6 |
| `u_reset_sync` | 1 | 2 | 3 | 1 |
| `u_self_test` | 1 | 224 | 1,880 | 278 |
| `u_trigger_timing` | 1 | 2,482 | 6,754 | 1,233 |
| total | | 194,631 | 905,348 | 226,429 |

## Known issues

| Item | Reason |
|---|---|
| Pedestal accuracy at k = 12 under the fast drift | The bench drift in `ped_accuracy` is a sine of 1.5 counts amplitude and 20,000 crossings period. A 2^-12 average follows it with 0.84 counts RMS of steady error, and the measured window, two time constants after the switch from k = 8, adds 0.09 of unfinished settling (0.935 measured, 0.933 from the double-precision model on the same timeline). Listed tests: `pedestal_k12` (unit) and `ped_accuracy`. The slow-drift run meets the target at every k. |
| Setup timing in the synthesized netlist | After two rounds of pipeline changes the filter, the framer's channel walker and flag section and the hit counter enable, which missed by up to 209 ps, meet the clock. The pedestal tracker's accumulator step still misses: the one-hot slot select drives about 48 loads into the accumulator read, the 27-bit add and the clamp, back into the accumulator. The best figure was -39.1 ps; with the tracker's per-slot clock gates it is -55.0 ps (549 ends, `make synth`). Reading the accumulator a stage earlier, with a forward for a back-to-back update of one slot, is the planned fix. |
| Flop count | 194,631 flops, of which 73,453 are in the channel banks and 45,132 in the lane histories. Candidates not yet acted on: the channel banks' staged copies (17,688 bits, read only by APB and the commit) and the lane histories' `y` store (23,232 bits) belong in RAM macros; the `over` history keeps 16 entries where 9 are needed (about 790 flops); the derandomizer's descriptor queue could be a RAM. |
| Drive of the buffer address | The latency buffer's shared address meets timing by 1,083 ps but has a slew of 1,844 ps against the 227 ps limit in the synthesis report (`drv.txt`); a registered copy per macro group is not yet made. |
| Power | The PEDESTAL-mode run's report had not completed when this was written (one OpenSTA session takes about 40 minutes a run on this netlist), so the 45% target has no figure. The 120 mW figure above is from the synthesized netlist with ideal clocks; the requirements ask for routed power, which needs the layout flow. |
| Place and route, equivalence | Not run: `make pnr` and the equivalence check do not exist yet. |
| Second simulator | Plain Verilator disagreed with the simulator of `make test` because it gives `$past` and `$stable` of a net declared inside a generate block wrong values (a standalone case is in `tools/README.rst`); the checkers now sample module-level vectors. `make test-plain` passed 34 default-build runs, 7 of the partial build and both public-build runs before the last merges, and has not been run in full on the current tree. |
| Coverage | 94 of the 104 lines not hit are constant functions that run only at elaboration. Of the rest, no test drives `test_mode`, counter saturation, a `WINDOW.OFFSET` above `W_MINUS_1`, a realignment that drops an acquisition prime, or the spacing of an L1A accepted with a RESYNC look-ahead, and six lines are default arms of state machines. The cover points of the test plan are not yet counted, since no cover property or covergroup exists. `make coverage` fails while the `fifo` unit bench fails in plain Verilator. The bench releases reset before its first clock edge, where the two simulators give `$past` different first values (`tools/README.rst`). Builds and runs together took about 52 minutes of processor time, against about 125 for the whole CI run with `make test`, so the target is not yet in CI. |
| Mutants in CI | `make mutants` is not yet in `.ci/run`. About 5 minutes at `MUTANT_JOBS=6` on 8 idle cores is an estimate from the processor times of a loaded run, not a measurement. |
| Simulation speed | With every checker bound the simulator runs about 1,100 cycles a second on the default build, against about 110,000 without checkers. No single checker accounts for it; its cause is not found. `make test` takes about half an hour on 8 cores. |
| `lane_gating` seed 1 of the partial build | No frame of this seed has its trigger between the unmask and full coverage, so the test finds no partial frame to check; seeds 2 and 3 pass. The test needs an L1A scripted in that window. |
| Self-test counters and clears | The specification does not order a `COUNTER_CLEAR` or a `STICKY` write that lands on the edge of a self-test verdict; the tests keep the two apart. |
| Frame gaps under bursts | Builder writes win over prefetch reads in each lane's derandomizer memory, so under a sustained burst of events the words of a frame come with gaps. The link rate is met in the 1 MHz throughput run. |
