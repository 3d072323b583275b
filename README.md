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
                                                                                   ▼
                                                                  link_data/valid/last/ready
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

The ports and registers are specified in the interface specification (`doc/interface.rst`),
the unit boundaries and internal timing in the microarchitecture notes
(`doc/microarchitecture.rst`), the review of the plan in the design review
(`doc/design_review.rst`) and the tests in the test plan (`doc/test_plan.rst`). Formal proofs
are described in `formal/README.rst` and the deliberate test faults in `dv/mutants/README.rst`.
The C register header is `sw/dky_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `dky_rtl.f` (synthesis list), `dky_sim.f` (with memory models and checkers), `build_default.f` and `build_min.f` |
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

`make lint` runs Verilator `-Wall` and slang on the default build and the minimum build
(32 channels, 4 neighbours, 128 crossings of latency). `make elab` runs the synthesis tool's
lint on both builds and refuses latches outside the clock gate, loops, and undriven or multiply
driven nets. `make test` runs the unit testbenches under `dv/unit/` and the top-level tests of
`dv/tests/tests.list` in the simulator, with assertions on and a random initial state. It ends
with a line `test: N passed, N failed`; the tests that fail for a listed reason are counted
apart and named in `dv/tests/known_issues.list`. Outside CI, `make formal` runs the proofs,
`make synth` synthesizes the default build, `make mutants` runs the deliberate test faults and
`make coverage` builds the coverage model. The tools behind each step are listed in
`tools/README.rst`.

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
| Cells, registers, area | 809,818 cells, 187,883 flops and latches, 213,907 um2 (36 macros) | | `make synth` |
| Worst setup slack in the synthesized netlist's timing check | -209 ps (277 failing ends: the pole-zero filter's multiply stages, the link framer's channel walker, the hit counter enable); the synthesis estimate with layout effects meets 2272 ps by 3 ps | 0 | `make synth` |
| Formal proofs (FIFO order and no loss, accept-queue accounting, TMR vote and scrub, SECDED single and double errors) | 4 of 4 proved, unbounded or exhaustive | all | `make formal` |
| Deliberate one-line faults (mutants) killed | 25 of 29 (one row left the table when its line stopped being unique) | all but two, each waived with a reason | `make mutants` |

## Known issues

| Item | Reason |
|---|---|
| Shadow self-test not built | The shadow slots take `SHADOW_BASELINE` and run through every lane step, but no pulse is replayed and nothing is compared. The self-test registers are staged, triplicated and counted, but the verdict input of their counters is tied to zero, so `ST_COUNT` and `ST_MISMATCH` read zero. |
| Pedestal accuracy at k = 12 under the fast drift | The average lags a drift of 1.5 counts over 20,000 crossings by about the drift rate times 2^k; the double-precision average lags the same. Listed tests: `pedestal_k12` (unit) and `ped_accuracy`. The slow-drift run meets the target at every k. |
| Setup timing in the synthesized netlist | After three rounds of RTL fixes (-386, -247, -209 ps) the netlist's timing check still misses 2272 ps by 209 ps: the filter's partial-product stages, the link framer's channel walker and the hit counter's strobe-driven enable. Synthesis sizes the multipliers against its own layout estimate, which it reports as met by 3 ps. |
| Place and route, power, equivalence | Not run: `make pnr`, the power runs and the equivalence check do not exist yet. The 120 mW and 45% power targets are not measured. |
| Coverage | No figure: the plain Verilator build that counts coverage fires the pedestal tracker checker's `acc_changes_only_on_update` early in most tests (cycle 7948 of `e2e_basic`), with the clock gates working or held open, while the simulator of `make test` passes the same tests. The cause is not established; until it is, the two simulators disagree on this design. Built with optimisation, the coverage model's generated setup code also takes over half an hour to compile. |
| Mutants | Four survive. m16 (a clamp compare whose two branches agree when the values are equal) is waived in the table with that reason. m08 (framer chunk push in the idle state), m15 and m25 (hit-finder pipeline reset values) look equivalent but are not proved so and need a test or a proof. `make mutants`, `make formal` and `make coverage` are not in CI. |
| Frame gaps under bursts | Builder writes win over prefetch reads in each lane's derandomizer memory, so under a sustained burst of events the words of a frame come with gaps. The link rate is met in the 1 MHz throughput run. |
| Simulation speed | With every checker bound, the simulator runs about 1,000 cycles a second on the default build, so `make test` spends most of its time in the long traffic and target runs. |
