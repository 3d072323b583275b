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
  derandomizer and the framer, each opened only on its events.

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
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the three shipped builds: the default build,
the minimum build (32 channels, 4 neighbours, 128 crossings of latency) and the partial build
(100 channels, 8 neighbours, 256 crossings, with unused slots between the physics and shadow
slots). `make elab` runs the synthesis tool's lint on the same builds and refuses latches
outside the clock gate, loops, and undriven or multiply driven nets. `make test` runs the unit
testbenches under `dv/unit/` and the top-level tests of `dv/tests/tests.list` in the simulator,
with assertions on and a random initial state. It ends with a line `test: N passed, N failed`;
the tests that fail for a listed reason are counted apart and named in
`dv/tests/known_issues.list`.

Outside CI:

| Target | What it runs |
|---|---|
| `make test-plain` | the same suite built with plain Verilator |
| `make coverage` | the same suite in plain Verilator with line and branch coverage, and a per-file summary |
| `make long` | `dv/tests/long.list`: random configurations on seeds 21 to 60 of each build and the throughput run over more than 1,000 triggers |
| `make formal` | the proofs of `formal/` |
| `make synth` | synthesis of the default build, with cells, flops and area by unit |
| `make power` | power of the synthesized netlist with the activity of the two runs of `dv/tests/power.list` |
| `make mutants` | the deliberate test faults of `dv/mutants/mutants.tsv` and the proofs named there |

The tools behind each step are listed in `tools/README.rst`.

## Measured results

Only what was measured is listed, with the target or test that measured it. The simulation
figures come from `make test` (the test named in the last column); the synthesis figures from
`make synth` (default build, ASAP7 slow corner, 2272 ps clock, no layout).

| Figure | Result | Requirement | Measured by |
|---|---|---|---|
| Pedestal error, 1.2 counts RMS noise, slow drift, k = 4 / 8 / 12 | 0.222 / 0.054 / 0.016 counts RMS | at most 0.3 | `pedestal` unit test |
| Pedestal error, 1.2 counts RMS noise, fast drift (1.5 counts over 20,000 crossings), k = 4 / 8 / 12 | 0.220 / 0.101 / 0.94 counts RMS | at most 0.3 | `ped_accuracy` |
| Pedestal bias at 20% occupancy | 0.068 counts | under 0.2 | `ped_accuracy` |
| Filter output within one count of the double-precision model and of `scipy.signal.lfilter` | 100% of 219,560 samples | 99.9% | `pz_filter` unit test |
| Charge of clusters with a seed over threshold that appears in the output, 20% occupancy | 100% | at least 99.5% | `retention_volume` |
| Output volume against unsuppressed (keep-all) readout, 20% occupancy | 27.7% | at most 35% | `retention_volume` |
| Truncated events, Poisson triggers at 1 MHz, 30% kept occupancy, ready on 8 of 11 cycles | 0; peak derandomizer fill 94 items of 256 | none truncated | `throughput` |
| Cells, registers, area | 941,499 cells, 194,298 flops and latches, 231,948 um2 (36 macros); by unit below | | `make synth` |
| Worst setup slack in the synthesized netlist's timing check | -41.4 ps (420 failing ends, all in the pedestal tracker's accumulator step of lanes 2 to 5); the synthesis estimate with layout effects meets 2272 ps by 8 ps | 0 | `make synth` |
| Formal proofs (FIFO order and no loss, accept-queue accounting, TMR vote and scrub, SECDED single and double errors) | 4 of 4 proved, unbounded or exhaustive | all | `make formal` |
| Deliberate one-line faults (mutants) | 25 of 29 killed in the last full run. Since then m08, m15 and m25 are proved equivalent by eqy and m16 is waived with its reason. A full run on the current tree did not finish on a loaded machine | all but two, each waived with a reason | `make mutants` |

### Size by unit

Flops, cells and area of each unit from `make synth` (`units.txt`), summed over its copies;
the lane units have twelve copies.

| Unit | Copies | Flops | Cells | Area (um2) |
|---|---|---|---|---|
| `top` | 1 | 0 | 15,746 | 997 |
| `u_apb_regs` | 1 | 52 | 112 | 26 |
| `u_cfg_regs` | 1 | 97 | 6,677 | 574 |
| `u_cfg_regs.u_commit_ctrl` | 1 | 7 | 26 | 4 |
| `u_cfg_regs.u_global` | 1 | 1,072 | 4,955 | 789 |
| `u_cfg_regs.u_monitor` | 1 | 452 | 4,573 | 623 |
| `u_cfg_regs.u_selftest` | 1 | 4,482 | 21,248 | 3,360 |
| `u_derandomizer` | 1 | 9,520 | 22,506 | 8,417 |
| `u_event_builder` | 1 | 7,917 | 31,830 | 4,655 |
| `u_input_capture` | 1 | 4,868 | 17,702 | 3,061 |
| `u_lane` | 12 | 3,395 | 39,219 | 5,609 |
| `u_lane.u_channel_bank` | 12 | 73,453 | 411,077 | 62,298 |
| `u_lane.u_hit_finder` | 12 | 7,488 | 34,721 | 5,460 |
| `u_lane.u_lane_history` | 12 | 45,132 | 147,892 | 25,991 |
| `u_lane.u_pedestal_tracker` | 12 | 14,364 | 60,827 | 10,085 |
| `u_lane.u_pz_filter` | 12 | 15,444 | 78,201 | 12,904 |
| `u_latency_buffer` | 1 | 1,728 | 10,492 | 82,018 |
| `u_link_framer` | 1 | 564 | 6,125 | 915 |
| `u_link_framer.u_packer` | 1 | 218 | 3,134 | 440 |
| `u_link_framer.u_walker` | 1 | 186 | 1,966 | 237 |
| `u_neighbor_keep` | 1 | 1,363 | 15,821 | 2,257 |
| `u_phase_lock` | 1 | 12 | 32 | 6 |
| `u_reset_sync` | 1 | 2 | 3 | 1 |
| `u_trigger_timing` | 1 | 2,482 | 6,614 | 1,219 |
| total | | 194,298 | 941,499 | 231,948 |

## Known issues

| Item | Reason |
|---|---|
| Shadow self-test not built | The shadow slots take `SHADOW_BASELINE` and run through every lane step, but no pulse is replayed and nothing is compared. The self-test registers are staged, triplicated and counted, but the verdict input of their counters is tied to zero, so `ST_COUNT` and `ST_MISMATCH` read zero. |
| Pedestal accuracy at k = 12 under the fast drift | The bench drift in `ped_accuracy` is a sine of 1.5 counts amplitude and 20,000 crossings period. A 2^-12 average follows it with 0.84 counts RMS of steady error, and the measured window, two time constants after the switch from k = 8, adds 0.09 of unfinished settling (0.935 measured, 0.933 from the double-precision model on the same timeline). Listed tests: `pedestal_k12` (unit) and `ped_accuracy`. The slow-drift run meets the target at every k. |
| Setup timing in the synthesized netlist | The netlist's timing check misses 2272 ps by 41 ps in one path of the pedestal tracker, in lanes 2 to 5: the registered slot select of the accumulator step, through the accumulator read, the add and the clamp, back into the accumulator. The filter, the framer's channel walker and flag section, and the hit counter enable, which missed by up to 209 ps, now meet the clock. |
| Place and route, equivalence | Not run: `make pnr` and the equivalence check do not exist yet. |
| Power | `make power` exists (see `tools/README.rst`): two runs of the default build (`power_run`, `power_pedestal` in `dv/tests/power.list`) write SAIF activity over 2,200 crossings after the pedestals settle, and 191,282 of the 191,283 flop outputs, all 811 clock gate outputs, the 36 macro read ports and the 1,875 input bits of the synthesized netlist take it from the runs; OpenSTA propagates the rest. The OpenSTA report of both runs had not finished when this was written, so the 120 mW and 45% targets are not yet measured. The requirements ask for routed power; until layout runs, the figure will be from the synthesized netlist. |
| Coverage | No figure: the plain Verilator build that counts coverage fires the pedestal tracker checker's `acc_changes_only_on_update` early in most tests (cycle 7948 of `e2e_basic`), with the clock gates working or held open, while the simulator of `make test` passes the same tests. The cause is not established; until it is, the two simulators disagree on this design. Built with optimisation, the coverage model's generated setup code also takes over half an hour to compile. |
| Mutants | m16 (a clamp compare whose two branches agree when the values are equal) is waived in the table with that reason. m08 (framer chunk push in the idle state), m15 and m25 (hit-finder pipeline reset values) are proved equivalent by eqy, and `make mutants` runs those proofs. `apb_regs`, the test of m19, m24 and m26, fails on the current tree (0x008C reads without PSLVERR), so those three rows have no verdict. `make formal` and `make coverage` are not in CI. |
| Frame gaps under bursts | Builder writes win over prefetch reads in each lane's derandomizer memory, so under a sustained burst of events the words of a frame come with gaps. The link rate is met in the 1 MHz throughput run. |
| Simulation speed | With every checker bound, the simulator runs about 1,000 cycles a second on the default build, so `make test` spends most of its time in the long traffic and target runs. |
