// Comparison of a finished run with the reference model.
#include <algorithm>
#include <cstdio>

#include "review_util.h"
#include "tests.h"

namespace dky {

std::map<std::string, TestBody>& test_registry() {
  static std::map<std::string, TestBody> registry;
  return registry;
}

void expect(Bench& bench, bool condition, const std::string& message) {
  if (!condition) bench.error(message);
}

static std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

// FRAME COMPARISON
namespace {
// A records-only frame carries no samples, and a frame without OF no record
bool same_channel(const ShippedChannel& seen, const ShippedChannel& want, const Event& event) {
  return seen.channel == want.channel && seen.saturated == want.saturated && seen.pileup == want.pileup &&
         (event.records_only || seen.samples == want.samples) && (!event.of_enable || seen.record == want.record);
}

// Per lane, the shipped channels must be the first ones of the predicted lane list
std::string compare_channels(const Params& params, const Event& predicted, const Event& seen, bool allow_prefix) {
  const int lanes = params.lanes();
  for (int l = 0; l < lanes; l++) {
    std::vector<const ShippedChannel*> want, got;
    for (const auto& ch : predicted.shipped)
      if (ch.channel % lanes == l) want.push_back(&ch);
    for (const auto& ch : seen.shipped)
      if (ch.channel % lanes == l) got.push_back(&ch);
    if (got.size() > want.size() || (got.size() < want.size() && !allow_prefix))
      return "lane " + std::to_string(l) + " shipped " + std::to_string(got.size()) + " channels, expected " +
             std::to_string(want.size());
    for (size_t i = 0; i < got.size(); i++) {
      if (!same_channel(*got[i], *want[i], predicted))
        return "channel " + std::to_string(got[i]->channel) + " of lane " + std::to_string(l) +
               " differs from the prediction (expected channel " + std::to_string(want[i]->channel) + ")";
    }
  }
  return "";
}

// Channels of covered lanes that carry a hit, or have a mapped neighbour with a hit, in
// t0 - 1 .. t0 + 1, each crossing read with its own map
std::vector<int> needed_channels(const Model& model, const Event& event) {
  const Params& params = model.params();
  std::vector<int> needed;
  const Config at_t0 = model.config_at(event.t0);
  for (int q = 0; q < params.channels; q++) {
    if (!event.lane_covered[size_t(q % params.lanes())] || at_t0.of_slot(params, q).mask) continue;
    bool hit = at_t0.keep_all;
    for (int64_t t = event.t0 - 1; t <= event.t0 + 1; t++) {
      if (model.mode[size_t(t)] == MODE_OFF || model.skipped[size_t(t)]) continue;
      const auto& hits = model.hit[size_t(t)];
      const CrossingInput& in = model.crossings[size_t(t)];
      hit = hit || hits[size_t(q)];
      const ChannelConfig& ch = model.config_at(t).of_slot(params, q);
      for (int e = 0; e < params.neighbors; e++) {
        const int entry = ch.neighbors[e];
        if (entry < params.channels) hit = hit || hits[size_t(entry)];
        if (entry >= 0xE0 && entry <= 0xE7) hit = hit || (in.edge_left >> (entry - 0xE0) & 1);
        if (entry >= 0xE8 && entry <= 0xEF) hit = hit || (in.edge_right >> (entry - 0xE8) & 1);
      }
    }
    if (hit) needed.push_back(q);
  }
  return needed;
}
}  // namespace

ScoreboardResult check_against_model(Bench& bench) {
  ScoreboardResult result;
  Model& model = bench.model;
  const Params& params = bench.params;
  if (bench.captured() < 0) throw Failure("no crossing was captured");
  model.crossings.resize(size_t(bench.captured() + 1));
  model.run();

  // Every accepted trigger yields exactly one frame, in order
  const auto& events = model.events;
  const auto& frames = bench.frames;
  if (frames.size() != events.size())
    bench.error(std::to_string(frames.size()) + " frames seen for " + std::to_string(events.size()) +
                " accepted triggers");
  const size_t count = std::min(frames.size(), events.size());
  double kept = 0, possible = 0;
  for (size_t i = 0; i < count; i++) {
    const Event& want = events[i];
    const Frame& frame = frames[i];
    const std::string name = "frame " + std::to_string(i) + " (event " + std::to_string(want.id) + ")";
    if (!frame.valid) continue;
    const Event& seen = frame.decoded;
    if (seen.id != want.id || seen.bcid != want.bcid || seen.orbit != want.orbit) {
      bench.error(name + ": ID " + std::to_string(seen.id) + " BCID " + std::to_string(seen.bcid) + " orbit " +
                  std::to_string(seen.orbit) + ", expected ID " + std::to_string(want.id) + " BCID " +
                  std::to_string(want.bcid) + " orbit " + std::to_string(want.orbit));
      continue;
    }
    if (seen.window != want.window || seen.offset != want.offset || seen.keep_all != want.keep_all) {
      bench.error(name + ": window, offset or keep-all differs");
      continue;
    }
    if (seen.of_enable != want.of_enable || seen.records_only != want.records_only) {
      bench.error(name + ": H0[9:8] " + std::to_string(frame.words[0] >> 8 & 3) + ", expected " +
                  std::to_string(int(want.records_only) << 1 | int(want.of_enable)));
      continue;
    }
    if (seen.dropped_before != want.dropped_before || seen.ecc_uncorrectable || seen.ecc_corrected ||
        seen.selftest != want.selftest)
      bench.error(name + ": status " + hex(frame.words[frame.words.size() - 2] & 0x3F) + " differs from prediction");
    if (seen.partial != want.partial) bench.error(name + ": partial flag differs");

    std::string problem;
    if (seen.truncated) {
      result.truncated++;
      problem = compare_channels(params, want, seen, true);
    } else if (frame.words != encode_frame(params, want)) {
      problem = compare_channels(params, want, seen, false);
      if (problem.empty()) problem = "words differ from the predicted frame";
    }
    if (!problem.empty()) bench.error(name + ": " + problem);
    if (want.partial) result.partial++;
    result.frames_checked++;

    // Kept set holds every hit and its mapped neighbours within t0-1 .. t0+1. A truncated
    // frame is left out, and so are the lanes that a partial frame does not cover.
    if (seen.truncated || want.t0 < 1 || want.t0 + 1 >= int64_t(model.crossings.size())) continue;
    std::vector<bool> shipped(size_t(params.channels), false);
    for (const auto& ch : seen.shipped) shipped[size_t(ch.channel)] = true;
    for (int q : needed_channels(model, want))
      if (!shipped[size_t(q)]) bench.error(name + ": channel " + std::to_string(q) + " has a hit nearby but is not kept");
    for (int q = 0; q < params.channels; q++) {
      if (!want.lane_covered[size_t(q % params.lanes())]) continue;
      kept += shipped[size_t(q)];
      possible += 1;
    }
    result.kept_set_checked++;
  }
  result.kept_fraction = possible > 0 ? kept / possible : 0;

  // Edge outputs and calibration pulses per crossing
  int edge_errors = 0;
  for (const auto& [t, value] : bench.edge_left_seen) {
    if (t >= int64_t(model.edge_left_out.size())) continue;
    const uint8_t right = bench.edge_right_seen[t];
    if (value != model.edge_left_out[size_t(t)] || right != model.edge_right_out[size_t(t)]) {
      if (++edge_errors <= 5)
        bench.error("edge outputs of crossing " + std::to_string(t) + ": left " + std::to_string(value) + " right " +
                    std::to_string(right) + ", expected " + std::to_string(model.edge_left_out[size_t(t)]) + " and " +
                    std::to_string(model.edge_right_out[size_t(t)]));
    }
  }
  int cal_errors = 0;
  for (const auto& [k, value] : bench.cal_seen) {
    if (k >= int64_t(model.mode.size())) continue;
    if (value != model.cal_inject[size_t(k)] && ++cal_errors <= 5)
      bench.error("cal_inject in period " + std::to_string(k) + " is " + std::to_string(value));
  }

  // Kept fraction of the model over running crossings past the acquisition
  double kept_slots = 0, running_slots = 0;
  for (size_t t = 200; t < model.keep.size(); t++) {
    if (model.mode[t] != MODE_RUN) continue;
    for (int q = 0; q < params.channels; q++) kept_slots += model.keep[t][size_t(q)];
    running_slots += params.channels;
  }
  result.model_kept_fraction = running_slots > 0 ? kept_slots / running_slots : 0;

  std::printf("scoreboard: model kept fraction %.3f over %.0f channel crossings\n", result.model_kept_fraction,
              running_slots);
  std::printf("scoreboard: %d frames checked, %d truncated, %d partial, kept set checked in %d, kept fraction %.3f\n",
              result.frames_checked, result.truncated, result.partial, result.kept_set_checked, result.kept_fraction);
  return result;
}

// COUNTER READBACK
void check_counters(Bench& bench) {
  const Model& model = bench.model;
  const std::pair<uint32_t, uint32_t> expected[] = {
      {reg::ACCEPTED, model.accepted},
      {reg::REJECTED_MODE, model.rejected_mode},
      {reg::REJECTED_FULL, model.rejected_full},
      {reg::REJECTED_SPACING, model.rejected_spacing},
      {reg::EVENT_COUNT, model.event_counter},
      {reg::OUTSTANDING, 0},
  };
  for (const auto& [address, value] : expected) {
    const ApbResult result = bench.read(address);
    if (result.error || result.data != value)
      bench.error("register " + hex(address) + " reads " + hex(result.data) + ", expected " + hex(value));
  }
}

// LANE-RESIDENT READBACK
// Called with the run mode OFF for long enough that no update is in flight.
void check_lane_values(Bench& bench) {
  const Model& model = bench.model;
  const Params& params = bench.params;
  int mismatches = 0;
  for (int c = 0; c < params.channels; c++) {
    const int slot = params.slot_of_index(c);
    const uint32_t pedestal = uint32_t(model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF;
    const uint32_t noise = uint32_t(model.pedestal[size_t(slot)].noise) & 0xFFFF;
    const uint32_t hits = model.hit_count[size_t(slot)];
    const ApbResult a = bench.read(reg::lane_value(c, reg::CH_PEDESTAL));
    const ApbResult n = bench.read(reg::lane_value(c, reg::CH_NOISE));
    const ApbResult h = bench.read(reg::lane_value(c, reg::CH_HIT_COUNT));
    if (a.data == pedestal && n.data == noise && h.data == hits) continue;
    if (++mismatches <= 5)
      bench.error("channel " + std::to_string(c) + ": pedestal " + hex(a.data) + " noise " + hex(n.data) + " hits " +
                  std::to_string(h.data) + ", expected " + hex(pedestal) + " " + hex(noise) + " " +
                  std::to_string(hits));
  }
  if (mismatches > 5) bench.error(std::to_string(mismatches) + " channels differ in pedestal, noise or hit counter");
}

// FULL READBACK
// Every channel's lane-resident values and status, shadow channels included, and the status,
// sticky bits and counters that a run without injected faults fixes. Called like
// check_lane_values, with the frames of the run already compared.
void check_readback(Bench& bench) {
  constexpr uint32_t BCR_MISALIGNED = 0x0130;
  const Model& model = bench.model;
  const Params& params = bench.params;
  const Config last = model.config_at(int64_t(model.crossings.size()) - 1);
  std::vector<int> indices;
  for (int c = 0; c < params.channels; c++) indices.push_back(c);
  for (int j = 0; j < 4; j++) indices.push_back(128 + j);
  int mismatches = 0;
  for (int index : indices) {
    const int slot = params.slot_of_index(index);
    const uint32_t want[4] = {
        uint32_t(model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF,
        uint32_t(model.pedestal[size_t(slot)].noise) & 0xFFFF,
        model.hit_count[size_t(slot)],
        uint32_t(model.acquiring_now[size_t(slot)]) | uint32_t(last.of_slot(params, slot).mask) << 1,
    };
    const uint32_t offsets[4] = {reg::CH_PEDESTAL, reg::CH_NOISE, reg::CH_HIT_COUNT, reg::CH_STATUS};
    const char* names[4] = {"CH_PEDESTAL", "CH_NOISE", "CH_HIT_COUNT", "CH_STATUS"};
    for (int i = 0; i < 4; i++) {
      const ApbResult seen = bench.read(reg::lane_value(index, offsets[i]));
      if ((seen.error || seen.data != want[i]) && ++mismatches <= 8)
        bench.error("channel " + std::to_string(index) + ": " + names[i] + " reads " + hex(seen.data) +
                    ", expected " + hex(want[i]));
    }
  }
  if (mismatches > 8) bench.error(std::to_string(mismatches) + " lane-resident values differ from the model");

  int truncated = 0;
  for (const Frame& frame : bench.frames) truncated += frame.valid && frame.decoded.truncated;
  const bool rejected = model.rejected_mode + model.rejected_full + model.rejected_spacing > 0;
  const uint32_t sticky = uint32_t(model.bcr_misaligned > 0) << 6 | uint32_t(truncated > 0) << 7 | uint32_t(rejected) << 8;
  const std::pair<uint32_t, uint32_t> expected[] = {
      {reg::STATUS, 1u | uint32_t(last.of_enable) << 9},
      {reg::STICKY, sticky},
      {reg::TRUNCATED_EVENTS, uint32_t(truncated)},
      {review::LB_CORRECTED, 0},
      {review::LB_UNCORRECTABLE, 0},
      {review::DR_CORRECTED, 0},
      {review::DR_UNCORRECTABLE, 0},
      {review::TMR_CORRECTED, 0},
      {review::STROBE_PHASE_ERRORS, 0},
      {review::PHASE_REALIGNS, 0},
      {BCR_MISALIGNED, model.bcr_misaligned},
  };
  for (const auto& [address, value] : expected) {
    const ApbResult result = bench.read(address);
    if (result.error || result.data != value)
      bench.error("register " + hex(address) + " reads " + hex(result.data) + ", expected " + hex(value));
  }
}

// COMMON SETUP
void set_mode(Bench& bench, int mode) {
  bench.wait_phase(2);
  bench.write(reg::RUN_MODE, uint32_t(mode));
}

void configure(Bench& bench, const RunSetup& setup) {
  const Params& params = bench.params;
  bench.orbit_length = setup.orbit_length;
  bench.write(reg::ORBIT_LEN, uint32_t(setup.orbit_length));
  if (setup.latency >= 0) bench.write(reg::LATENCY, uint32_t(setup.latency));
  if (setup.window >= 0) bench.write(reg::WINDOW, uint32_t(setup.window));
  if (setup.pileup >= 0) bench.write(reg::PILEUP, uint32_t(setup.pileup));
  bench.write(reg::TRIGGER, uint32_t(setup.min_spacing));
  bench.write(reg::HIT_OPTIONS, setup.peak_only ? 1 : 0);
  for (int c = 0; c < params.channels; c++) {
    if (setup.short_filter) {
      bench.write(reg::channel(c, reg::CH_COEF_A), 57344);
      bench.write(reg::channel(c, reg::CH_COEF_B), 32768);
      bench.write(reg::channel(c, reg::CH_COEF_G), 4096);
    }
    if (setup.tower_map) {
      bench.write(reg::channel(c, reg::CH_NEIGHBORS_0), bench.map.neighbor_word(c, 0));
      if (params.neighbors == 8) bench.write(reg::channel(c, reg::CH_NEIGHBORS_1), bench.map.neighbor_word(c, 1));
    }
  }
  if (setup.edges) {
    bench.write(reg::EDGE_LEFT_0, bench.map.edge_word(true, 0));
    bench.write(reg::EDGE_LEFT_0 + 4, bench.map.edge_word(true, 1));
    bench.write(reg::EDGE_RIGHT_0, bench.map.edge_word(false, 0));
    bench.write(reg::EDGE_RIGHT_0 + 4, bench.map.edge_word(false, 1));
  }
  bench.commit();
}

// Stop triggers, let every frame leave, then switch the lanes off
void drain_and_stop(Bench& bench, int latency) {
  bench.l1a_rate = 0;
  bench.run_crossings(std::clamp(latency, 16, bench.params.latency_depth) + 40);
  for (int i = 0; i < 200 && bench.read(reg::OUTSTANDING).data != 0; i++) bench.run_crossings(2);
  set_mode(bench, MODE_OFF);
  bench.run_crossings(12);
}

}  // namespace dky
