// Random decimated pedestal runs between RUN and OFF, every result checked against the model.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
namespace reg = dky::reg;
namespace review = dky::review;

// Pass, short and long coefficient sets of the specification
constexpr uint32_t SETS[3][3] = {{0, 0, 0x400}, {57344, 32768, 4096}, {61440, 32768, 8192}};

struct PedestalRun {
  int orbit = 0, latency = 0;
  bool commands = false;  // random BCR and RESYNC
  double l1a_rate = 0;
  int k = 8, decim = 0;
  std::vector<int> indices;  // physics then shadow
  std::set<int> masked, tp_off;  // channels with CH_CTRL.MASK set, TP_ENABLE clear
  int segments = 0, phases = 0, returns = 0, commits = 0, masks = 0, unmasks = 0, sweeps = 0, commands_sent = 0;
};

// SETTINGS
// K over the whole field, which the design clamps to 4 to 12, mostly in the pedestal-run range
uint32_t pedestal_value(Bench& bench, PedestalRun& run) {
  run.k = bench.random.chance(0.7) ? bench.random.range(4, 8) : bench.random.range(0, 15);
  run.decim = bench.random.range(0, 3);
  return uint32_t(run.k) | uint32_t(run.decim) << 4;
}

uint32_t threshold_value(Bench& bench) {
  return uint32_t(bench.random.range(8, 60)) | uint32_t(bench.random.range(0x30, 0xC0)) << 16;
}

uint32_t cal_value(Bench& bench) {
  return uint32_t(bench.random.range(0, 12)) | uint32_t(bench.random.range(0, 10)) << 8;
}

uint32_t channel_control(const PedestalRun& run, int index) {
  return uint32_t(run.masked.count(index)) | uint32_t(run.tp_off.count(index) == 0) << 2;
}

// Trigger primitives on in RUN, with a drawn shift and threshold
void write_trigger_primitives(Bench& bench, bool enable) {
  const uint32_t shift = uint32_t(bench.random.range(0, 7));
  const uint32_t threshold = bench.random.chance(0.2) ? uint32_t(bench.random.range(0, 4095)) : uint32_t(bench.random.range(0, 40));
  bench.write(reg::TP_CTRL, uint32_t(enable) | shift << 4);
  bench.write(reg::TP_THRESHOLD, threshold);
  std::printf(" trigger primitives %d shift %u threshold %u", int(enable), shift, threshold);
}

void write_set(Bench& bench, int index, int set) {
  bench.write(reg::channel(index, reg::CH_COEF_A), SETS[set][0]);
  bench.write(reg::channel(index, reg::CH_COEF_B), SETS[set][1]);
  bench.write(reg::channel(index, reg::CH_COEF_G), SETS[set][2]);
}

std::vector<int> some(Bench& bench, const PedestalRun& run, int most) {
  std::vector<int> picked;
  for (int i = bench.random.range(1, most); i > 0; i--)
    picked.push_back(run.indices[size_t(bench.random.range(0, int(run.indices.size()) - 1))]);
  return picked;
}

// Staged settings before the first strobe
void configure(Bench& bench, PedestalRun& run) {
  const dky::Params& params = bench.params;
  run.orbit = bench.random.range(40, 200);
  run.commands = bench.random.chance(0.6);
  run.latency = bench.random.range(16, 60);
  bench.orbit_length = run.orbit;
  bench.bcr_at_orbit_wrap = !run.commands && bench.random.chance(0.5);
  bench.write(reg::ORBIT_LEN, uint32_t(run.orbit));
  if (run.commands) bench.write(reg::BCID_PRESET, uint32_t(bench.random.range(0, run.orbit - 1)));
  bench.write(reg::LATENCY, uint32_t(run.latency));
  bench.write(reg::WINDOW, uint32_t(bench.random.range(0, 7)) | uint32_t(bench.random.range(0, 7)) << 4);
  bench.write(reg::TRIGGER, uint32_t(bench.random.range(1, 4)));
  bench.write(reg::CAL, cal_value(bench));
  bench.write(reg::SAT_LEVEL, bench.random.chance(0.7) ? 16383 : uint32_t(bench.random.range(1500, 16000)));
  bench.write(reg::PILEUP, uint32_t(bench.random.range(200, 3000)) | uint32_t(bench.random.range(0, 15)) << 16);
  bench.write(reg::HIT_OPTIONS, uint32_t(bench.random.chance(0.5)) | uint32_t(bench.random.range(0, 3)) << 4);
  bench.write(reg::PEDESTAL, pedestal_value(bench, run));
  bench.write(reg::NOISE_DEFAULT, uint32_t(bench.random.range(256, 4096)));
  for (int word = 0; word < 2; word++) {
    bench.write(reg::EDGE_LEFT_0 + 4 * uint32_t(word), bench.map.edge_word(true, word));
    bench.write(reg::EDGE_RIGHT_0 + 4 * uint32_t(word), bench.map.edge_word(false, word));
  }

  // Tower map on the physics channels, one common filter set with a few others, 5% masked
  const int common = bench.random.range(0, 2);
  for (int c = 0; c < params.channels; c++) run.indices.push_back(c);
  for (int j = 0; j < 4; j++) run.indices.push_back(128 + j);
  for (int index : run.indices) {
    const int set = bench.random.chance(0.85) ? common : bench.random.range(0, 2);
    if (set != 0) write_set(bench, index, set);
    if (bench.random.chance(0.3)) bench.write(reg::channel(index, reg::CH_THRESHOLD), threshold_value(bench));
    if (bench.random.chance(0.1)) run.tp_off.insert(index);
    if (bench.random.chance(0.05)) run.masked.insert(index);
    if (run.masked.count(index) || run.tp_off.count(index))
      bench.write(reg::channel(index, reg::CH_CTRL), channel_control(run, index));
    if (index >= 128) continue;
    bench.write(reg::channel(index, reg::CH_NEIGHBORS_0), bench.map.neighbor_word(index, 0));
    if (params.neighbors == 8) bench.write(reg::channel(index, reg::CH_NEIGHBORS_1), bench.map.neighbor_word(index, 1));
  }
  std::printf("random_pedestal_run:");
  write_trigger_primitives(bench, true);
  std::printf("\n");
  bench.commit();

  // Pulses, pile-up and the adjacent chips' bits
  const double kept = 0.2 * bench.random.uniform();
  bench.adc.seed_probability = review::seed_probability(params, kept);
  bench.adc.seed_low = 20;
  bench.adc.seed_high = 20 + bench.random.range(20, 160);
  bench.adc.pileup_probability = bench.random.chance(0.5) ? 0.001 * bench.random.uniform() : 0;
  bench.edge_probability = 0.05 * bench.random.uniform();
  bench.left_offset = bench.random.range(-4, 4);
  bench.right_offset = bench.random.range(-4, 4);
  bench.ready_pattern = bench.random.chance(0.5) ? dky::READY_ALWAYS : dky::READY_EIGHT_OF_ELEVEN;
  run.l1a_rate = (0.2 + 0.8 * bench.random.uniform()) / 40;
  std::printf("random_pedestal_run: orbit %d latency %d k %d decim %d set %d occupancy %.3f commands %d "
              "BCR at wrap %d L1A rate %.4f\n",
              run.orbit, run.latency, run.k, run.decim, common, kept, int(run.commands), int(bench.bcr_at_orbit_wrap),
              run.l1a_rate);
}

// CHANGES WHILE RUNNING
// Masks and unmasks of single channels or a whole lane, with K and DECIM, thresholds,
// calibration or filter sets, in one commit
void random_commit(Bench& bench, PedestalRun& run) {
  const dky::Params& params = bench.params;
  std::vector<int> picked = bench.random.chance(0.3) ? review::lane_slots(params, bench.random.range(0, params.lanes() - 1))
                                                    : some(bench, run, 6);
  const bool mask = bench.random.chance(0.4);
  for (int index : picked) {
    if (mask) run.masked.insert(index);
    else run.masked.erase(index);
    bench.write(reg::channel(index, reg::CH_CTRL), channel_control(run, index));
  }
  (mask ? run.masks : run.unmasks) += int(picked.size());
  std::printf("random_pedestal_run: commit %d at crossing %lld, %zu channels %s", run.commits,
              (long long)bench.captured(), picked.size(), mask ? "masked" : "unmasked");
  switch (bench.random.range(0, 5)) {
    case 0:
    case 1:
      bench.write(reg::PEDESTAL, pedestal_value(bench, run));
      std::printf(", k %d decim %d", run.k, run.decim);
      break;
    case 2:
      for (int index : some(bench, run, 8)) bench.write(reg::channel(index, reg::CH_THRESHOLD), threshold_value(bench));
      break;
    case 3:
      bench.write(reg::CAL, cal_value(bench));
      break;
    case 4:
      write_trigger_primitives(bench, bench.random.chance(0.8));
      for (int index : some(bench, run, 8)) {
        if (!run.tp_off.erase(index)) run.tp_off.insert(index);
        bench.write(reg::channel(index, reg::CH_CTRL), channel_control(run, index));
      }
      break;
    default:
      for (int index : some(bench, run, 8)) write_set(bench, index, bench.random.range(0, 2));
      break;
  }
  std::printf("\n");
  bench.commit();
  run.commits++;
}

// ECR, CAL, L1A, and BCR or RESYNC when the bench sends no BCR at orbit wrap
void random_commands(Bench& bench, PedestalRun& run) {
  dky::CrossingInput& input = bench.scripted[review::next_crossing(bench) + 1];
  input.ecr = bench.random.chance(0.2);
  input.cal = bench.random.chance(0.5);
  input.bcr = run.commands && bench.random.chance(0.4);
  input.resync = run.commands && bench.random.chance(0.15);
  input.l1a = bench.random.chance(0.2);
  run.commands_sent++;
}

// One mode for a drawn number of crossings, with commits and fast commands inside
void phase(Bench& bench, PedestalRun& run, int mode) {
  const int length = mode == dky::MODE_PEDESTAL ? bench.random.range(20, 40 << run.decim) : bench.random.range(20, 150);
  std::printf("random_pedestal_run: mode %d for %d crossings from crossing %lld, cycle %llu\n", mode, length,
              (long long)bench.captured(), (unsigned long long)bench.cycle);
  dky::set_mode(bench, mode);
  bench.l1a_rate = mode == dky::MODE_RUN ? run.l1a_rate : 0;
  const int64_t end = bench.captured() + length;
  while (bench.captured() < end) {
    const double pick = bench.random.uniform();
    if (pick < 0.15) random_commit(bench, run);
    else if (pick < 0.35) random_commands(bench, run);
    bench.run_crossings(bench.random.range(5, 40));
  }
  bench.l1a_rate = 0;
  run.phases++;
}

// CH_PEDESTAL, CH_NOISE and CH_STATUS of every channel, with the lanes stopped in OFF so that no
// update is in flight, against the model on the record so far
void sweep(Bench& bench, PedestalRun& run) {
  const dky::Params& params = bench.params;
  const dky::Model model = review::model_now(bench);
  const dky::Config last = model.config_at(bench.captured());
  int mismatches = 0;
  for (int index : run.indices) {
    const int slot = params.slot_of_index(index);
    const uint32_t want[3] = {
        uint32_t(model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF,
        uint32_t(model.pedestal[size_t(slot)].noise) & 0xFFFF,
        uint32_t(model.acquiring_now[size_t(slot)]) | uint32_t(last.of_slot(params, slot).mask) << 1,
    };
    const uint32_t offsets[3] = {reg::CH_PEDESTAL, reg::CH_NOISE, reg::CH_STATUS};
    const char* names[3] = {"CH_PEDESTAL", "CH_NOISE", "CH_STATUS"};
    for (int i = 0; i < 3; i++) {
      const dky::ApbResult seen = bench.read(reg::lane_value(index, offsets[i]));
      if ((seen.error || seen.data != want[i]) && ++mismatches <= 6)
        bench.error("sweep " + std::to_string(run.sweeps) + " at crossing " + std::to_string(bench.captured()) +
                    ": channel " + std::to_string(index) + " " + names[i] + " reads " + review::hex(seen.data) +
                    ", expected " + review::hex(want[i]));
    }
  }
  if (mismatches > 6) bench.error(std::to_string(mismatches) + " lane values differ from the model in the sweep");

  // No upset is injected, so the scrubber must find nothing to rewrite
  review::expect_register(bench, review::TMR_CORRECTED, 0, "sweep " + std::to_string(run.sweeps) + ": TMR_CORRECTED");
  run.sweeps++;
}

// PEDESTAL and RUN phases, PEDESTAL first more often, then OFF and a sweep
void segment(Bench& bench, PedestalRun& run) {
  int mode = bench.random.chance(0.7) ? dky::MODE_PEDESTAL : dky::MODE_RUN;
  for (int count = bench.random.range(1, 4); count > 0; count--) {
    phase(bench, run, mode);
    if (mode == dky::MODE_PEDESTAL && count > 1) run.returns++;
    mode = mode == dky::MODE_PEDESTAL ? dky::MODE_RUN : dky::MODE_PEDESTAL;
  }
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(12);
  sweep(bench, run);
  run.segments++;
}

// Reset, then random segments up to crossing end with every check against the model.
// test_mode goes high after the release, because it also takes the reset past its synchroniser.
void random_run(Bench& bench, int64_t end, bool test_mode) {
  bench.budget = 3000000;
  PedestalRun run;
  bench.reset();
  if (test_mode) {
    bench.top->test_mode = 1;
    std::printf("random_pedestal_run: test_mode high from cycle %llu\n", (unsigned long long)bench.cycle);
  }
  configure(bench, run);

  bench.start_strobes();
  while (bench.captured() < end) segment(bench, run);

  dky::drain_and_stop(bench, run.latency);
  const dky::ScoreboardResult result = dky::check_against_model(bench);
  dky::check_counters(bench);
  dky::check_readback(bench);
  std::printf("random_pedestal_run: %d segments, %d phases, %d PEDESTAL to RUN, %d commits (%d masks, %d unmasks), "
              "%d command crossings, %d sweeps; accepted %u, rejected %u/%u/%u\n",
              run.segments, run.phases, run.returns, run.commits, run.masks, run.unmasks, run.commands_sent,
              run.sweeps, bench.model.accepted, bench.model.rejected_mode, bench.model.rejected_full,
              bench.model.rejected_spacing);
  if (result.frames_checked == 0 && bench.model.accepted > 0) bench.error("no frame was checked");
  bench.check_trigger_primitives();
  std::printf("random_pedestal_run: %llu trigger-primitive frames checked\n", (unsigned long long)bench.tp_frames_checked());
  if (bench.tp_frames_checked() == 0) bench.error("no trigger-primitive frame was checked");
}

int64_t run_length(const dky::Params& params) { return params.channels > 64 ? 2500 : 5000; }

}  // namespace

// RANDOM DECIMATED PEDESTAL RUNS
DKY_TEST(random_pedestal_run) { random_run(bench, run_length(bench.params), false); }

// THE SAME WITH EVERY CLOCK GATE OPEN
// The specification gives test_mode no effect beyond forcing the clock gates open, which
// carry no function of their own, so every result must be the model's.
DKY_TEST(test_mode_open) { random_run(bench, run_length(bench.params), true); }

// CLOCK GATES OPEN BEFORE THE FIRST STROBE
// test_mode is high for 300 cycles after reset, with no strobe and no access, so every gated
// register takes clock edges with its enable low while the checkers watch. Nothing in the
// specification ties a result to those cycles, so a reset follows, the trigger-primitive port is
// compared through the window at that reset, and a short random run is checked as in
// random_pedestal_run.
DKY_TEST(test_mode_idle) {
  bench.reset();
  bench.top->test_mode = 1;
  const uint64_t from = bench.cycle;
  bench.steps(300);
  bench.top->test_mode = 0;
  std::printf("test_mode_idle: test_mode high in cycles %llu to %llu\n", (unsigned long long)from,
              (unsigned long long)bench.cycle - 1);
  random_run(bench, run_length(bench.params) / 8, false);
}
