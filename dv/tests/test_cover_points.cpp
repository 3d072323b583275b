// Directed cases for trigger and pedestal states that the other runs reach rarely or never.

#include <algorithm>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;
using review::run_to;

void start(Bench& bench, const RunSetup& setup, const std::vector<std::pair<uint32_t, uint32_t>>& writes) {
  bench.reset();
  for (const auto& [address, value] : writes) bench.write(address, value);
  dky::configure(bench, setup);
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(setup.pedestal_crossings);
  dky::set_mode(bench, dky::MODE_RUN);
}

void command_at(Bench& bench, int64_t crossing, bool l1a, bool resync, bool bcr = false, bool ecr = false) {
  if (crossing <= bench.captured() + 1)
    throw dky::Failure("command at crossing " + std::to_string(crossing) + " placed too late");
  dky::CrossingInput& input = bench.scripted[crossing];
  input.l1a = input.l1a || l1a;
  input.resync = input.resync || resync;
  input.bcr = input.bcr || bcr;
  input.ecr = input.ecr || ecr;
}

const dky::Event* event_of(const dky::Model& model, int64_t trigger) {
  for (const dky::Event& event : model.events)
    if (event.trigger == trigger) return &event;
  return nullptr;
}

// OFF from the next crossing for the given number of crossings, with L1As placed relative to
// the first RUN crossing after them, which is returned
int64_t off_pause(Bench& bench, int crossings, const std::vector<int>& l1a_offsets) {
  bench.wait_phase(2);
  bench.write(reg::RUN_MODE, dky::MODE_OFF);
  const int64_t back = bench.captured() + 1 + crossings;
  for (int offset : l1a_offsets) command_at(bench, back + offset, true, false);
  run_to(bench, back - 1);
  bench.wait_phase(2);
  bench.write(reg::RUN_MODE, dky::MODE_RUN);
  return back;
}

}  // namespace

// CAL WHILE AN EARLIER PULSE IS PENDING
// DELAY 5 and then 1, GATE 3. A second CAL from the crossing after the first up to the crossing
// whose period would carry the first pulse replaces it; one crossing later the first pulse has
// started and both fire. Samples rise by six counts around each case, below threshold, so that
// every update inside or outside a window moves the pedestals differently.
DKY_TEST(cover_cal_pending) {
  bench.budget = 60000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 16;
  setup.short_filter = false;
  setup.edges = false;
  setup.pedestal_crossings = 90;
  review::still_samples(bench);
  const int gate = 3;
  start(bench, setup, {{reg::CAL, uint32_t(5 | gate << 8)}});
  bench.run_crossings(10);

  struct Case {
    int delay;
    std::vector<int> cals, pulses;  // crossings after the first CAL
    std::string what;
  };
  const std::vector<Case> cases = {
      {5, {0, 1}, {6}, "DELAY 5, second CAL one crossing later"},
      {5, {0, 4}, {9}, "DELAY 5, second CAL in the last crossing before the pulse crossing"},
      {5, {0, 5}, {10}, "DELAY 5, second CAL in the capture cycle before the pulse period"},
      {5, {0, 6}, {5, 11}, "DELAY 5, second CAL after the pulse started"},
      {5, {0, 2, 4}, {9}, "DELAY 5, three CALs each replacing the one before"},
      {1, {0, 1}, {2}, "DELAY 1, second CAL in the capture cycle before the pulse period"},
      {1, {0, 2}, {1, 3}, "DELAY 1, second CAL after the pulse started, window inside the first"},
  };

  struct Placed {
    const Case* c;
    int64_t first;
  };
  std::vector<Placed> placed;
  int delay = 5;
  for (const Case& c : cases) {
    if (c.delay != delay) {
      review::commit_value(bench, reg::CAL, uint32_t(c.delay | gate << 8));
      delay = c.delay;
      bench.run_crossings(4);
    }
    const int64_t first = bench.captured() + 4;
    for (int offset : c.cals) bench.scripted[first + offset].cal = true;
    const int last = c.pulses.back() + gate;
    review::raise_samples(bench, first - 2, first + last + 2);
    placed.push_back({&c, first});
    run_to(bench, first + last + 20);
  }
  review::finish(bench, setup.latency);
  dky::check_readback(bench);

  // Pulses and windows from the rules, against the model, on channel 0
  const dky::Model& model = bench.model;
  for (const Placed& p : placed) {
    const Case& c = *p.c;
    const int last = c.pulses.back() + gate;
    for (int64_t k = -2; k <= last + 2; k++) {
      const int64_t t = p.first + k;
      const bool pulse = std::find(c.pulses.begin(), c.pulses.end(), int(k)) != c.pulses.end();
      const bool window = std::any_of(c.pulses.begin(), c.pulses.end(), [&](int s) { return k >= s && k < s + gate; });
      if (bool(model.cal_inject[size_t(t)]) != pulse)
        bench.error(c.what + ": the model " + (pulse ? "gives no" : "gives a") + " pulse at first CAL + " + std::to_string(k));
      if (bool(model.updated[size_t(t)][0]) == window)
        bench.error(c.what + ": the model " + (window ? "updates" : "skips") + " the pedestal at first CAL + " +
                    std::to_string(k));
      const auto seen = bench.cal_seen.find(t);
      if (seen == bench.cal_seen.end() || bool(seen->second) != pulse)
        bench.error(c.what + ": cal_inject in period " + std::to_string(t) + " differs from the rules");
    }
  }
  std::printf("calibration cases: %zu\n", placed.size());
}

// ACCEPT IN THE FIRST OR SECOND RUN CROSSING AFTER OFF
// With nothing outstanding the lanes write nothing in OFF, so an event whose T - 7 lies in the
// pause ships no channel and is not partial. The last case holds one event on a stalled link
// across a pause of one crossing, so the back end stays active and only that crossing goes
// unwritten.
DKY_TEST(cover_after_off) {
  bench.budget = 120000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 64;
  setup.window = 4 | 2 << 4 | 1 << 8;  // W = 5, offset 2, keep-all
  setup.pedestal_crossings = 90;
  bench.adc.seed_probability = 0.005;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 20);

  struct Want {
    int64_t trigger;
    uint8_t decision;
    bool dropped, writing, covered, partial;
    std::string what;
  };
  std::vector<Want> wants;

  int64_t back = off_pause(bench, 20, {0});
  wants.push_back({back, dky::L1A_ACCEPTED, false, false, false, false, "L1A in the first RUN crossing"});
  bench.run_crossings(30);
  review::drain(bench);

  back = off_pause(bench, 20, {1});
  wants.push_back({back + 1, dky::L1A_ACCEPTED, false, false, false, false, "L1A in the second RUN crossing"});
  bench.run_crossings(30);
  review::drain(bench);

  back = off_pause(bench, 20, {-1, 0, 1, 2});
  wants.push_back({back - 1, dky::L1A_MODE, false, false, false, false, "L1A in the last OFF crossing"});
  wants.push_back({back, dky::L1A_ACCEPTED, true, false, false, false, "L1A after a rejection, first RUN crossing"});
  wants.push_back({back + 1, dky::L1A_ACCEPTED, false, false, false, false, "second of a row, second RUN crossing"});
  wants.push_back({back + 2, dky::L1A_ACCEPTED, false, false, false, false, "third of a row, third RUN crossing"});
  bench.run_crossings(30);
  review::drain(bench);
  const int64_t long_pause_back = back;

  // One held event keeps the back end active through a pause of one crossing
  const dky::ReadyPattern ready = bench.ready_pattern;
  bench.ready_pattern = dky::READY_STALLED;
  const int64_t held = review::next_crossing(bench) + 1;
  command_at(bench, held, true, false);
  run_to(bench, held + 2);
  back = off_pause(bench, 1, {0, 1, 6, 7});
  wants.push_back({held, dky::L1A_ACCEPTED, false, true, true, false, "event held on a stalled link"});
  wants.push_back({back, dky::L1A_ACCEPTED, false, true, true, false, "first RUN crossing after one OFF crossing"});
  wants.push_back({back + 1, dky::L1A_ACCEPTED, false, true, true, false, "second RUN crossing after one OFF crossing"});
  wants.push_back({back + 6, dky::L1A_ACCEPTED, false, false, false, false, "T - 7 on the OFF crossing"});
  wants.push_back({back + 7, dky::L1A_ACCEPTED, false, true, false, true, "T - 7 right after the OFF crossing"});
  run_to(bench, back + 12);
  if (review::read(bench, reg::OUTSTANDING) != 5) bench.error("five events not outstanding on the stalled link");
  bench.ready_pattern = ready;
  review::drain(bench);
  bench.run_crossings(30);
  review::finish(bench, setup.latency);
  dky::check_readback(bench);

  // The modes that the cases rest on, then each L1A against the rules
  const dky::Model& model = bench.model;
  const std::pair<int64_t, int> modes[] = {{long_pause_back - 21, dky::MODE_RUN}, {long_pause_back - 20, dky::MODE_OFF},
                                           {long_pause_back - 1, dky::MODE_OFF},  {long_pause_back, dky::MODE_RUN},
                                           {back - 2, dky::MODE_RUN},             {back - 1, dky::MODE_OFF},
                                           {back, dky::MODE_RUN}};
  for (const auto& [t, mode] : modes)
    if (model.mode[size_t(t)] != mode)
      throw dky::Failure("crossing " + std::to_string(t) + " ran in mode " + std::to_string(model.mode[size_t(t)]) +
                         ", placed in " + std::to_string(mode));
  for (const Want& want : wants) {
    if (model.decision[size_t(want.trigger)] != want.decision) {
      bench.error(want.what + ": the model decides the L1A of crossing " + std::to_string(want.trigger) + " otherwise");
      continue;
    }
    if (want.decision != dky::L1A_ACCEPTED) continue;
    const dky::Event* event = event_of(model, want.trigger);
    for (int l = 0; event && l < params.lanes(); l++) {
      if (event->lane_writing[size_t(l)] != want.writing || event->lane_covered[size_t(l)] != want.covered) {
        bench.error(want.what + ": the model gives lane " + std::to_string(l) + " writing " +
                    std::to_string(event->lane_writing[size_t(l)]) + " covered " + std::to_string(event->lane_covered[size_t(l)]));
        break;
      }
    }
    if (event && (event->dropped_before != want.dropped || event->partial != want.partial))
      bench.error(want.what + ": the model gives dropped-before " + std::to_string(event->dropped_before) + " partial " +
                  std::to_string(event->partial));
    if (event && !want.covered && !event->shipped.empty()) bench.error(want.what + ": the model ships channels");
  }
}

// L1A AND RESYNC IN ONE CAPTURE CYCLE
// MIN_SPACING 4. RESYNC comes first: it clears the spacing history and the event counter, so the
// L1A is taken with ID 0 whatever came before, and BCID(T) = BCID_PRESET with orbit 0 borrows
// into orbit 0xFFFFF unless the preset is at least the latency.
DKY_TEST(cover_l1a_resync) {
  bench.budget = 120000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 64;
  setup.min_spacing = 4;
  setup.pedestal_crossings = 90;
  bench.adc.seed_probability = 0.01;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 20);

  struct Want {
    int64_t trigger;
    uint8_t decision;
    uint32_t id;
    bool dropped;
    uint32_t bcid, orbit;  // of t0, for an accept
    std::string what;
  };
  std::vector<Want> wants;
  const uint32_t before_zero = 0xFFFFF;

  // Accept, then L1A with RESYNC one crossing later, inside the spacing
  int64_t t = review::next_crossing(bench) + 2;
  command_at(bench, t, true, false);
  command_at(bench, t + 1, true, true);
  command_at(bench, t + 4, true, false);
  command_at(bench, t + 5, true, false);
  wants.push_back({t + 1, dky::L1A_ACCEPTED, 0, false, 48, before_zero, "L1A with RESYNC a crossing after an accept"});
  wants.push_back({t + 4, dky::L1A_SPACING, 1, false, 0, 0, "L1A three crossings after the RESYNC accept"});
  wants.push_back({t + 5, dky::L1A_ACCEPTED, 2, true, 52, before_zero, "L1A four crossings after the RESYNC accept"});
  run_to(bench, t + 8);
  bench.run_crossings(20);

  // Rejection for spacing, then L1A with RESYNC: the flag survives the RESYNC
  t = review::next_crossing(bench) + 2;
  command_at(bench, t, true, false);
  command_at(bench, t + 2, true, false);
  command_at(bench, t + 3, true, true);
  wants.push_back({t + 2, dky::L1A_SPACING, 0, false, 0, 0, "L1A rejected for spacing before a RESYNC"});
  wants.push_back({t + 3, dky::L1A_ACCEPTED, 0, true, 48, before_zero, "L1A with RESYNC after a rejection"});
  run_to(bench, t + 5);
  bench.run_crossings(20);

  // With BCR and ECR as well: the BCR is ignored and counts no misalignment
  t = review::next_crossing(bench) + 2;
  command_at(bench, t, true, true, true, true);
  wants.push_back({t, dky::L1A_ACCEPTED, 0, false, 48, before_zero, "L1A with RESYNC, BCR and ECR"});
  run_to(bench, t + 2);
  bench.run_crossings(20);

  // BCID_PRESET at the latency and one below it
  for (uint32_t preset : {16u, 15u}) {
    review::commit_value(bench, reg::BCID_PRESET, preset);
    t = review::next_crossing(bench) + 2;
    command_at(bench, t, true, true);
    const bool borrow = preset < 16;
    wants.push_back({t, dky::L1A_ACCEPTED, 0, false, borrow ? preset + 64 - 16 : preset - 16, borrow ? before_zero : 0,
                     "L1A with RESYNC, BCID_PRESET " + std::to_string(preset)});
    run_to(bench, t + 2);
    bench.run_crossings(20);
  }
  review::commit_value(bench, reg::BCID_PRESET, 0);

  // In PEDESTAL: rejected for mode, with ID 0 taken
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  t = review::next_crossing(bench) + 2;
  command_at(bench, t, true, true);
  wants.push_back({t, dky::L1A_MODE, 0, false, 0, 0, "L1A with RESYNC in PEDESTAL"});
  run_to(bench, t + 2);
  dky::set_mode(bench, dky::MODE_RUN);
  t = review::next_crossing(bench) + 2;
  command_at(bench, t, true, false);
  run_to(bench, t + 2);
  const int64_t after_mode = t;
  bench.run_crossings(20);

  // With 16 events outstanding on a stalled link: rejected as full
  review::drain(bench);
  const dky::ReadyPattern ready = bench.ready_pattern;
  bench.ready_pattern = dky::READY_STALLED;
  t = review::next_crossing(bench) + 2;
  for (int i = 0; i < 16; i++) command_at(bench, t + 4 * i, true, false);
  const int64_t full = t + 64;
  command_at(bench, full, true, true);
  wants.push_back({full, dky::L1A_FULL, 0, false, 0, 0, "L1A with RESYNC and 16 events outstanding"});
  run_to(bench, full + 2);
  if (review::read(bench, reg::OUTSTANDING) != 16) bench.error("16 events not outstanding on the stalled link");
  bench.ready_pattern = ready;
  review::drain(bench);
  t = review::next_crossing(bench) + 2;
  command_at(bench, t, true, false);
  run_to(bench, t + 2);
  const int64_t after_full = t;
  review::finish(bench, setup.latency);
  dky::check_readback(bench);

  // Each case against the rules through the model
  const dky::Model& model = bench.model;
  for (const Want& want : wants) {
    if (model.decision[size_t(want.trigger)] != want.decision) {
      bench.error(want.what + ": the model decides the L1A of crossing " + std::to_string(want.trigger) + " otherwise");
      continue;
    }
    if (want.decision != dky::L1A_ACCEPTED) continue;
    const dky::Event* event = event_of(model, want.trigger);
    if (!event || event->id != want.id || event->dropped_before != want.dropped || event->bcid != want.bcid ||
        event->orbit != want.orbit)
      bench.error(want.what + ": the model gives " +
                  (event ? "ID " + std::to_string(event->id) + " dropped-before " + std::to_string(event->dropped_before) +
                               " BCID " + std::to_string(event->bcid) + " orbit " + std::to_string(event->orbit)
                         : std::string("no event")));
  }
  for (int64_t trigger : {after_mode, after_full}) {
    const dky::Event* event = event_of(model, trigger);
    if (!event || event->id != 1 || !event->dropped_before)
      bench.error("accept at crossing " + std::to_string(trigger) + " after a rejected L1A with RESYNC: the model gives " +
                  (event ? "ID " + std::to_string(event->id) + " dropped-before " + std::to_string(event->dropped_before)
                         : std::string("no event")));
  }
  if (model.bcr_misaligned != 0) bench.error("the model counts a BCR taken with a RESYNC as misaligned");
}

// PEDESTAL UPDATE SKIPPED FOR SATURATION ALONE
// Every baseline at 300 counts, SAT_LEVEL 320 and thresholds of 40 counts, so that a sample of
// 320 saturates without crossing threshold. Each saturated sample sits just outside or just
// inside a gate window: that of a hit on the channel, of a hit on a mapped neighbour, and of a
// calibration gate. A sample of 319 is the control. Keep-all frames carry the saturated flags.
DKY_TEST(cover_saturated_alone) {
  bench.budget = 80000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 64;
  setup.short_filter = false;
  setup.edges = false;
  setup.peak_only = false;
  setup.window = 4 | 2 << 4 | 1 << 8;  // W = 5, offset 2, keep-all
  setup.pedestal_crossings = 90;
  bench.adc.noise_rms = 0.01;
  bench.adc.drift_amplitude = 0;
  std::fill(bench.adc.baseline.begin(), bench.adc.baseline.end(), 300.0);
  std::vector<std::pair<uint32_t, uint32_t>> writes = {{reg::SAT_LEVEL, 320}, {reg::SHADOW_BASELINE, 300}};
  for (int c = 0; c < params.channels; c++) writes.push_back({reg::channel(c, reg::CH_THRESHOLD), 40 | 0x50 << 16});
  start(bench, setup, writes);
  bench.run_crossings(20);

  struct Want {
    int channel;
    int64_t crossing;
    bool saturated, updated;
    std::string what;
  };
  std::vector<Want> wants;
  auto sample = [&](int channel, int64_t crossing, uint16_t value) {
    if (crossing <= bench.captured() + 1) throw dky::Failure("sample of crossing " + std::to_string(crossing) + " placed too late");
    bench.adc.forced[{channel, crossing}] = value;
  };

  // At SAT_LEVEL and one count below, away from any hit
  const int lone = 3;
  int64_t t = bench.captured() + 6;
  sample(lone, t, 320);
  sample(lone, t + 12, 319);
  command_at(bench, t + setup.latency, true, false);
  command_at(bench, t + 12 + setup.latency, true, false);
  wants.push_back({lone, t, true, false, "sample at SAT_LEVEL"});
  wants.push_back({lone, t + 12, false, true, "sample one count below SAT_LEVEL"});
  run_to(bench, t + 30);

  // Around a hit on the channel itself, then on a mapped neighbour: two crossings away the
  // window holds the sample, three away it does not
  const int own = 9;
  int64_t hit = bench.captured() + 8;
  sample(own, hit, 400);
  for (int k : {-3, -2, 2, 3}) {
    sample(own, hit + k, 320);
    wants.push_back({own, hit + k, true, false, "saturated " + std::to_string(k) + " crossings from a hit on the channel"});
  }
  command_at(bench, hit + setup.latency, true, false);
  run_to(bench, hit + 30);

  const int centre = 18;
  const std::vector<int>& mapped = bench.map.physics_neighbors[size_t(centre)];
  if (mapped.empty()) throw dky::Failure("channel " + std::to_string(centre) + " has no mapped neighbour");
  const int neighbour = mapped.front();
  hit = bench.captured() + 8;
  sample(neighbour, hit, 400);
  for (int k : {-3, -2, 2, 3}) {
    sample(centre, hit + k, 320);
    wants.push_back({centre, hit + k, true, false,
                     "saturated " + std::to_string(k) + " crossings from a hit on neighbour " + std::to_string(neighbour)});
  }
  command_at(bench, hit + 3 + setup.latency, true, false);
  run_to(bench, hit + 30);

  // Around a calibration window of four crossings from a CAL with DELAY 0
  const int calibrated = 27;
  const int64_t pulse = bench.captured() + 8;
  bench.scripted[pulse].cal = true;
  for (int k : {-1, 0, 3, 4}) {
    sample(calibrated, pulse + k, 320);
    wants.push_back({calibrated, pulse + k, true, false, "saturated " + std::to_string(k) + " crossings from a CAL pulse"});
  }
  command_at(bench, pulse + 2 + setup.latency, true, false);
  run_to(bench, pulse + 30);

  review::finish(bench, setup.latency);
  dky::check_readback(bench);

  // Saturation and the update from the rules, through the model
  const dky::Model& model = bench.model;
  for (const Want& want : wants) {
    const int slot = params.slot_of_index(want.channel);
    if (bool(model.saturated[size_t(want.crossing)][size_t(slot)]) != want.saturated ||
        bool(model.updated[size_t(want.crossing)][size_t(slot)]) != want.updated)
      bench.error(want.what + ": the model gives saturated " + std::to_string(model.saturated[size_t(want.crossing)][size_t(slot)]) +
                  " updated " + std::to_string(model.updated[size_t(want.crossing)][size_t(slot)]) + " on channel " +
                  std::to_string(want.channel));
  }

  // Each saturated sample inside a frame's window carries the flag there
  for (size_t i = 0; i < bench.frames.size() && i < model.events.size(); i++) {
    const dky::Event& event = model.events[i];
    const int64_t first = event.t0 - event.offset;
    for (const Want& want : wants) {
      if (want.crossing < first || want.crossing >= first + event.window) continue;
      bool flagged = false, shipped = false;
      for (const dky::ShippedChannel& entry : bench.frames[i].decoded.shipped) {
        if (entry.channel != want.channel) continue;
        shipped = true;
        flagged = entry.saturated;
      }
      if (!shipped || flagged != want.saturated)
        bench.error("frame " + std::to_string(i) + ": channel " + std::to_string(want.channel) +
                    (shipped ? " saturated flag " + std::to_string(flagged) : std::string(" not shipped")) + " with " +
                    want.what);
    }
  }
}
