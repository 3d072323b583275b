// Top-level tests of the shadow self-test.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <stdexcept>
#include <vector>

#include "Vdky_top.h"
#include "review_cases.h"
#include "tests.h"

namespace {

using dky::Bench;
using dky::RunSetup;
using dky::SelfTestExpectation;
using dky::SelfTestStatus;
namespace reg = dky::reg;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

void run_to(Bench& bench, int64_t crossing) {
  while (bench.captured() < crossing) bench.step();
}

// TRAFFIC
double seed_probability(const dky::Params& params, double kept) {
  const int footprint = 3 * (1 + params.neighbors);
  return 1.0 - std::pow(1.0 - kept, 1.0 / footprint);
}

void cluster_stimulus(Bench& bench) {
  bench.adc.seed_probability = seed_probability(bench.params, 0.20);
  bench.adc.seed_low = 10;
  bench.adc.seed_high = 60;
  bench.adc.share = 0.05;
  bench.edge_probability = 0.03;
}

// SHADOW SETTINGS
// Samples over SHADOW_BASELINE. Every pulse rises and falls strictly, so that a pedestal
// that differs by a few LSB between replays cannot move a peak.
const int shape_table[4][16] = {
    {0, 0, 44, 80, 70, 61, 53, 47, 41, 36, 31, 27, 24, 21, 18, 16},
    {0, 0, 0, 25, 60, 35, 12, 4, 0, 0, 0, 0, 0, 0, 0, 0},
    {0, 55, 22, 6, 0, 0, 0, 0, 0, 48, 95, 40, 10, 0, 0, 0},
    {0, 0, 6, 11, 8, 3, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
};

struct ShadowPlan {
  bool enable = true;
  int start_bcid = 50;
  int period = 0;
  int select[4] = {0, 1, 2, 3};
  bool physics_entries = false;  // shadow lists also name physics channels and edge bits
  std::vector<std::pair<uint32_t, uint32_t>> writes;  // further staged registers
};

uint32_t st_ctrl(const ShadowPlan& plan) {
  uint32_t value = uint32_t(plan.enable) | uint32_t(plan.start_bcid) << 4 | uint32_t(plan.period) << 16;
  for (int j = 0; j < 4; j++) value |= uint32_t(plan.select[j]) << (24 + 2 * j);
  return value;
}

uint32_t entries(const std::vector<int>& list) {
  uint32_t word = 0xFFFFFFFF;
  for (size_t i = 0; i < list.size() && i < 4; i++)
    word = (word & ~(0xFFu << (8 * i))) | uint32_t(list[i] & 0xFF) << (8 * i);
  return word;
}

// Shadow 0 runs the short filter and shadow 2 has a higher threshold. Shadows 0 and 3 list each
// other, so shadow 3 keeps around the hits of shadow 0. No list names shadow 1 or 2, so a fault
// in either shows on that shadow alone.
void write_shadow_settings(Bench& bench, const ShadowPlan& plan) {
  const dky::Params& params = bench.params;
  bench.write(reg::ST_CTRL, st_ctrl(plan));
  for (int s = 0; s < 4; s++)
    for (int i = 0; i < 16; i++) bench.write(reg::ST_SHAPE + 4 * uint32_t(16 * s + i), uint32_t(shape_table[s][i]));
  bench.write(reg::channel(128, reg::CH_COEF_A), 57344);
  bench.write(reg::channel(128, reg::CH_COEF_B), 32768);
  bench.write(reg::channel(128, reg::CH_COEF_G), 4096);
  bench.write(reg::channel(130, reg::CH_THRESHOLD), 0x00500000 | 30);
  std::vector<std::vector<int>> lists = {{131}, {}, {}, {128}};
  if (plan.physics_entries) {
    const int last = params.channels - 1;
    lists = {{0, 0xE0, 131, 0xE8, 1, last, 0xE1, 0xEF},
             {2, 0xE9, 3, 0xE2, 4, 5, 6, 7},
             {last, 0xE3, 0xEA, 1, 9, 10, 11, 12},
             {0xE4, 128, 0xEB, 1, 2, 3, 4, 5}};
  }
  for (int j = 0; j < 4; j++) {
    std::vector<int> low(lists[size_t(j)].begin(), lists[size_t(j)].begin() + std::min<long>(4, long(lists[size_t(j)].size())));
    bench.write(reg::channel(128 + j, reg::CH_NEIGHBORS_0), entries(low));
    if (params.neighbors == 8 && lists[size_t(j)].size() > 4) {
      std::vector<int> high(lists[size_t(j)].begin() + 4, lists[size_t(j)].end());
      bench.write(reg::channel(128 + j, reg::CH_NEIGHBORS_1), entries(high));
    }
  }
}

// Staged registers as written since the reset
std::map<uint32_t, uint32_t> staged_registers(const Bench& bench) {
  std::map<uint32_t, uint32_t> staged;
  for (const dky::ApbWrite& write : bench.model.writes) {
    const dky::RegInfo info = dky::reg_info(bench.params, write.address);
    if (info.access != dky::REG_RW || !info.staged) continue;
    const uint32_t lanes = dky::strobe_lanes(write.strobe);
    const uint32_t address = write.address & 0xFFFC;
    const uint32_t old = staged.count(address) ? staged[address] : info.reset;
    staged[address] = ((old & ~lanes) | (write.data & lanes)) & info.mask;
  }
  return staged;
}

// Expected words and band from the model for the staged registers, written but not committed.
// The band is two counts wider than the pedestals seen, because the pedestal after a replay
// still creeps by a fraction of a count over the first replays after the acquisition.
SelfTestExpectation arm(Bench& bench, int64_t margin = 2048) {
  SelfTestExpectation expected;
  try {
    expected = dky::expected_results(bench.params, staged_registers(bench), dky::MODE_PEDESTAL, margin);
  } catch (const std::runtime_error& problem) {
    throw dky::Failure(problem.what());
  }
  for (int j = 0; j < 4; j++) bench.write(reg::ST_EXPECT_0 + 4 * uint32_t(j), expected.expect[j]);
  bench.write(reg::ST_PED_LOW, expected.ped_low);
  bench.write(reg::ST_PED_HIGH, expected.ped_high);
  std::printf("expected words %s %s %s %s, band %s to %s\n", hex(expected.expect[0]).c_str(),
              hex(expected.expect[1]).c_str(), hex(expected.expect[2]).c_str(), hex(expected.expect[3]).c_str(),
              hex(expected.ped_low).c_str(), hex(expected.ped_high).c_str());
  return expected;
}

// ALARM TRACE
struct AlarmTrace {
  std::vector<std::pair<uint64_t, bool>> changes;
  bool level = false;
  void clear() {
    changes.clear();
    level = false;
  }
};

std::shared_ptr<AlarmTrace> watch_alarm(Bench& bench) {
  auto trace = std::make_shared<AlarmTrace>();
  bench.cycle_hooks.push_back([trace](Bench& b) {
    const bool now = b.top->alarm;
    if (now == trace->level) return;
    trace->changes.push_back({b.cycle, now});
    trace->level = now;
  });
  return trace;
}

// SELF-TEST READBACK
// Runs the model on the record so far, waits for a point with no verdict or clear close
// ahead, and compares the counters, the sticky bit and the alarm with the model.
SelfTestStatus check_selftest(Bench& bench, const AlarmTrace& trace, const std::string& what) {
  dky::Model model(bench.params);
  for (int attempt = 0;; attempt++) {
    model = bench.model;
    model.crossings.resize(size_t(bench.captured() + 1));
    model.run();
    if (!model.selftest.changes_within(bench.cycle, bench.cycle + 80)) break;
    if (attempt > 20) throw dky::Failure(what + ": no quiet point for the self-test readback");
    bench.steps(40);
  }
  const dky::SelfTestModel& selftest = model.selftest;
  auto compare = [&](uint32_t address, uint32_t mask, uint32_t (*want)(const SelfTestStatus&), const char* name) {
    const dky::ApbResult result = bench.read(address);
    const SelfTestStatus status = selftest.status_at(bench.cycle - 1);
    const uint32_t expected = want(status);
    if (result.error || (result.data & mask) != expected)
      bench.error(what + ": " + name + " reads " + hex(result.data & mask) + (result.error ? " with PSLVERR" : "") +
                  ", expected " + hex(expected));
  };
  compare(reg::ST_COUNT, 0xFFFFFFFF, [](const SelfTestStatus& s) { return s.count_word(); }, "ST_COUNT");
  compare(reg::ST_MISMATCH_0, 0xFFFFFFFF, [](const SelfTestStatus& s) { return s.mismatch[0]; }, "ST_MISMATCH_0");
  compare(reg::ST_MISMATCH_0 + 4, 0xFFFFFFFF, [](const SelfTestStatus& s) { return s.mismatch[1]; }, "ST_MISMATCH_1");
  compare(reg::ST_MISMATCH_0 + 8, 0xFFFFFFFF, [](const SelfTestStatus& s) { return s.mismatch[2]; }, "ST_MISMATCH_2");
  compare(reg::ST_MISMATCH_0 + 12, 0xFFFFFFFF, [](const SelfTestStatus& s) { return s.mismatch[3]; }, "ST_MISMATCH_3");
  compare(reg::STICKY, 0x10, [](const SelfTestStatus& s) { return uint32_t(s.sticky) << 4; }, "STICKY.SELFTEST");
  compare(reg::STATUS, 0x8, [](const SelfTestStatus& s) { return uint32_t(s.sticky) << 3; }, "STATUS.alarm");

  // Alarm level, change by change
  std::vector<std::pair<uint64_t, bool>> predicted;
  for (const auto& change : selftest.sticky_changes())
    if (change.first <= bench.cycle) predicted.push_back(change);
  if (predicted != trace.changes) {
    const size_t count = std::max(predicted.size(), trace.changes.size());
    int listed = 0;
    for (size_t i = 0; i < count && listed < 4; i++) {
      const bool have_p = i < predicted.size(), have_s = i < trace.changes.size();
      if (have_p && have_s && predicted[i] == trace.changes[i]) continue;
      bench.error(what + ": alarm change " + std::to_string(i) + " seen " +
                  (have_s ? "in cycle " + std::to_string(trace.changes[i].first) + " to " +
                                std::to_string(trace.changes[i].second)
                          : std::string("never")) +
                  ", expected " +
                  (have_p ? "in cycle " + std::to_string(predicted[i].first) + " to " + std::to_string(predicted[i].second)
                          : std::string("none")));
      listed++;
    }
  }

  // Replays that the model finds different, for the log
  int listed = 0;
  for (const dky::Replay& replay : selftest.replays) {
    if (!replay.decided || replay.verdict_cycle > bench.cycle) continue;
    const dky::Config config = model.config_at(replay.start + dky::REPLAY_LENGTH - 1);
    for (int j = 0; j < 4 && listed < 8; j++) {
      const dky::ShadowCheck& check = replay.shadow[j];
      if (!check.mismatch) continue;
      listed++;
      std::printf("  replay at crossing %lld, shadow %d: hits %04X keeps %04X pedestal %s against %s, band %s to %s\n",
                  (long long)replay.start, j, check.hits, check.keeps, hex(uint32_t(check.accumulator)).c_str(),
                  hex(config.st_expect[j]).c_str(), hex(uint32_t(config.st_ped_low)).c_str(),
                  hex(uint32_t(config.st_ped_high)).c_str());
    }
  }

  const SelfTestStatus status = selftest.status_at(bench.cycle);
  std::printf("%s: %zu replays, checked %u, suppressed %u, mismatches %u %u %u %u, SELFTEST %d\n", what.c_str(),
              selftest.replays.size(), status.checked, status.suppressed, status.mismatch[0], status.mismatch[1],
              status.mismatch[2], status.mismatch[3], int(status.sticky));
  return status;
}

// Pedestal, noise and hit counter of the shadow channels, with the run mode OFF
void check_shadow_values(Bench& bench, const SelfTestExpectation* band) {
  const dky::Model& model = bench.model;
  for (int j = 0; j < 4; j++) {
    const int slot = bench.params.slot_of_index(128 + j);
    const uint32_t pedestal = uint32_t(model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF;
    const uint32_t noise = uint32_t(model.pedestal[size_t(slot)].noise) & 0xFFFF;
    const uint32_t hits = model.hit_count[size_t(slot)];
    const uint32_t a = bench.read(reg::lane_value(128 + j, reg::CH_PEDESTAL)).data;
    const uint32_t n = bench.read(reg::lane_value(128 + j, reg::CH_NOISE)).data;
    const uint32_t h = bench.read(reg::lane_value(128 + j, reg::CH_HIT_COUNT)).data;
    if (a != pedestal || n != noise || h != hits)
      bench.error("shadow " + std::to_string(j) + ": pedestal " + hex(a) + " noise " + hex(n) + " hits " +
                  std::to_string(h) + ", expected " + hex(pedestal) + " " + hex(noise) + " " + std::to_string(hits));
    if (band && (a < band->ped_low || a > band->ped_high))
      bench.error("shadow " + std::to_string(j) + ": pedestal " + hex(a) + " outside the band");
  }
}

// Physics pedestal, noise and hit counter, in channel order
std::vector<uint32_t> physics_readback(Bench& bench) {
  std::vector<uint32_t> values;
  for (int c = 0; c < bench.params.channels; c++)
    for (uint32_t offset : {reg::CH_PEDESTAL, reg::CH_NOISE, reg::CH_HIT_COUNT})
      values.push_back(bench.read(reg::lane_value(c, offset)).data);
  return values;
}

// COMMON FLOW
// Physics settings, then the shadow settings and expected results, both committed before the
// first strobe. The lanes start in PEDESTAL at crossing 1.
SelfTestExpectation begin(Bench& bench, const RunSetup& setup, const ShadowPlan& plan, AlarmTrace& trace,
                          int64_t margin = 2048) {
  bench.reset();
  trace.clear();
  dky::configure(bench, setup);
  for (const auto& [address, value] : plan.writes) bench.write(address, value);
  write_shadow_settings(bench, plan);
  const SelfTestExpectation expected = arm(bench, margin);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  return expected;
}

SelfTestStatus finish(Bench& bench, const AlarmTrace& trace, int latency, const SelfTestExpectation* band) {
  dky::drain_and_stop(bench, latency);
  dky::check_against_model(bench);
  dky::check_counters(bench);
  dky::check_lane_values(bench);
  check_shadow_values(bench, band);
  return check_selftest(bench, trace, "end of run");
}

// Frames whose status bit 4 differs from the model, with the changes of SELFTEST near them
void report_status_bits(const Bench& bench) {
  const dky::Model& model = bench.model;
  const auto changes = model.selftest.sticky_changes();
  for (size_t i = 0; i < bench.frames.size() && i < model.events.size(); i++) {
    const dky::Frame& frame = bench.frames[i];
    if (!frame.valid || frame.decoded.selftest == model.events[i].selftest) continue;
    std::printf("  frame %zu: H0 taken in cycle %llu, last word in cycle %llu, status bit 4 %d\n", i,
                (unsigned long long)model.frame_start[i], (unsigned long long)frame.done_cycle,
                int(frame.decoded.selftest));
    for (const auto& [cycle, level] : changes)
      if (cycle + 200 >= model.frame_start[i] && cycle <= model.frame_start[i] + 200)
        std::printf("    SELFTEST to %d from cycle %llu\n", int(level), (unsigned long long)cycle);
  }
}

RunSetup short_setup() {
  RunSetup setup;
  setup.orbit_length = 100;
  setup.latency = 32;
  return setup;
}

void expect_true(Bench& bench, bool condition, const std::string& message) {
  if (!condition) bench.error("model prediction: " + message);
}

}  // namespace

// REPLAYS, PLANTED DIFFERENCE AND REAL FAULTS
DKY_TEST(shadow) {
  bench.budget = 120000;
  auto trace = watch_alarm(bench);
  const RunSetup setup = short_setup();
  cluster_stimulus(bench);
  ShadowPlan plan;
  SelfTestExpectation expected = begin(bench, setup, plan, *trace);
  bench.run_crossings(150);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.l1a_rate = 1.0 / 40;
  bench.run_crossings(400);
  SelfTestStatus status = check_selftest(bench, *trace, "expected values from the model");
  expect_true(bench, status.checked >= 12 && status.suppressed == 4 && !status.sticky,
              "the first replay is suppressed by the acquisition and the others pass");

  // Planted difference in the expected words of shadows 0 and 3
  bench.write(reg::ST_EXPECT_0, expected.expect[0] ^ 0x1);
  bench.write(reg::ST_EXPECT_0 + 12, expected.expect[3] ^ 0x80000000);
  bench.commit();
  bench.run_crossings(300);
  SelfTestStatus planted = check_selftest(bench, *trace, "planted difference");
  expect_true(bench, planted.mismatch[0] >= 2 && planted.mismatch[0] == planted.mismatch[3] &&
                         planted.mismatch[1] == 0 && planted.mismatch[2] == 0 && planted.sticky,
              "planted differences counted on shadows 0 and 3 only");

  // Each step below commits at the next BCID 0, so the replay before it still runs with the
  // values of the step before


  // Threshold of shadow 2 raised over its pulses
  bench.write(reg::ST_EXPECT_0, expected.expect[0]);
  bench.write(reg::ST_EXPECT_0 + 12, expected.expect[3]);
  bench.write(reg::channel(130, reg::CH_THRESHOLD), 0x00500000 | 120);
  bench.commit();
  bench.run_crossings(300);
  SelfTestStatus threshold = check_selftest(bench, *trace, "threshold fault on shadow 2");
  expect_true(bench, threshold.mismatch[2] >= 2 && threshold.mismatch[1] == 0,
              "threshold fault counted on shadow 2 only");

  // Gain of shadow 1 halved, threshold of shadow 2 restored
  bench.write(reg::channel(130, reg::CH_THRESHOLD), 0x00500000 | 30);
  bench.write(reg::channel(129, reg::CH_COEF_G), 0x200);
  bench.commit();
  bench.run_crossings(300);
  SelfTestStatus gain = check_selftest(bench, *trace, "gain fault on shadow 1");
  expect_true(bench, gain.mismatch[1] >= 2 && gain.mismatch[0] == threshold.mismatch[0] &&
                         gain.mismatch[3] == threshold.mismatch[3],
              "gain fault counted on shadow 1 only");

  // Sticky bit cleared while the fault stays. The counters are cleared once no event is in
  // flight, so the trigger counters read zero at the end.
  bench.write(reg::STICKY, 0x10);
  bench.run_crossings(250);
  bench.l1a_rate = 0;
  bench.run_crossings(setup.latency + 40);
  bench.write(reg::COUNTER_CLEAR, 1);
  bench.run_crossings(150);
  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  report_status_bits(bench);
  for (uint32_t address : {reg::ACCEPTED, reg::REJECTED_MODE, reg::REJECTED_FULL, reg::REJECTED_SPACING,
                           reg::OUTSTANDING}) {
    const uint32_t seen = bench.read(address).data;
    if (seen != 0) bench.error("register " + hex(address) + " reads " + hex(seen) + " after COUNTER_CLEAR");
  }
  const uint32_t events = bench.read(reg::EVENT_COUNT).data;
  if (events != bench.model.event_counter)
    bench.error("EVENT_COUNT reads " + hex(events) + ", expected " + hex(bench.model.event_counter));
  dky::check_lane_values(bench);
  check_shadow_values(bench, nullptr);
  check_selftest(bench, *trace, "end of run");
}

// TRANSPARENCY
// The same stimulus with the self-test enabled and disabled: physics frames and readback must
// be equal, and each run must match the model.
DKY_TEST(shadow_transparency) {
  bench.budget = 120000;
  auto trace = watch_alarm(bench);
  RunSetup setup = short_setup();
  cluster_stimulus(bench);
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  const std::mt19937_64 engine = bench.random.engine();
  const uint64_t phase = bench.cycle % 11;
  std::vector<std::vector<uint32_t>> frames[2];
  std::vector<uint32_t> readback[2];
  for (int run = 0; run < 2; run++) {
    while (bench.cycle % 11 != phase) bench.step();
    bench.random.engine() = engine;
    for (auto& list : bench.adc.pulses) list.clear();
    for (auto& list : bench.adc.seeds) list.clear();
    ShadowPlan plan;
    plan.enable = run == 0;
    begin(bench, setup, plan, *trace);
    bench.run_crossings(150);
    dky::set_mode(bench, dky::MODE_RUN);
    bench.l1a_rate = 1.0 / 40;
    bench.run_crossings(700);
    const std::string what = run == 0 ? "enabled" : "disabled";
    const SelfTestStatus status = finish(bench, *trace, setup.latency, nullptr);
    expect_true(bench, run == 0 ? status.checked >= 24 && !status.sticky : status.count_word() == 0,
                "replays checked without a mismatch when enabled, none when disabled");
    for (const auto& frame : bench.frames) frames[run].push_back(frame.words);
    readback[run] = physics_readback(bench);
    std::printf("self-test %s: %zu frames\n", what.c_str(), frames[run].size());
  }
  if (frames[0].size() != frames[1].size())
    bench.error(std::to_string(frames[0].size()) + " frames with the self-test, " + std::to_string(frames[1].size()) +
                " without");
  for (size_t i = 0; i < std::min(frames[0].size(), frames[1].size()); i++)
    if (frames[0][i] != frames[1][i]) {
      bench.error("frame " + std::to_string(i) + " differs between the runs with and without the self-test");
      break;
    }
  for (size_t i = 0; i < readback[0].size() && i < readback[1].size(); i++)
    if (readback[0][i] != readback[1][i]) {
      bench.error("channel " + std::to_string(i / 3) + " readback word " + std::to_string(i % 3) +
                  " differs between the runs: " + hex(readback[0][i]) + " and " + hex(readback[1][i]));
      break;
    }
}

// PEDESTAL MODE
DKY_TEST(shadow_pedestal) {
  bench.budget = 100000;
  auto trace = watch_alarm(bench);
  RunSetup setup = short_setup();
  cluster_stimulus(bench);
  ShadowPlan plan;
  plan.start_bcid = 63;
  plan.writes = {{reg::PEDESTAL, 7 | 1 << 4}};
  const SelfTestExpectation expected = begin(bench, setup, plan, *trace);
  bench.l1a_rate = 1.0 / 40;
  bench.run_crossings(1300);
  const SelfTestStatus status = check_selftest(bench, *trace, "PEDESTAL mode");
  expect_true(bench, status.checked >= 40 && status.suppressed == 4 && !status.sticky,
              "replays in PEDESTAL mode pass after the first");
  finish(bench, *trace, setup.latency, &expected);
}

// ORBIT WRAP
DKY_TEST(shadow_orbit_wrap) {
  bench.budget = 100000;
  auto trace = watch_alarm(bench);
  RunSetup setup = short_setup();
  setup.orbit_length = 40;
  cluster_stimulus(bench);
  bench.bcr_at_orbit_wrap = true;
  ShadowPlan plan;
  plan.start_bcid = 39;
  begin(bench, setup, plan, *trace);
  bench.run_crossings(100);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.l1a_rate = 1.0 / 20;
  bench.run_crossings(300);
  SelfTestStatus status = check_selftest(bench, *trace, "replays across the wrap of a 40-crossing orbit");
  expect_true(bench, status.checked >= 24 && !status.sticky, "replays across the wrap pass");

  // A 20-crossing orbit: every other opportunity falls inside a replay
  bench.bcr_at_orbit_wrap = false;
  plan.start_bcid = 19;
  bench.write(reg::ORBIT_LEN, 20);
  bench.write(reg::ST_CTRL, st_ctrl(plan));
  bench.commit();
  bench.orbit_length = 20;
  bench.run_crossings(300);
  const SelfTestStatus skipped = check_selftest(bench, *trace, "20-crossing orbit");

  // Countdown of one: a replay every third opportunity
  plan.period = 1;
  bench.write(reg::ST_CTRL, st_ctrl(plan));
  bench.commit();
  bench.run_crossings(300);
  const SelfTestStatus counted = check_selftest(bench, *trace, "20-crossing orbit with PERIOD 1");
  expect_true(bench, skipped.checked > status.checked && counted.checked > skipped.checked && !counted.sticky,
              "replays go on with the short orbit");
  finish(bench, *trace, setup.latency, nullptr);
}

// COMMITS DURING AND OUTSIDE A REPLAY
// Each step commits a new shape 1 with its expected results. The commit lands at BCID 0, so
// START_BCID sets where it falls in the replay before it: 30 outside, 90 at t_0 + 10, 77 at
// t_0 + 23, 76 at t_0 + 24, and 0 at t_0 of the replay that it starts.
DKY_TEST(shadow_commit) {
  bench.budget = 140000;
  auto trace = watch_alarm(bench);
  RunSetup setup = short_setup();
  cluster_stimulus(bench);
  ShadowPlan plan;
  plan.start_bcid = 30;
  begin(bench, setup, plan, *trace);
  bench.run_crossings(100);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.l1a_rate = 1.0 / 40;
  bench.run_crossings(200);
  SelfTestStatus before = check_selftest(bench, *trace, "before the commits");

  const int variants[2][16] = {
      {0, 0, 0, 30, 70, 40, 15, 5, 0, 0, 0, 0, 0, 0, 0, 0},
      {0, 0, 50, 12, 0, 0, 0, 0, 0, 0, 27, 64, 33, 9, 0, 0},
  };
  int step = 0;
  auto commit_shape = [&](int start_bcid) {
    plan.start_bcid = start_bcid;
    bench.write(reg::ST_CTRL, st_ctrl(plan));
    const int* shape = variants[step++ % 2];
    for (int i = 0; i < 16; i++) bench.write(reg::ST_SHAPE + 4 * uint32_t(16 + i), uint32_t(shape[i]));
    arm(bench);
    bench.commit();
  };
  commit_shape(30);
  bench.run_crossings(150);
  SelfTestStatus outside = check_selftest(bench, *trace, "shape committed outside a replay");
  expect_true(bench, outside.checked > before.checked && outside.suppressed == before.suppressed,
              "a commit outside the window suppresses nothing");

  for (int start : {90, 90, 77, 77, 76, 76, 0, 0}) commit_shape(start);
  bench.run_crossings(150);
  const SelfTestStatus after = check_selftest(bench, *trace, "commits at the window edges");
  expect_true(bench, after.suppressed - outside.suppressed == 4 * 4 && !after.sticky,
              "four replays suppressed by commits, at t_0 + 10 twice and t_0 + 23 twice");
  finish(bench, *trace, setup.latency, nullptr);
}

// ACQUISITION, MASK AND RUN MODE OFF
DKY_TEST(shadow_acquire_off) {
  bench.budget = 100000;
  auto trace = watch_alarm(bench);
  RunSetup setup = short_setup();
  cluster_stimulus(bench);
  ShadowPlan plan;
  plan.start_bcid = 20;
  begin(bench, setup, plan, *trace);
  run_to(bench, 300);
  SelfTestStatus first = check_selftest(bench, *trace, "first replay while acquiring");
  expect_true(bench, first.suppressed == 4 && first.checked == 8, "the replay at crossing 20 is suppressed");

  // OFF from t_0 + 5 of the replay at 320 to crossing 400, so that the replay at 420 meets
  // the new acquisition
  run_to(bench, 325);
  dky::set_mode(bench, dky::MODE_OFF);
  run_to(bench, 400);
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  run_to(bench, 560);
  SelfTestStatus off = check_selftest(bench, *trace, "run mode OFF in mid-replay");
  expect_true(bench, off.suppressed == 12 && off.checked == 12, "replays at 320 and 420 suppressed, 520 checked");

  // Shadow 1 masked for one orbit, then unmasked, which starts its acquisition
  bench.write(reg::channel(129, reg::CH_CTRL), 1);
  bench.commit();
  bench.write(reg::channel(129, reg::CH_CTRL), 0);
  bench.commit();
  bench.run_crossings(250);
  const SelfTestStatus mask = check_selftest(bench, *trace, "shadow 1 masked, then acquiring");
  expect_true(bench, !mask.sticky && mask.suppressed == off.suppressed + 2, "shadow 1 alone suppressed twice");
  finish(bench, *trace, setup.latency, nullptr);
}

// RESYNC, BCR AND A MODE CHANGE IN MID-REPLAY
DKY_TEST(shadow_resync) {
  bench.budget = 100000;
  auto trace = watch_alarm(bench);
  RunSetup setup = short_setup();
  cluster_stimulus(bench);
  ShadowPlan plan;
  plan.start_bcid = 40;
  plan.period = 2;
  begin(bench, setup, plan, *trace);
  bench.run_crossings(100);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.l1a_rate = 1.0 / 40;

  // Replays start at 40 and 340; RESYNC at 345 clears the countdown, so the next one is at 385
  bench.scripted[345].resync = true;
  bench.scripted[390].bcr = true;
  run_to(bench, 500);
  const SelfTestStatus resync = check_selftest(bench, *trace, "RESYNC and BCR in mid-replay");
  expect_true(bench, resync.checked == 8 && resync.suppressed == 4 && !resync.sticky,
              "the replays at 340 and 385 are checked and pass");

  // Opportunities at 430 and 530 count down; the replay at 630 meets PEDESTAL and RUN
  run_to(bench, 633);
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  run_to(bench, 638);
  dky::set_mode(bench, dky::MODE_RUN);
  run_to(bench, 700);
  const SelfTestStatus mode = check_selftest(bench, *trace, "PEDESTAL and RUN in mid-replay");
  expect_true(bench, mode.checked == 12 && !mode.sticky, "the replay at 630 is checked and passes");
  finish(bench, *trace, setup.latency, nullptr);
}

// REALIGNMENT IN MID-REPLAY
// The testbench record restarts with the moved strobe, so the model covers the run up to the
// slip, and the rest follows the schedule by crossing count: crossing k of the new record is
// crossing n + 1 + k of the block, where n is the last capture before the slip.
DKY_TEST(shadow_realign) {
  bench.budget = 100000;
  auto trace = watch_alarm(bench);
  RunSetup setup = short_setup();
  setup.orbit_length = 120;
  setup.edges = false;
  ShadowPlan plan;
  plan.start_bcid = 30;
  begin(bench, setup, plan, *trace, 4096);
  run_to(bench, 300);
  check_selftest(bench, *trace, "before the slip");

  // Slip at phase 4 of P(t_0 + 5) of the replay at 390
  run_to(bench, 395);
  bench.wait_phase(4);
  const int64_t last = bench.captured();
  dky::Model model = bench.model;
  model.crossings.resize(size_t(last + 1));
  model.run();
  const SelfTestStatus before = model.selftest.status_at(bench.cycle);
  dky::ScheduleState state = model.selftest.state;
  const int64_t cut = state.last_start;
  const uint32_t bcid_last = model.bcid[size_t(last)];
  bench.start_strobes();

  // Replays after the slip, each passing, and the one in progress suppressed
  const int64_t span = 500;
  run_to(bench, span);
  struct Verdict {
    uint64_t cycle;
    bool suppressed;
  };
  std::vector<Verdict> verdicts = {
      {bench.capture_cycle(cut + dky::VERDICT_AFTER - (last + 1)) + dky::VERDICT_SHOWS, true}};
  for (int64_t k = 0; k <= span; k++) {
    const int64_t crossing = last + 1 + k;
    dky::ScheduleInput input;
    input.enable = true;
    input.running = true;
    input.bcid = int((bcid_last + uint32_t(k + 1)) % uint32_t(setup.orbit_length));
    input.start_bcid = plan.start_bcid;
    if (state.step(crossing, input))
      verdicts.push_back({bench.capture_cycle(k + dky::VERDICT_AFTER) + dky::VERDICT_SHOWS, false});
  }
  while (true) {
    bool near = false;
    for (const Verdict& v : verdicts) near = near || (v.cycle >= bench.cycle && v.cycle <= bench.cycle + 80);
    if (!near) break;
    bench.steps(40);
  }
  SelfTestStatus expected = before;
  for (const Verdict& v : verdicts) {
    if (v.cycle > bench.cycle) continue;
    (v.suppressed ? expected.suppressed : expected.checked) += 4;
  }
  const uint32_t count = bench.read(reg::ST_COUNT).data;
  if (count != expected.count_word())
    bench.error("after the slip: ST_COUNT reads " + hex(count) + ", expected " + hex(expected.count_word()));
  for (int j = 0; j < 4; j++) {
    const uint32_t seen = bench.read(reg::ST_MISMATCH_0 + 4 * uint32_t(j)).data;
    if (seen != 0) bench.error("after the slip: ST_MISMATCH_" + std::to_string(j) + " reads " + hex(seen));
  }
  const uint32_t sticky = bench.read(reg::STICKY).data;
  if ((sticky & 0x12) != 0x02) bench.error("after the slip: STICKY reads " + hex(sticky) + ", expected REALIGN alone of bits 1 and 4");
  if (bench.read(0x012C).data != 1) bench.error("after the slip: PHASE_REALIGNS is not 1");
  if (!trace->changes.empty()) bench.error("alarm raised in a run without a mismatch");
  std::printf("after the slip: ST_COUNT %s, %zu verdicts after the slip\n", hex(count).c_str(), verdicts.size());
}

// MAP ISOLATION
// Physics lists name the shadow channels and shadow lists name physics channels and edge bits.
// Neither may count: physics frames and pedestals follow the model, which ignores them, and the
// shadows pass with expected results formed with no physics hit.
DKY_TEST(shadow_isolation) {
  bench.budget = 120000;
  auto trace = watch_alarm(bench);
  RunSetup setup = short_setup();
  cluster_stimulus(bench);
  ShadowPlan plan;
  plan.physics_entries = true;
  bench.reset();
  trace->clear();
  dky::configure(bench, setup);
  const dky::Params& params = bench.params;
  for (int c = 0; c < params.channels; c++) {
    const int word = params.neighbors == 8 ? 1 : 0;
    const uint32_t shadow = uint32_t(128 + c % 4);
    bench.write(reg::channel(c, word ? reg::CH_NEIGHBORS_1 : reg::CH_NEIGHBORS_0),
                (bench.map.neighbor_word(c, word) & 0x00FFFFFF) | shadow << 24);
  }
  write_shadow_settings(bench, plan);
  arm(bench);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(150);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.l1a_rate = 1.0 / 40;
  bench.run_crossings(1200);
  const SelfTestStatus status = finish(bench, *trace, setup.latency, nullptr);
  expect_true(bench, status.checked >= 40 && !status.sticky, "shadows pass beside physics hits");
}

// CLEARS ON THE VERDICT EDGE
namespace {

// Completes a write of a global register in the given cycle. A write of probe_data to the same
// register at the same phase five periods earlier gives the wait states to allow for.
void write_in_cycle(Bench& bench, uint64_t cycle, uint32_t address, uint32_t data, uint32_t probe_data) {
  const uint64_t probe = cycle - 55;
  if (bench.cycle + 2 > probe) throw dky::Failure("too late to place the write of " + hex(address));
  while (bench.cycle + 1 < probe) bench.step();
  const int waits = bench.write(address, probe_data).waits;
  while (bench.cycle + 1 + uint64_t(waits) < cycle) bench.step();
  bench.write(address, data);
  const uint64_t done = bench.model.writes.back().cycle;
  if (done != cycle)
    bench.error("write of " + hex(address) + " completed in cycle " + std::to_string(done) + ", not in cycle " +
                std::to_string(cycle) + " as placed");
}

}  // namespace

// Each write of COUNTER_CLEAR or STICKY lands one cycle before, on, or one cycle after the edge
// that ends phase 0 of P(t_15 + 9), on a replay whose shadow 0 carries a planted difference.
DKY_TEST(counter_clear_edge) {
  bench.budget = 120000;
  auto trace = watch_alarm(bench);
  const RunSetup setup = short_setup();
  cluster_stimulus(bench);
  ShadowPlan plan;
  bench.reset();
  trace->clear();
  dky::configure(bench, setup);
  write_shadow_settings(bench, plan);
  const SelfTestExpectation expected = arm(bench);
  bench.write(reg::ST_EXPECT_0, expected.expect[0] ^ 0x1);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  run_to(bench, 200);
  check_selftest(bench, *trace, "before the clears");

  struct Landing {
    uint32_t address, data;
    int delta;
  };
  const Landing landings[] = {{reg::COUNTER_CLEAR, 1, -1}, {reg::COUNTER_CLEAR, 1, 0}, {reg::COUNTER_CLEAR, 1, 1},
                              {reg::STICKY, 0x10, -1},     {reg::STICKY, 0x10, 0},     {reg::STICKY, 0x10, 1}};
  for (const Landing& landing : landings) {
    int64_t t0 = bench.captured() + 10;
    while (t0 % setup.orbit_length != plan.start_bcid) t0++;
    const uint64_t edge = bench.capture_cycle(t0 + dky::VERDICT_AFTER) + 1;
    const bool clear = landing.address == reg::COUNTER_CLEAR;
    const std::string what = std::string(clear ? "COUNTER_CLEAR" : "STICKY") + " at verdict edge " +
                             (landing.delta < 0 ? "- 1" : landing.delta > 0 ? "+ 1" : "+ 0") + ", replay at " +
                             std::to_string(t0);
    write_in_cycle(bench, edge + uint64_t(int64_t(landing.delta)), landing.address, landing.data, clear ? 1 : 0);
    bench.steps(30);

    // The replay is checked, differs on shadow 0 alone and shows its verdict after that edge
    dky::Model model = bench.model;
    model.crossings.resize(size_t(bench.captured() + 1));
    model.run();
    const dky::Replay* replay = nullptr;
    for (const dky::Replay& r : model.selftest.replays)
      if (r.start == t0) replay = &r;
    expect_true(bench, replay && replay->decided && replay->verdict_cycle == edge + 1,
                what + ": the verdict shows from the cycle after the edge");
    if (replay)
      for (int j = 0; j < 4; j++)
        expect_true(bench, !replay->shadow[j].suppressed && replay->shadow[j].mismatch == (j == 0),
                    what + ": shadow " + std::to_string(j) + " checked, with a difference on shadow 0 only");

    // Readback against the rule: a clear on the edge wins over the count, a STICKY clear on
    // the edge loses to the verdict
    const uint32_t count = bench.read(reg::ST_COUNT).data;
    const uint32_t mismatch = bench.read(reg::ST_MISMATCH_0).data;
    const uint32_t sticky = bench.read(reg::STICKY).data & 0x10;
    if (clear) {
      const uint32_t want_count = landing.delta < 0 ? 4 : 0, want_mismatch = landing.delta < 0 ? 1 : 0;
      if (count != want_count || mismatch != want_mismatch)
        bench.error(what + ": ST_COUNT " + hex(count) + " ST_MISMATCH_0 " + hex(mismatch) + ", expected " +
                    hex(want_count) + " and " + hex(want_mismatch));
    } else {
      const uint32_t want = landing.delta <= 0 ? 0x10 : 0;
      if (sticky != want) bench.error(what + ": STICKY.SELFTEST reads " + hex(sticky) + ", expected " + hex(want));
    }
    check_selftest(bench, *trace, what);
  }
  finish(bench, *trace, setup.latency, nullptr);

  // Every other counter whose event the ports can time, from a fresh reset
  dky::monitor::clear_landings(bench);
}
