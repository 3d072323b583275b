// Reset values, counters, commit timing and phase-lock tests.
#include <algorithm>
#include <cstdio>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RegInfo;
using dky::review::hex;
using dky::review::read;
namespace reg = dky::reg;

// SHARED STEPS
void run_to(Bench& bench, int64_t crossing) {
  while (bench.captured() < crossing) bench.step();
}

void expect_value(Bench& bench, uint32_t address, uint32_t value, const std::string& what) {
  const dky::ApbResult result = bench.read(address);
  if (result.error || result.data != value)
    bench.error(what + ": " + hex(address) + " reads " + hex(result.data) + (result.error ? " with PSLVERR" : "") +
                ", expected " + hex(value));
}

std::vector<int> sample_channels(const dky::Params& params) { return {0, params.channels - 1, 128, 131}; }

// Every mapped register of the global map, the self-test block and a few channels
std::vector<uint32_t> map_addresses(const dky::Params& params) {
  std::vector<uint32_t> list;
  for (uint32_t a = 0; a < 0x200; a += 4) list.push_back(a);
  for (uint32_t a = reg::ST_SHAPE; a < reg::ST_SHAPE + 0x100; a += 4) list.push_back(a);
  for (int index : sample_channels(params)) {
    for (uint32_t offset = 0; offset < reg::CH_STRIDE; offset += 4) list.push_back(reg::channel(index, offset));
    for (uint32_t offset = 0; offset < reg::LANE_STRIDE; offset += 4) list.push_back(reg::lane_value(index, offset));
  }
  std::vector<uint32_t> mapped;
  for (uint32_t address : list)
    if (dky::reg_info(params, address).access != dky::REG_NONE) mapped.push_back(address);
  return mapped;
}

void check_reset_map(Bench& bench, const std::string& when) {
  int checked = 0;
  for (uint32_t address : map_addresses(bench.params)) {
    const RegInfo info = dky::reg_info(bench.params, address);
    expect_value(bench, address, info.access == dky::REG_WO ? 0 : info.reset, "reset value " + when);
    checked++;
  }
  std::printf("%s: %d reset values read\n", when.c_str(), checked);
}

// Staged values that differ from the reset value in every defined bit, left uncommitted
void write_inverted(Bench& bench) {
  for (uint32_t address : map_addresses(bench.params)) {
    const RegInfo info = dky::reg_info(bench.params, address);
    if (info.access != dky::REG_RW || !info.staged) continue;
    bench.write(address, ~info.reset & info.mask);
  }
}

void add_pulses(Bench& bench, const std::vector<int>& channels, int64_t crossing, double amplitude) {
  for (int channel : channels) bench.adc.add_pulse(channel, crossing, amplitude);
}

uint32_t frame_status(const dky::Frame& frame) {
  return frame.words.size() >= 2 ? frame.words[frame.words.size() - 2] & 0x3F : 0xFFFFFFFF;
}

bool shipped(const dky::Frame& frame, int channel) {
  for (const auto& entry : frame.decoded.shipped)
    if (entry.channel == channel) return true;
  return false;
}

// Reads the BCID and orbit mid-period, checked against the model once it has run
struct PositionRead {
  int64_t crossing;
  uint32_t bcid, orbit;
};

PositionRead read_position(Bench& bench) {
  bench.wait_phase(3);
  PositionRead position;
  position.crossing = bench.captured();
  position.bcid = read(bench, reg::BCID);
  position.orbit = read(bench, reg::ORBIT);
  if (bench.captured() != position.crossing) bench.error("position read crossed a capture");
  return position;
}

void check_positions(Bench& bench, const std::vector<PositionRead>& reads) {
  for (const PositionRead& position : reads) {
    const size_t n = size_t(position.crossing);
    if (n >= bench.model.bcid.size()) continue;
    if (position.bcid != bench.model.bcid[n] || position.orbit != bench.model.orbit[n])
      bench.error("crossing " + std::to_string(n) + ": BCID " + std::to_string(position.bcid) + " orbit " +
                  std::to_string(position.orbit) + ", expected " + std::to_string(bench.model.bcid[n]) + " and " +
                  std::to_string(bench.model.orbit[n]));
  }
}

void finish(Bench& bench, int latency) {
  dky::drain_and_stop(bench, latency);
  dky::check_against_model(bench);
  dky::check_counters(bench);
  dky::check_lane_values(bench);
}

}  // namespace

// RESET VALUES
DKY_TEST(reg_reset_values) {
  bench.budget = 60000;
  const dky::Params& params = bench.params;
  bench.reset(6, true);
  check_reset_map(bench, "after reset");

  // Active copies at their reset values, nothing written
  for (int index : sample_channels(params)) expect_value(bench, reg::lane_value(index, reg::CH_STATUS), 0, "unlocked status");
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_RUN);
  const int latency = params.latency_depth;
  const int64_t first = latency + 90;
  const std::vector<int> pulsed = {0, params.channels - 1, params.channels / 2};
  for (int64_t t0 = first - latency; t0 < first - latency + 60; t0 += 20) add_pulses(bench, pulsed, t0 - 1, 80);
  for (int64_t t0 = first - latency; t0 < first - latency + 60; t0 += 20) {
    dky::review::l1a_at(bench, t0 + latency);
    dky::review::l1a_at(bench, t0 + latency + 1);  // minimum spacing of one crossing
  }
  bench.scripted[first - 30].cal = true;
  bench.scripted[first - 10].cal = true;
  run_to(bench, first + 70);
  expect_value(bench, reg::ACCEPTED, 6, "both triggers of each pair accepted");
  finish(bench, latency);

  // Staged writes then a reset in mid-traffic
  write_inverted(bench);
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.scripted[bench.captured() + 3].l1a = true;
  bench.run_crossings(30);
  bench.reset(3);
  check_reset_map(bench, "after a reset in mid-traffic");
}

// COUNTERS
DKY_TEST(counters) {
  bench.budget = 60000;
  bench.reset();
  bench.orbit_length = 100;
  bench.write(reg::ORBIT_LEN, 100);
  bench.write(reg::LATENCY, 16);
  bench.write(reg::WINDOW, 7 | 2 << 4 | 1 << 8);
  bench.write(reg::TRIGGER, 3);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);

  // Rejections outside RUN and stray strobes
  for (int64_t t : {20, 30, 40}) dky::review::l1a_at(bench, t);
  bench.stray_strobes.insert(bench.capture_cycle(25) + 1 + 3);
  bench.stray_strobes.insert(bench.capture_cycle(55) + 1 + 7);
  run_to(bench, 90);
  dky::set_mode(bench, dky::MODE_RUN);

  // Spacing and BCR alignment
  for (int64_t t : {120, 121, 123, 124, 126}) dky::review::l1a_at(bench, t);
  for (int64_t t : {130, 160, 260}) bench.scripted[t].bcr = true;
  std::vector<PositionRead> positions;
  run_to(bench, 140);
  positions.push_back(read_position(bench));
  run_to(bench, 265);
  positions.push_back(read_position(bench));
  dky::review::drain(bench);

  // Full queue with the link stalled, and truncation
  bench.ready_pattern = dky::READY_STALLED;
  const int64_t stall = bench.captured() + 5;
  for (int k = 0; k < 18; k++) dky::review::l1a_at(bench, stall + 4 * k);
  run_to(bench, stall + 4 * 18 + 4);
  expect_value(bench, reg::OUTSTANDING, 16, "outstanding with the link stalled");
  const uint32_t status = read(bench, reg::STATUS);
  if ((status >> 4 & 0x1F) != 16) bench.error("STATUS reads " + hex(status) + ", expected 16 outstanding");
  const uint32_t high_water = read(bench, reg::DR_HIGH_WATER);
  if (high_water == 0 || high_water > 256) bench.error("DR_HIGH_WATER reads " + hex(high_water) + " with the link stalled");
  bench.ready_pattern = dky::READY_ALWAYS;
  dky::review::drain(bench);
  dky::drain_and_stop(bench, 16);
  positions.push_back(read_position(bench));

  // Hand counts, checked against the model as well
  const dky::ScoreboardResult result = dky::check_against_model(bench);
  check_positions(bench, positions);
  int truncated = 0;
  for (const dky::Frame& frame : bench.frames) truncated += frame.valid && frame.decoded.truncated;
  if (truncated == 0) bench.error("no frame was truncated");
  const dky::Model& model = bench.model;
  const std::pair<const char*, std::pair<uint32_t, uint32_t>> hand[] = {
      {"accepted", {19, model.accepted}},          {"rejected for mode", {3, model.rejected_mode}},
      {"rejected full", {2, model.rejected_full}}, {"rejected for spacing", {2, model.rejected_spacing}},
      {"BCR misaligned", {2, model.bcr_misaligned}}, {"event counter", {26, model.event_counter}},
  };
  for (const auto& [what, values] : hand)
    if (values.first != values.second)
      bench.error(std::string("model counts ") + std::to_string(values.second) + " " + what + ", by hand " +
                  std::to_string(values.first));

  const std::pair<uint32_t, uint32_t> expected[] = {
      {reg::ACCEPTED, 19},
      {reg::REJECTED_MODE, 3},
      {reg::REJECTED_FULL, 2},
      {reg::REJECTED_SPACING, 2},
      {reg::TRUNCATED_EVENTS, uint32_t(truncated)},
      {dky::review::LB_CORRECTED, 0},
      {dky::review::LB_UNCORRECTABLE, 0},
      {dky::review::DR_CORRECTED, 0},
      {dky::review::DR_UNCORRECTABLE, 0},
      {dky::review::TMR_CORRECTED, 0},
      {dky::review::STROBE_PHASE_ERRORS, 2},
      {dky::review::PHASE_REALIGNS, 0},
      {0x0130, 2},
      {reg::EVENT_COUNT, 26},
      {reg::OUTSTANDING, 0},
      {reg::STICKY, 0x1C1},
  };
  for (const auto& [address, value] : expected) expect_value(bench, address, value, "after traffic");
  std::printf("frames %d, truncated %d, high water %u\n", result.frames_checked, truncated, high_water);

  // Clear
  bench.write(reg::COUNTER_CLEAR, 0);
  for (uint32_t address = 0x0100; address <= reg::DR_HIGH_WATER; address += 4)
    expect_value(bench, address, 0, "after COUNTER_CLEAR");
  expect_value(bench, reg::EVENT_COUNT, 26, "event counter after COUNTER_CLEAR");
  expect_value(bench, reg::STICKY, 0x1C1, "sticky bits after COUNTER_CLEAR");
  bench.write(reg::STICKY, 0x1FF);
  expect_value(bench, reg::STICKY, 0, "sticky bits after clearing");
}

// DROPPED-BEFORE FLAG
DKY_TEST(dropped_before) {
  bench.budget = 60000;
  bench.reset();
  bench.write(reg::LATENCY, 16);
  bench.write(reg::TRIGGER, 4);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  dky::review::l1a_at(bench, 30);
  run_to(bench, 80);
  dky::set_mode(bench, dky::MODE_RUN);

  // Rejection for mode, then for spacing, each followed by idle crossings
  for (int64_t t : {130, 150, 170, 172, 220, 240}) dky::review::l1a_at(bench, t);
  run_to(bench, 260);
  finish(bench, 16);

  const bool wanted[] = {true, false, false, true, false};
  if (bench.frames.size() != 5) bench.error(std::to_string(bench.frames.size()) + " frames, expected 5");
  for (size_t i = 0; i < std::min<size_t>(bench.frames.size(), 5); i++) {
    const bool seen = frame_status(bench.frames[i]) >> 2 & 1;
    if (seen != wanted[i])
      bench.error("frame " + std::to_string(i) + ": dropped-before is " + std::to_string(seen) + ", expected " +
                  std::to_string(wanted[i]));
  }
}

// CHANNEL COMMIT
DKY_TEST(commit_channel) {
  bench.budget = 60000;
  const int masked = 5, noise_mode = 6, raised = 7, reference = 3;
  const std::vector<int> pulsed = {reference, masked, noise_mode, raised};
  bench.reset();
  bench.orbit_length = 64;
  bench.write(reg::ORBIT_LEN, 64);
  bench.write(reg::LATENCY, 16);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  run_to(bench, 90);
  dky::set_mode(bench, dky::MODE_RUN);

  // Staged channel writes, then traffic on the old values
  bench.write(reg::channel(masked, reg::CH_CTRL), 1);
  bench.write(reg::channel(noise_mode, reg::CH_CTRL), 2);
  bench.write(reg::channel(raised, reg::CH_THRESHOLD), 0x00500FFF);
  const int64_t old_start = bench.captured() + 20;
  for (int64_t peak = old_start; peak < old_start + 100; peak += 20) {
    add_pulses(bench, pulsed, peak - 1, 60);
    dky::review::l1a_at(bench, peak + 16);
  }
  run_to(bench, old_start + 110);
  while (bench.captured() % 64 < 20 || bench.captured() % 64 > 40) bench.step();

  // Commit, with triggers around crossing B
  bench.write(reg::COMMIT, 1);
  const uint64_t written = bench.commit_cycle;
  int64_t boundary = bench.captured();
  while (boundary % 64 != 0 || bench.capture_cycle(boundary) + 1 < written + 2) boundary++;
  for (int64_t peak : {boundary - 1, boundary + 1}) add_pulses(bench, pulsed, peak - 1, 60);
  for (int64_t t0 = boundary - 2; t0 <= boundary + 2; t0++) dky::review::l1a_at(bench, t0 + 16);
  for (int64_t peak = boundary + 20; peak < boundary + 120; peak += 20) {
    add_pulses(bench, pulsed, peak - 1, 60);
    dky::review::l1a_at(bench, peak + 16);
  }
  run_to(bench, boundary + 8);
  for (int i = 0; i < 100 && (read(bench, reg::COMMIT) & 1); i++) bench.run_crossings(1);
  expect_value(bench, reg::COMMIT, 0, "commit done by B + 8");
  expect_value(bench, reg::lane_value(masked, reg::CH_STATUS), 2, "masked channel status");
  run_to(bench, boundary + 140);
  finish(bench, 16);

  // Frames by t0 relative to B
  const auto& events = bench.model.events;
  int before = 0, after = 0;
  for (size_t i = 0; i < std::min(events.size(), bench.frames.size()); i++) {
    const dky::Frame& frame = bench.frames[i];
    const int64_t t0 = events[i].t0;
    if (!frame.valid) continue;
    if (t0 >= boundary) {
      after++;
      if (shipped(frame, masked)) bench.error("frame " + std::to_string(i) + ": masked channel shipped");
      if (t0 - 1 >= boundary && shipped(frame, raised))
        bench.error("frame " + std::to_string(i) + ": channel with the raised threshold shipped");
      if (t0 % 20 == boundary % 20 && !shipped(frame, reference))
        bench.error("frame " + std::to_string(i) + ": reference channel not shipped");
    } else if (t0 + 1 < boundary && (t0 - old_start) % 20 == 0 && t0 < old_start + 100) {
      before++;
      for (int channel : pulsed)
        if (!shipped(frame, channel))
          bench.error("frame " + std::to_string(i) + ": channel " + std::to_string(channel) +
                      " not shipped before the commit");
    }
  }
  if (before < 5 || after < 5) bench.error("too few frames on either side of B");
  std::printf("B is crossing %lld, %d frames before and %d after\n", (long long)boundary, before, after);
}

// RESETS AND FIRST HITS
namespace {

void traffic_before_reset(Bench& bench) {
  dky::RunSetup setup;
  setup.latency = 16;
  bench.adc.seed_probability = 0.004;
  bench.adc.seed_low = 20;
  bench.adc.seed_high = 80;
  dky::review::start(bench, setup);
  bench.l1a_rate = 1.0 / 15;
  bench.run_crossings(120);
  bench.l1a_rate = 0;
}

std::vector<int> every_third(const dky::Params& params) {
  std::vector<int> channels;
  for (int c = 0; c < params.channels; c += 3) channels.push_back(c);
  return channels;
}

// Strobes and hits from the first cycles after the reset, reset values but for the latency
void hits_after_reset(Bench& bench) {
  std::printf("reset at cycle %llu\n", (unsigned long long)bench.cycle);
  bench.reset(3);
  bench.write(reg::LATENCY, 16);
  bench.write(reg::COMMIT, 1);
  bench.write(reg::RUN_MODE, dky::MODE_RUN);
  const std::vector<int> channels = every_third(bench.params);
  for (int64_t t = 0; t < 12; t += 2) add_pulses(bench, channels, t, 50 + 10 * double(t));
  add_pulses(bench, {1, 2}, 0, 20000);
  for (int64_t t = 80; t < 300; t += 25) add_pulses(bench, channels, t, 70);
  bench.start_strobes();
  for (int64_t t = 30; t < 300; t += 9) dky::review::l1a_at(bench, t);
  run_to(bench, 300);
  finish(bench, 16);
}

// Peak finding, time over threshold and pile-up from the first crossing
void options_after_reset(Bench& bench) {
  std::printf("reset at cycle %llu\n", (unsigned long long)bench.cycle);
  bench.reset(3);
  bench.write(reg::LATENCY, 16);
  bench.write(reg::WINDOW, 4 | 2 << 4 | 1 << 8);
  bench.write(reg::HIT_OPTIONS, 1 | 2 << 4);
  bench.write(reg::PILEUP, 300 | 15 << 16);
  bench.write(reg::COMMIT, 1);
  bench.write(reg::RUN_MODE, dky::MODE_RUN);
  const std::vector<int> channels = every_third(bench.params);
  for (int64_t t = 0; t < 12; t += 3) add_pulses(bench, channels, t, 600);
  add_pulses(bench, {1, 2}, 1, 20000);
  for (int64_t t = 80; t < 260; t += 25) add_pulses(bench, channels, t, 70);
  bench.start_strobes();
  for (int64_t t = 18; t < 260; t += 25) dky::review::l1a_at(bench, t);
  run_to(bench, 260);
  finish(bench, 16);
}

}  // namespace

// From the power-on reset
DKY_TEST(reset_hits) {
  bench.budget = 60000;
  hits_after_reset(bench);
}

DKY_TEST(reset_hit_options) {
  bench.budget = 60000;
  options_after_reset(bench);
}

// Reset under traffic, then both again
DKY_TEST(reset_hits_traffic) {
  bench.budget = 60000;
  traffic_before_reset(bench);
  hits_after_reset(bench);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.l1a_rate = 1.0 / 15;
  bench.run_crossings(30);
  bench.l1a_rate = 0;
  options_after_reset(bench);
}

// STRAY STROBES
// The seed picks the phase of the stray in the first period after lock; every other phase follows later.
DKY_TEST(stray_strobe) {
  bench.budget = 60000;
  const int first_phase = int(bench.random.engine()() % 10);
  bench.reset(3);
  bench.write(reg::LATENCY, 16);
  bench.write(reg::COMMIT, 1);
  bench.write(reg::RUN_MODE, dky::MODE_PEDESTAL);
  bench.start_strobes();

  // One stray right after lock, followed by commands
  bench.stray_strobes.insert(bench.capture_cycle(0) + 1 + uint64_t(first_phase));
  bench.scripted[1].l1a = true;
  bench.scripted[1].cal = true;
  bench.scripted[2].bcr = true;
  std::vector<PositionRead> positions;
  run_to(bench, 3);
  positions.push_back(read_position(bench));
  run_to(bench, 20);
  dky::set_mode(bench, dky::MODE_RUN);

  // The other phases, each alone, with a trigger or command in the next crossing
  int strays = 1, accepted = 0, misaligned = 1;
  int64_t crossing = 40;
  for (int phase = 0; phase < 10; phase++) {
    if (phase == first_phase) continue;
    bench.stray_strobes.insert(bench.capture_cycle(crossing) + 1 + uint64_t(phase));
    strays++;
    dky::review::l1a_at(bench, crossing + 1);
    accepted++;
    if (phase % 3 == 0) bench.scripted[crossing + 1].cal = true;
    if (phase % 3 == 1) {
      bench.scripted[crossing + 1].bcr = true;
      misaligned++;
    }
    run_to(bench, crossing + 2);
    positions.push_back(read_position(bench));
    crossing += 12;
  }
  run_to(bench, crossing + 10);
  finish(bench, 16);
  check_positions(bench, positions);

  const std::string what = "strays with the first at phase " + std::to_string(first_phase);
  std::printf("%s, %d strays\n", what.c_str(), strays);
  expect_value(bench, dky::review::STROBE_PHASE_ERRORS, uint32_t(strays), what);
  expect_value(bench, dky::review::PHASE_REALIGNS, 0, what);
  expect_value(bench, reg::REJECTED_MODE, 1, what);
  expect_value(bench, reg::ACCEPTED, uint32_t(accepted), what);
  expect_value(bench, 0x0130, uint32_t(misaligned), what);
  expect_value(bench, reg::STICKY, 0x41 | 0x100, what);
  if (bench.frames.size() != size_t(accepted))
    bench.error(what + ": " + std::to_string(bench.frames.size()) + " frames, expected " + std::to_string(accepted));
}

// Two strays at one phase soon after the reset, with the lanes off. The lock strobe comes a few
// cycles after the release, so that a gap counted from the reset would line up with the strays.
// Its capture cycle is a cycle later, and a stray there would be no stray.
DKY_TEST(stray_after_reset) {
  bench.budget = 60000;
  for (int delay : {1, 5, 9}) {
    for (int offset : {10, 11, 12}) {
      const int64_t from_lock = offset - delay - int64_t(dky::STROBE_LEAD);
      if (from_lock % 11 == 0) continue;
      bench.reset(3);
      const uint64_t release = bench.cycle;
      bench.steps(uint64_t(delay));
      bench.start_strobes();
      bench.stray_strobes.insert(release + uint64_t(offset));
      bench.stray_strobes.insert(release + uint64_t(offset) + 11);
      const int64_t after = (from_lock + 11) / 11 + 2;
      bench.scripted[after].l1a = true;
      bench.scripted[after + 1].bcr = true;
      std::vector<PositionRead> positions;
      run_to(bench, after + 3);
      positions.push_back(read_position(bench));
      run_to(bench, after + 12);
      positions.push_back(read_position(bench));
      bench.model.crossings.resize(size_t(bench.captured() + 1));
      bench.model.run();
      check_positions(bench, positions);

      const std::string what = "lock " + std::to_string(delay) + " cycles after the release, strays at " +
                               std::to_string(offset) + " and " + std::to_string(offset + 11);
      expect_value(bench, dky::review::STROBE_PHASE_ERRORS, 2, what);
      expect_value(bench, dky::review::PHASE_REALIGNS, 0, what);
      expect_value(bench, reg::REJECTED_MODE, 1, what);
      expect_value(bench, 0x0130, 1, what);
      expect_value(bench, reg::STICKY, 0x41 | 0x100, what);
    }
  }
}

// The strobe moves to another phase right after lock: the third strobe at the new phase realigns
// and the later ones are captures. The lanes stay off, so only the counters are checked.
DKY_TEST(realign_after_reset) {
  bench.budget = 60000;
  for (int phase : {0, 4, 9}) {
    bench.reset(3);
    bench.start_strobes();
    const uint64_t lock = bench.capture_cycle(0);
    const uint64_t moved = lock + 1 + uint64_t(phase);

    // The hook drives the pins, a cycle ahead of the strobes that the block sees
    bench.cycle_hooks.clear();
    bench.cycle_hooks.push_back([lock, moved](Bench& b) {
      const uint64_t seen = b.cycle + dky::STROBE_LEAD;
      if (seen <= lock) return;
      b.top->adc_strobe = seen >= moved && (seen - moved) % 11 == 0;
      b.top->fcmd_bcr = b.top->fcmd_ecr = b.top->fcmd_resync = b.top->fcmd_cal = b.top->fcmd_l1a = 0;
    });
    const std::string what = "strobe moved to phase " + std::to_string(phase);
    while (bench.cycle <= moved + 22 + 2) bench.step();
    expect_value(bench, dky::review::PHASE_REALIGNS, 1, what + ", after the third");
    expect_value(bench, dky::review::STROBE_PHASE_ERRORS, 3, what + ", after the third");
    run_to(bench, 12);
    expect_value(bench, dky::review::PHASE_REALIGNS, 1, what + ", later");
    expect_value(bench, dky::review::STROBE_PHASE_ERRORS, 3, what + ", later");
    expect_value(bench, reg::STICKY, 0x3, what);
    bench.cycle_hooks.clear();
  }
}
