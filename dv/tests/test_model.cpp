// Self-test of the reference model on hand-computed cases.
#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tests.h"

namespace {

using dky::Bench;

void check_equal(Bench& bench, int64_t seen, int64_t expected, const std::string& what) {
  if (seen != expected)
    bench.error(what + ": " + std::to_string(seen) + ", expected " + std::to_string(expected));
}

// WORKED FRAME EXAMPLE
void frame_example(Bench& bench) {
  dky::Params params;
  dky::Event event;
  event.id = 5;
  event.bcid = 100;
  event.orbit = 3;
  event.window = 2;
  event.offset = 1;
  event.shipped = {{1, false, false, {1000, 1200}}, {7, true, false, {16383, 900}}};
  const std::vector<uint32_t> expected = {0xDC122002, 0x00000005, 0x06400003, 0x00000082, 0x00000000,
                                          0x00000000, 0x00000000, 0x20000000, 0x0FA04B0F, 0xFFC38400,
                                          0x000C0000, 0xEA087530};
  const auto words = dky::encode_frame(params, event);
  if (words != expected) bench.error("worked frame example does not match the specification");

  dky::Event decoded;
  std::string problem;
  if (!dky::decode_frame(params, words, decoded, problem)) bench.error("worked example does not decode: " + problem);
  if (decoded.shipped.size() != 2 || decoded.shipped[1].samples[0] != 16383 || !decoded.shipped[1].saturated)
    bench.error("worked example decodes to other channels");

  // A corrupted word must fail the CRC
  auto corrupted = words;
  corrupted[8] ^= 0x100;
  if (dky::decode_frame(params, corrupted, decoded, problem)) bench.error("corrupted frame passed the checks");

  // Empty frame, minimum build
  dky::Params reduced;
  reduced.channels = 32;
  dky::Event empty;
  const auto short_words = dky::encode_frame(reduced, empty);
  check_equal(bench, int64_t(short_words.size()), 6, "words of an empty frame with one bitmap word");
  if (!dky::decode_frame(reduced, short_words, decoded, problem)) bench.error("empty frame does not decode");
}

// FILTER STEPS
void filter_steps(Bench& bench) {
  dky::FilterState state;
  check_equal(bench, dky::filter_step(state, 1234, 0, 0, 1024), 1234 << 8, "pass set");

  // Short set at DC, then a step of 100 counts: 4 * (500 - 0.875 * 400) + 0.5 * 400 = 800
  state.x1 = 400;
  state.y1 = 400 << 8;
  check_equal(bench, dky::filter_step(state, 400, 57344, 32768, 4096), 400 << 8, "short set at DC");
  check_equal(bench, dky::filter_step(state, 500, 57344, 32768, 4096), 800 << 8, "short set after a step");

  // Undershoot clamps at zero and the recursion forgets it
  state.x1 = 16383;
  state.y1 = 0;
  check_equal(bench, dky::filter_step(state, 0, 65535, 0, 1024), 0, "clamp at zero");
  state.x1 = 0;
  state.y1 = (1 << 22) - 1;
  check_equal(bench, dky::filter_step(state, 16383, 0, 65535, 0xFFFF), (1 << 22) - 1, "clamp at full scale");

  // Rounding: g = 1.0, a = 0.5, x1 = 1, x = 1 gives 0.5 counts, 128 in units of 2^-8
  state.x1 = 1;
  state.y1 = 0;
  check_equal(bench, dky::filter_step(state, 1, 32768, 0, 1024), 128, "half count");
}

// PEDESTAL STEPS
void pedestal_steps(Bench& bench) {
  dky::PedestalState ped;
  dky::pedestal_update(ped, 400 << 10, 4);
  check_equal(bench, ped.accumulator, 25600, "first update, accumulator");
  check_equal(bench, ped.remainder, 0, "first update, remainder");
  check_equal(bench, ped.noise, 4095, "first update, noise");
  check_equal(bench, ped.noise_remainder, 15, "first update, noise remainder");

  ped = {100, 3, 0, 0};
  dky::pedestal_update(ped, 107, 2);
  check_equal(bench, ped.accumulator, 102, "remainder carried, accumulator");
  check_equal(bench, ped.remainder, 2, "remainder carried, remainder");
  check_equal(bench, ped.noise, 1, "remainder carried, noise");
  check_equal(bench, ped.noise_remainder, 3, "remainder carried, noise remainder");

  ped = {100, 0, 0, 0};
  dky::pedestal_update(ped, 95, 2);
  check_equal(bench, ped.accumulator, 98, "negative error floors");
  check_equal(bench, ped.remainder, 3, "negative error remainder");

  dky::pedestal_load(ped, 409613, 1024);
  check_equal(bench, ped.accumulator, 409613, "load");
  check_equal(bench, ped.remainder, 8, "load remainder");

  // A constant input settles exactly at k = 12
  ped = {};
  for (int i = 0; i < 200000; i++) dky::pedestal_update(ped, 409613, 12);
  check_equal(bench, ped.accumulator, 409613, "settled accumulator at k = 12");
}

// FIXED POINT AGAINST DOUBLE PRECISION
void precision(Bench& bench) {
  dky::Random random(bench.random.range(1, 1 << 30));
  dky::FilterState fixed;
  dky::PedestalState ped;
  dky::FloatLane exact;
  const double a = 57344 / 65536.0, b = 0.5, g = 4.0;
  int filter_within = 0, pedestal_within = 0, total = 0, pedestal_total = 0;
  double pulse = 0;
  for (int n = 0; n < 200000; n++) {
    pulse *= 0.875;
    if (random.chance(0.01)) pulse += 20 + 400 * random.uniform();
    const int x = int(std::lround(std::clamp(400 + 2 * std::sin(n / 3000.0) + random.gaussian(1.2) + pulse, 0.0, 16383.0)));
    const int64_t y = n == 0 ? (fixed.x1 = x, fixed.y1 = int64_t(x) << 8) : dky::filter_step(fixed, x, 57344, 32768, 4096);
    const double y_exact = n == 0 ? (exact.x1 = x, exact.y1 = x) : exact.filter(x, a, b, g);
    total++;
    if (std::fabs(y / 256.0 - y_exact) <= 1.0) filter_within++;
    if (n == 0) {
      dky::pedestal_load(ped, y << 2, 1024);
      exact.accumulator = y_exact;
    } else if (pulse < 1) {
      dky::pedestal_update(ped, y << 2, 8);
      exact.track(y_exact, 8);
      pedestal_total++;
      if (std::fabs(ped.accumulator / 1024.0 - exact.accumulator) <= 1.0) pedestal_within++;
    }
  }
  const double filter_share = double(filter_within) / total, pedestal_share = double(pedestal_within) / pedestal_total;
  std::printf("fixed point within one count: filter %.5f, pedestal %.5f\n", filter_share, pedestal_share);
  if (filter_share < 0.999 || pedestal_share < 0.999) bench.error("fixed-point error above one count too often");
}

// MODEL ON A SCRIPTED RECORDING
// One seed on an interior channel, an L1A that triggers its crossing, and the frame that follows.
void scripted_event(Bench& bench) {
  dky::Params params;
  dky::TowerMap map(params);
  dky::Model model(params);
  const int seed_channel = 3 * map.columns + 5;
  const int latency = 20;
  const int hit_crossing = 300;
  const int trigger = hit_crossing + latency;

  model.writes.push_back({1, dky::reg::LATENCY, uint32_t(latency), 0xF});
  model.writes.push_back({2, dky::reg::HIT_OPTIONS, 1, 0xF});
  for (int c = 0; c < params.channels; c++) {
    model.writes.push_back({3, dky::reg::channel(c, dky::reg::CH_NEIGHBORS_0), map.neighbor_word(c, 0), 0xF});
    model.writes.push_back({3, dky::reg::channel(c, dky::reg::CH_NEIGHBORS_1), map.neighbor_word(c, 1), 0xF});
  }
  model.writes.push_back({4, dky::reg::COMMIT, 1, 0xF});
  model.writes.push_back({5, dky::reg::RUN_MODE, dky::MODE_RUN, 0xF});
  for (int n = 0; n < trigger + 40; n++) {
    dky::CrossingInput input;
    input.capture_cycle = 100 + 11 * uint64_t(n);
    input.samples.assign(size_t(params.channels), 400);
    if (n == hit_crossing) input.samples[size_t(seed_channel)] = 600;
    input.l1a = n == trigger;
    model.crossings.push_back(input);
  }
  model.run();

  check_equal(bench, int64_t(model.events.size()), 1, "accepted events");
  if (model.events.empty()) return;
  const dky::Event& event = model.events[0];
  check_equal(bench, event.t0, hit_crossing, "triggered crossing");
  check_equal(bench, event.bcid, hit_crossing, "BCID of t0");
  check_equal(bench, model.hit[hit_crossing][size_t(seed_channel)], 1, "hit on the seed");
  std::vector<int> expected = {seed_channel};
  for (int n : map.physics_neighbors[size_t(seed_channel)]) expected.push_back(n);
  std::sort(expected.begin(), expected.end());
  std::vector<int> shipped;
  for (const auto& ch : event.shipped) shipped.push_back(ch.channel);
  if (shipped != expected) bench.error("shipped set is not the seed and its eight neighbours");
  if (!event.shipped.empty() && event.shipped[0].samples.size() != 5) bench.error("default window is not 5");
  for (const auto& ch : event.shipped) {
    if (ch.channel == seed_channel && ch.samples[2] != 600) bench.error("seed sample not at the window offset");
  }
  if (event.partial) bench.error("event flagged partial with every lane written");
}

// TRIGGER RULES ON A SCRIPTED RECORDING
void scripted_triggers(Bench& bench) {
  dky::Params params;
  dky::Model model(params);
  model.writes.push_back({1, dky::reg::ORBIT_LEN, 50, 0xF});
  model.writes.push_back({1, dky::reg::LATENCY, 20, 0xF});
  model.writes.push_back({1, dky::reg::TRIGGER, 3, 0xF});
  model.writes.push_back({2, dky::reg::COMMIT, 1, 0xF});
  model.writes.push_back({3, dky::reg::RUN_MODE, dky::MODE_RUN, 0xF});
  for (int n = 0; n < 140; n++) {
    dky::CrossingInput input;
    input.capture_cycle = 100 + 11 * uint64_t(n);
    input.samples.assign(size_t(params.channels), 400);
    if (n == 10) input.samples[0] = 2000;
    input.l1a = n == 5 || n == 7 || n == 10 || n == 60 || n == 70 || n == 81;
    input.resync = n == 70;
    input.ecr = n == 80;
    input.bcr = n == 90;
    input.cal = n == 100;
    model.crossings.push_back(input);
  }
  model.run();

  check_equal(bench, int64_t(model.events.size()), 5, "accepted events");
  check_equal(bench, model.rejected_spacing, 1, "rejected for spacing");
  check_equal(bench, model.bcr_misaligned, 1, "misaligned BCR");
  check_equal(bench, model.bcid[90], 0, "BCID after BCR");
  check_equal(bench, model.orbit[90], 1, "orbit after BCR");
  check_equal(bench, model.cal_inject[100], 1, "calibration pulse");
  check_equal(bench, model.hit[10][0], 0, "hit forced to zero while acquiring");
  if (model.events.size() != 5) return;
  const struct {
    uint32_t id, bcid, orbit;
    bool dropped, partial;
  } expected[] = {
      {0, 35, 0xFFFFF, false, false}, {2, 40, 0xFFFFF, true, true}, {3, 40, 0, false, false},
      {0, 30, 0xFFFFF, false, false}, {0, 41, 0xFFFFF, false, false},
  };
  for (size_t i = 0; i < 5; i++) {
    const dky::Event& event = model.events[i];
    const std::string name = "scripted event " + std::to_string(i);
    check_equal(bench, event.id, expected[i].id, name + " ID");
    check_equal(bench, event.bcid, expected[i].bcid, name + " BCID");
    check_equal(bench, event.orbit, expected[i].orbit, name + " orbit");
    check_equal(bench, event.dropped_before, expected[i].dropped, name + " dropped-before");
    check_equal(bench, event.partial, expected[i].partial, name + " partial");
  }
}

// DECIMATED PEDESTAL RUN ON A SCRIPTED RECORDING
// DECIM = 3 with an orbit of 52 crossings, so BCIDs 0, 8, .. 48 are processed. Channel 0 has the
// short filter, which a bypassed step of 10 counts does not reach. A pulse at a skipped crossing
// is not seen, a pulse at a processed crossing has no look-ahead, and a BCR that makes the
// crossing after BCID 0 another BCID 0 gives it one.
void decimated_run(Bench& bench) {
  namespace reg = dky::reg;
  dky::Params params;
  dky::Model model(params);
  const int orbit = 52, step = 600, skipped_pulse = 601, processed_pulse = 612, bcr = 625;
  model.writes.push_back({1, reg::ORBIT_LEN, uint32_t(orbit), 0xF});
  model.writes.push_back({1, reg::PEDESTAL, 4 | 3 << 4, 0xF});
  model.writes.push_back({1, reg::channel(0, reg::CH_COEF_A), 57344, 0xF});
  model.writes.push_back({1, reg::channel(0, reg::CH_COEF_B), 32768, 0xF});
  model.writes.push_back({1, reg::channel(0, reg::CH_COEF_G), 4096, 0xF});
  model.writes.push_back({2, reg::COMMIT, 1, 0xF});
  model.writes.push_back({3, reg::RUN_MODE, dky::MODE_PEDESTAL, 0xF});
  for (int n = 0; n < 700; n++) {
    dky::CrossingInput input;
    input.capture_cycle = 100 + 11 * uint64_t(n);
    input.samples.assign(size_t(params.channels), 400);
    if (n >= step) input.samples[0] = 410;
    if (n == skipped_pulse) input.samples[2] = 700;
    if (n == processed_pulse) input.samples[3] = 700;
    if (n == bcr - 1) input.samples[4] = 700;
    input.bcr = n == bcr;
    input.edge_left = 0xFF;
    model.crossings.push_back(input);
  }
  model.run();

  auto bcid = [&](int n) { return n < bcr ? n % orbit : (n - bcr) % orbit; };
  int skip_errors = 0, update_errors = 0, hits = 0;
  for (int n = 0; n < 700; n++) {
    const bool skip = bcid(n) % 8 != 0;
    if (bool(model.skipped[size_t(n)]) != skip && ++skip_errors <= 3)
      bench.error("decimated run: crossing " + std::to_string(n) + " skipped " + std::to_string(model.skipped[size_t(n)]));
    for (int q = 0; q < params.channels; q++) {
      if (skip && (model.updated[size_t(n)][size_t(q)] || model.spatial[size_t(n)][size_t(q)] || model.keep[size_t(n)][size_t(q)]) &&
          ++update_errors <= 3)
        bench.error("decimated run: channel " + std::to_string(q) + " formed something in skipped crossing " + std::to_string(n));
      hits += model.hit[size_t(n)][size_t(q)];
    }
    if (skip && (model.edge_left_out[size_t(n)] || model.edge_right_out[size_t(n)])) bench.error("decimated run: edge bits of a skipped crossing");
  }

  // Acquisition from crossing 0 ends with the 64th processed crossing after it
  int processed = 0, last_fast = 0;
  for (int n = 1; processed < 64; n++)
    if (bcid(n) % 8 == 0) processed++, last_fast = n;
  check_equal(bench, model.acquiring[size_t(last_fast + 7)][0], 1, "decimated run: acquiring before the 64th fast update");
  check_equal(bench, model.acquiring[size_t(last_fast + 8)][0], 0, "decimated run: acquiring after the 64th fast update");

  // The step is bypassed: D = 10 counts, under the threshold, so the update of crossing 604 is
  // applied from A = 400 << 10 and R = 8
  check_equal(bench, model.accumulator_history[0][603], 400 << 10, "decimated run: pedestal before the step");
  check_equal(bench, model.updated[604][0], 1, "decimated run: update after the bypassed step");
  check_equal(bench, model.accumulator_history[0][604], (400 << 10) + (((10 << 10) + 8) >> 4), "decimated run: pedestal after the step");

  // The pulse at a skipped crossing leaves the next processed update alone. The one at a
  // processed crossing gates its own update and forms no hit, because its look-ahead is skipped.
  check_equal(bench, model.updated[604][2], 1, "decimated run: update after a pulse at a skipped crossing");
  check_equal(bench, model.gated[size_t(processed_pulse)][3], 1, "decimated run: pulse at a processed crossing gated");
  check_equal(bench, model.hit[size_t(processed_pulse)][3], 0, "decimated run: hit with a skipped look-ahead");
  check_equal(bench, model.hit_count[3], 0, "decimated run: hit counter without look-ahead");

  // After the BCR two processed crossings follow each other, so BCID 0 before it has a hit
  check_equal(bench, model.skipped[size_t(bcr)], 0, "decimated run: crossing of the BCR");
  check_equal(bench, model.hit[size_t(bcr - 1)][4], 1, "decimated run: hit before the BCR");
  check_equal(bench, model.hit_count[4], 1, "decimated run: hit counter before the BCR");
  check_equal(bench, hits, 1, "decimated run: hit bits in the whole run");
}

// RETURN TO RUN ON A SCRIPTED RECORDING
// A decimated run (K = 8, DECIM = 3, orbit of 64) goes to RUN at crossing 704, BCID 0, which
// is also crossing B of a commit that unmasks channel 1. Channel 0 has the short filter, which
// the return must prime, and returns with a noise restart. Channel 1 starts an acquisition
// there, so its return restarts no noise. DECIM still gates the updates in RUN.
void return_to_run(Bench& bench) {
  namespace reg = dky::reg;
  dky::Params params;
  dky::Model model(params);
  const int orbit = 64, back = 704, count = 1230;
  auto capture = [](int n) { return 100 + 11 * uint64_t(n); };
  model.writes.push_back({1, reg::ORBIT_LEN, uint32_t(orbit), 0xF});
  model.writes.push_back({1, reg::PEDESTAL, 8 | 3 << 4, 0xF});
  model.writes.push_back({1, reg::channel(1, reg::CH_CTRL), 1, 0xF});
  model.writes.push_back({1, reg::channel(0, reg::CH_COEF_A), 57344, 0xF});
  model.writes.push_back({1, reg::channel(0, reg::CH_COEF_B), 32768, 0xF});
  model.writes.push_back({1, reg::channel(0, reg::CH_COEF_G), 4096, 0xF});
  model.writes.push_back({2, reg::COMMIT, 1, 0xF});
  model.writes.push_back({3, reg::RUN_MODE, dky::MODE_PEDESTAL, 0xF});
  model.writes.push_back({capture(650) - 1, reg::channel(1, reg::CH_CTRL), 0, 0xF});
  model.writes.push_back({capture(650), reg::COMMIT, 1, 0xF});
  model.writes.push_back({capture(back) - 3, reg::RUN_MODE, dky::MODE_RUN, 0xF});
  for (int n = 0; n < count; n++) {
    dky::CrossingInput input;
    input.capture_cycle = capture(n);
    input.samples.assign(size_t(params.channels), 400);
    model.crossings.push_back(input);
  }
  model.run();

  int returns = 0;
  for (int n = 0; n < count; n++) returns += model.returned[size_t(n)][0];
  check_equal(bench, model.commit_crossings().empty() ? -1 : model.commit_crossings().back(), back, "return: crossing B");
  check_equal(bench, model.returned[size_t(back)][0], 1, "return: channel 0 returns");
  check_equal(bench, returns, 1, "return: returns of channel 0");
  check_equal(bench, model.returned[size_t(back)][size_t(params.slot_of_index(128))], 0, "return: shadow slot");

  // Primed, so D = 0: the update of the return is applied and the noise set
  check_equal(bench, model.updated[size_t(back)][0], 1, "return: update of the return applied");
  check_equal(bench, model.accumulator_history[0][size_t(back)], 400 << 10, "return: pedestal at the return");
  check_equal(bench, model.noise_history[0][size_t(back)], 1024, "return: noise set at the return");
  check_equal(bench, model.noise_restart[size_t(back)][0], 64, "return: restart count at the return");

  // Updates at BCID 0 mod 8 only, N with k = 4 from N = 1024 and RN = 8 with e = 0
  check_equal(bench, model.noise_restart[size_t(back + 7)][0], 64, "return: restart count before the next applied update");
  check_equal(bench, model.noise_history[0][size_t(back + 8)], 960, "return: first noise update");
  check_equal(bench, model.noise_history[0][size_t(back + 16)], 900, "return: second noise update");
  check_equal(bench, model.noise_restart[size_t(back + 8 * 64 - 1)][0], 1, "return: one restart update left");
  check_equal(bench, model.noise_restart[size_t(back + 8 * 64)][0], 0, "return: restart over after 64 updates");
  check_equal(bench, model.acquiring[size_t(back + 8)][0], 0, "return: the restart is not acquiring");

  // The unmask starts an acquisition at the return, whose load sets the noise
  check_equal(bench, model.returned[size_t(back)][1], 1, "return: channel 1 primed at the return");
  check_equal(bench, model.acquiring[size_t(back)][1], 1, "return: channel 1 acquiring");
  check_equal(bench, model.noise_restart[size_t(back)][1], 0, "return: channel 1 restarts no noise");
  check_equal(bench, model.noise_history[1][size_t(back)], 1024, "return: channel 1 loads the noise");
  check_equal(bench, model.accumulator_history[1][size_t(back)], 400 << 10, "return: channel 1 loads the pedestal");
}

// RETURN AT A REALIGNMENT
// The lanes go from PEDESTAL to RUN at crossing n = 200, whose period a strobe at phase 3 cuts.
// Slots 0 to 2 are presented in n and dropped, slots 3 to 10 are never presented in n, so every
// physics slot returns with its sample of n + 1, and the update of n + 1 sets the noise.
void return_at_realignment(Bench& bench) {
  namespace reg = dky::reg;
  dky::Params params;
  dky::Model model(params);
  const int n = 200, phase = 3;
  auto capture = [&](int crossing) {
    return 100 + 11 * uint64_t(crossing) - (crossing > n ? uint64_t(10 - phase) : 0);
  };
  model.writes.push_back({1, reg::RUN_MODE, dky::MODE_PEDESTAL, 0xF});
  model.writes.push_back({capture(n) - 3, reg::RUN_MODE, dky::MODE_RUN, 0xF});
  for (int t = 0; t < 260; t++) {
    dky::CrossingInput input;
    input.capture_cycle = capture(t);
    input.samples.assign(size_t(params.channels), 400);
    model.crossings.push_back(input);
  }
  model.run();

  check_equal(bench, model.realign_phase[n + 1], phase, "realigned return: phase of the cut");
  int wrong = 0;
  for (int q = 0; q < params.channels; q++) {
    const bool right = !model.returned[n][size_t(q)] && model.returned[n + 1][size_t(q)] &&
                       model.noise_history[size_t(q)][n + 1] == 1024 && model.noise_restart[n + 1][size_t(q)] == 64;
    if (!right && ++wrong <= 3) bench.error("realigned return: channel " + std::to_string(q) + " does not return at n + 1");
  }
  check_equal(bench, model.returned[n + 1][size_t(params.slot_of_index(128))], 0, "realigned return: shadow slot");
}


// OPTIMAL-FILTER WORKED EXAMPLES
// The frame example with set 0 of a = (-1.0, 1.0), b = (-0.5, 0.5) and OF_TIME_MIN at 400
void of_frame_examples(Bench& bench) {
  dky::Params params;
  dky::OfTable table;
  table.a[0][0] = int16_t(0xF000);
  table.a[0][1] = 0x1000;
  table.b[0][0] = int16_t(0xF800);
  table.b[0][1] = 0x0800;
  dky::Event event;
  event.id = 5;
  event.bcid = 100;
  event.orbit = 3;
  event.window = 2;
  event.offset = 1;
  event.of_enable = true;
  event.shipped = {{1, false, false, {1000, 1200}}, {7, true, false, {16383, 900}}};

  const dky::OfRecord first = dky::of_record(table, event.shipped[0]);
  check_equal(bench, first.sum_a, 819200, "OF example channel 1 S_A");
  check_equal(bench, first.energy, 800, "OF example channel 1 E");
  check_equal(bench, first.sum_f, 409600, "OF example channel 1 S_F");
  check_equal(bench, first.tau, 128, "OF example channel 1 tau");
  check_equal(bench, first.time_invalid, 0, "OF example channel 1 time valid");
  const dky::OfRecord second = dky::of_record(table, event.shipped[1]);
  check_equal(bench, second.sum_a, -63418368, "OF example channel 7 S_A");
  check_equal(bench, second.energy, -61932, "OF example channel 7 E");
  check_equal(bench, second.time_invalid, 1, "OF example channel 7 time invalid");
  check_equal(bench, second.tau, 0, "OF example channel 7 tau");
  event.shipped[0].record = first.word;
  event.shipped[1].record = second.word;

  const std::vector<uint32_t> with_records = {0xDC122102, 0x00000005, 0x06400003, 0x00000082, 0x00000000,
                                              0x00000000, 0x00000000, 0x20000000, 0x0FA04B0F, 0xFFC38400,
                                              0x00C80200, 0xC3850003, 0x000E0000, 0x22056AEE};
  const std::vector<uint32_t> records_only = {0xDC122302, 0x00000005, 0x06400003, 0x00000082, 0x00000000,
                                              0x00000000, 0x00000000, 0x20000000, 0x00C80200, 0xC3850003,
                                              0x000C0000, 0xC09EDF9B};
  if (dky::encode_frame(params, event) != with_records)
    bench.error("OF worked example does not match the specification");
  event.records_only = true;
  if (dky::encode_frame(params, event) != records_only)
    bench.error("records-only worked example does not match the specification");

  // Decoded back, with the records and without the samples of a records-only frame
  for (const auto* words : {&with_records, &records_only}) {
    dky::Event decoded;
    std::string problem;
    const bool only = words == &records_only;
    if (!dky::decode_frame(params, *words, decoded, problem)) {
      bench.error("OF worked example does not decode: " + problem);
      continue;
    }
    if (!decoded.of_enable || decoded.records_only != only || decoded.shipped.size() != 2 ||
        decoded.shipped[0].record != 0x00C80200 || decoded.shipped[1].record != 0xC3850003 ||
        decoded.shipped[1].samples.size() != (only ? 0u : 2u))
      bench.error("OF worked example decodes to other records or sections");
  }

  // Records-only without the OF bit is no frame
  auto broken = records_only;
  broken[0] &= ~0x100u;
  broken.back() = dky::crc32(broken, broken.size() - 1);
  dky::Event decoded;
  std::string problem;
  if (dky::decode_frame(params, broken, decoded, problem)) bench.error("H0[9] without H0[8] decoded");

  // No channel: both bits still set, no payload and no OF section
  dky::Event empty;
  empty.of_enable = empty.records_only = true;
  const auto words = dky::encode_frame(params, empty);
  check_equal(bench, int64_t(words.size()), 9, "words of an empty records-only frame");
  check_equal(bench, words[0] >> 8 & 3, 3, "H0[9:8] of an empty records-only frame");
  if (!dky::decode_frame(params, words, decoded, problem)) bench.error("empty OF frame does not decode: " + problem);
}

// RECORD ARITHMETIC
// Rounding, clamps and the time rule at their edges
void of_record_cases(Bench& bench) {
  auto record = [](std::vector<uint16_t> x, std::vector<int> a, std::vector<int> b, bool saturated, int time_min) {
    int16_t ta[8] = {}, tb[8] = {};
    for (size_t i = 0; i < a.size(); i++) ta[i] = int16_t(a[i]);
    for (size_t i = 0; i < b.size(); i++) tb[i] = int16_t(b[i]);
    return dky::of_record(x, ta, tb, saturated, time_min);
  };

  // E rounds half up: S_A of -512 gives 0, -513 gives -1, 511 gives 0, 512 gives 1
  check_equal(bench, record({512}, {-1}, {}, false, 0).energy, 0, "E of S_A -512");
  check_equal(bench, record({513}, {-1}, {}, false, 0).energy, -1, "E of S_A -513");
  check_equal(bench, record({511}, {1}, {}, false, 0).energy, 0, "E of S_A 511");
  check_equal(bench, record({511}, {1}, {}, false, 0).time_invalid, 1, "time of E 0 with OF_TIME_MIN 0");
  const dky::OfRecord one = record({512}, {1}, {0}, false, 0);
  check_equal(bench, one.energy, 1, "E of S_A 512");
  check_equal(bench, one.time_invalid, 0, "time of E 1 with OF_TIME_MIN 0");
  check_equal(bench, one.word, 1u << 14, "record of E 1, tau 0");

  // Energy saturates at the field, and tau is taken from the full sums
  const std::vector<uint16_t> full(8, 16383);
  const dky::OfRecord high = record(full, std::vector<int>(8, 0x7FFF), std::vector<int>(8, 0x7FFF), false, 0);
  check_equal(bench, high.sum_a, int64_t(8) * 0x7FFF * 16383, "S_A of the largest sum");
  check_equal(bench, high.energy, 131071, "E clamped high");
  check_equal(bench, high.tau, 256, "tau of S_F = S_A");
  const dky::OfRecord low = record(full, std::vector<int>(8, -0x8000), {}, false, 0);
  check_equal(bench, low.energy, -131072, "E clamped low");
  check_equal(bench, low.word, 0x80000002u, "record of E -131072, invalid time");

  // tau rounds half away from zero and clamps at 2047 and -2048
  check_equal(bench, record({1000}, {4096}, {16}, false, 0).tau, 1, "tau of one");
  check_equal(bench, record({1000}, {8192}, {16}, false, 0).tau, 1, "tau of 0.5 rounds away");
  check_equal(bench, record({1000}, {8192}, {-16}, false, 0).tau, -1, "tau of -0.5 rounds away");
  check_equal(bench, record({1000}, {8192}, {-15}, false, 0).tau, 0, "tau of -0.47");
  check_equal(bench, record({1000}, {4096}, {0x7FFF}, false, 0).tau, 2047, "tau clamped high");
  check_equal(bench, record({1000}, {4096}, {-0x8000}, false, 0).tau, -2048, "tau clamped low");
  check_equal(bench, record({1000}, {4096}, {-0x8000}, false, 0).word >> 2 & 0xFFF, 0x800, "tau -2048 field");
  check_equal(bench, record({1000}, {4096}, {-4096}, false, 0).tau, -256, "tau of -1 crossing");

  // The time rule: E at OF_TIME_MIN is valid, one below is not, a saturated channel never is
  check_equal(bench, record({400}, {4096}, {1024}, false, 1600).time_invalid, 0, "E at OF_TIME_MIN");
  check_equal(bench, record({400}, {4096}, {1024}, false, 1601).time_invalid, 1, "E below OF_TIME_MIN");
  const dky::OfRecord saturated = record({400}, {4096}, {1024}, true, 0);
  check_equal(bench, saturated.word, 1600u << 14 | 3u, "record of a saturated channel");

  // Taps past W are not used
  check_equal(bench, record({100, 200}, {4096, 4096, 4096}, {}, false, 0).sum_a, 4096 * 300, "taps past W");
}

// DIRECT REGISTERS, BUSY AND REFUSED WRITES ON A SCRIPTED RECORDING
// Two OF events at crossings 30 and 45 with frames done at cycles 600 and 700, and ENABLE
// committed off for crossing B = 50, whose capture cycle is 650. ENABLE is committed on again
// for B = 100, captured in cycle 1200, with an OF event at that crossing: a write that ends in
// its decision cycle 1202 is taken and used by its records, one that ends in 1203 is refused.
void of_scripted_busy(Bench& bench) {
  namespace reg = dky::reg;
  dky::Params params;
  dky::Model model(params);
  model.writes.push_back({1, reg::of_coef_a(0, 0), 0x1000, 0xF});
  model.writes.push_back({1, reg::ORBIT_LEN, 50, 0xF});
  model.writes.push_back({1, reg::LATENCY, 20, 0xF});
  model.writes.push_back({1, reg::WINDOW, 0x124, 0xF});
  model.writes.push_back({2, reg::of_set(0), 0x4, 0xF});
  model.writes.push_back({3, reg::OF_TIME_MIN, 0xFFFFFF10, 0x1});
  model.writes.push_back({3, reg::OF_CTRL, 1, 0xF});
  model.writes.push_back({4, reg::COMMIT, 1, 0xF});
  model.writes.push_back({5, reg::of_coef_a(0, 1), 0x1000, 0xF});  // busy from cycle 5 on, so taken
  model.writes.push_back({6, reg::of_coef_a(0, 2), 0x1000, 0xF});  // refused
  model.writes.push_back({7, reg::RUN_MODE, dky::MODE_RUN, 0xF});
  model.writes.push_back({450, reg::OF_CTRL, 0, 0xF});
  model.writes.push_back({451, reg::COMMIT, 1, 0xF});
  model.writes.push_back({651, reg::of_coef_a(0, 3), 0x1000, 0xF});  // refused, ENABLE of crossing 49
  model.writes.push_back({660, reg::of_coef_a(0, 3), 0x1000, 0xF});  // refused, second event outstanding
  model.writes.push_back({701, reg::of_coef_a(0, 3), 0x1000, 0xF});  // refused, its last word in 700
  model.writes.push_back({702, reg::of_coef_a(0, 4), 0x1000, 0xF});  // taken
  model.writes.push_back({710, reg::OF_CTRL, 1, 0xF});
  model.writes.push_back({711, reg::COMMIT, 1, 0xF});
  model.writes.push_back({1202, reg::of_coef_a(0, 0), 0x2000, 0xF});  // taken, busy from phase 1
  model.writes.push_back({1203, reg::of_coef_a(0, 5), 0x1000, 0xF});  // refused
  for (int n = 0; n < 110; n++) {
    dky::CrossingInput input;
    input.capture_cycle = 100 + 11 * uint64_t(n);
    input.samples.assign(size_t(params.channels), 400);
    input.l1a = n == 30 || n == 45 || n == 100;
    model.crossings.push_back(input);
  }
  model.frame_done = {600, 700};
  model.run();

  const bool refused[] = {false, false, false, false, false, false, false, false, false, true, false,
                          false, false, true,  true,  true,  false, false, false, false, true};
  for (size_t i = 0; i < model.writes.size(); i++)
    check_equal(bench, model.refused(i), refused[i], "refusal of scripted write " + std::to_string(i));
  const struct {
    uint64_t cycle;
    bool busy;
  } busy[] = {{4, false},   {5, true},     {100, true},   {650, true},  {651, true},
              {652, true},  {700, true},   {701, false},  {1201, false}, {1202, true}};
  for (const auto& [cycle, value] : busy) {
    check_equal(bench, model.of_busy(cycle), value, "OF busy in cycle " + std::to_string(cycle));
    check_equal(bench, model.register_in(reg::STATUS, cycle) >> 9 & 1, value,
                "STATUS[9] in cycle " + std::to_string(cycle));
  }
  check_equal(bench, model.register_in(reg::OF_TIME_MIN, 10), 0x110, "OF_TIME_MIN after a byte write");
  check_equal(bench, model.register_in(reg::of_coef_a(0, 1), 10), 0x1000, "coefficient taken before busy");
  check_equal(bench, model.register_in(reg::of_coef_a(0, 2), 10), 0, "coefficient of a refused write");
  check_equal(bench, model.register_in(reg::of_coef_a(0, 4), 703), 0x1000, "coefficient written when idle");
  check_equal(bench, model.register_in(reg::of_set(0), 10), 0x4, "OF_SET_0");

  // Keep-all ships every channel: channel 0 with a = (1, 1), channel 1 with the empty set 1, and
  // for the third event channel 0 with a = (2, 1, 0, 0, 1)
  check_equal(bench, int64_t(model.events.size()), 3, "scripted OF events");
  if (model.events.size() == 3 && model.events[2].shipped.size() == size_t(params.channels))
    check_equal(bench, model.events[2].shipped[0].record, 6400u << 14, "record after a write in the decision cycle");
  for (const dky::Event& event : model.events) {
    if (&event == &model.events.back()) break;
    if (!event.of_enable || event.records_only || event.shipped.size() != size_t(params.channels)) {
      bench.error("scripted OF event not framed with OF over every channel");
      continue;
    }
    check_equal(bench, event.shipped[0].record, 3200u << 14, "record of channel 0");
    check_equal(bench, event.shipped[1].record, 2, "record of channel 1");
    const auto words = dky::encode_frame(params, event);
    check_equal(bench, int64_t(words.size()), 3 + 4 + 8 + 280 + 128 + 2, "words of a frame with OF");
  }
}

// OF_SET WORDS OF THE REDUCED BUILDS
void of_set_words(Bench& bench) {
  dky::Params reduced;
  reduced.channels = 32;
  dky::Params partial;
  partial.channels = 100;
  check_equal(bench, dky::reg_info(reduced, dky::reg::of_set(1)).mask, 0xFFFFFFFF, "second OF_SET word at 32 channels");
  check_equal(bench, dky::reg_info(reduced, dky::reg::of_set(2)).access, dky::REG_NONE, "third OF_SET word at 32 channels");
  check_equal(bench, dky::reg_info(partial, dky::reg::of_set(6)).mask, 0xFF, "seventh OF_SET word at 100 channels");
  check_equal(bench, dky::reg_info(partial, dky::reg::of_set(7)).access, dky::REG_NONE, "eighth OF_SET word at 100 channels");
  dky::OfTable table;
  dky::of_table_write(partial, table, dky::reg::of_set(6), 0xFFFFFFFF, 0xF);
  check_equal(bench, dky::of_table_read(partial, table, dky::reg::of_set(6)), 0xFF, "absent channels read 0");
  check_equal(bench, table.set_of(99), 3, "set index of channel 99");
}


// RECORDS AGAINST A SECOND FORM OF THE RULES
// E as the floor of a long double quotient and tau by quotient and remainder, on random windows
// with small values drawn often so that ties and the clamps are met
void of_record_random(Bench& bench) {
  dky::Random random(bench.random.range(1, 1 << 30));
  int wrong = 0, valid = 0, clamped = 0;
  for (int n = 0; n < 20000; n++) {
    const int window = random.range(1, 8);
    const bool small = random.chance(0.5);
    std::vector<uint16_t> x;
    int16_t a[8], b[8];
    for (int i = 0; i < 8; i++) {
      a[i] = int16_t(small ? random.range(-64, 64) : random.chance(0.1) ? (random.chance(0.5) ? -0x8000 : 0x7FFF)
                                                                         : random.range(-0x8000, 0x7FFF));
      b[i] = int16_t(small ? random.range(-64, 64) : random.range(-0x8000, 0x7FFF));
      if (i < window) x.push_back(uint16_t(small ? random.range(0, 40) : random.chance(0.1) ? 16383 : random.range(0, 16383)));
    }
    const bool saturated = random.chance(0.1);
    const int time_min = random.chance(0.5) ? random.range(0, 8) : random.range(0, 0x1FFFF);
    const dky::OfRecord got = dky::of_record(x, a, b, saturated, time_min);

    int64_t sum_a = 0, sum_f = 0;
    for (int i = 0; i < window; i++) {
      sum_a += int64_t(a[i]) * x[size_t(i)];
      sum_f += int64_t(b[i]) * x[size_t(i)];
    }
    const long double quarter = std::floor((static_cast<long double>(sum_a) + 512.0L) / 1024.0L);
    const int64_t energy = std::clamp<int64_t>(int64_t(quarter), -131072, 131071);
    const bool invalid = saturated || energy < time_min || energy < 1;
    int64_t tau = 0;
    if (!invalid) {
      const int64_t magnitude = 256 * (sum_f < 0 ? -sum_f : sum_f);
      int64_t q = magnitude / sum_a;
      if (2 * (magnitude % sum_a) >= sum_a) q++;
      tau = sum_f < 0 ? -std::min<int64_t>(q, 2048) : std::min<int64_t>(q, 2047);
      valid++;
      clamped += q >= 2047;
    }
    const uint32_t word = (uint32_t(energy) & 0x3FFFF) << 14 | (uint32_t(tau) & 0xFFF) << 2 | uint32_t(invalid) << 1 |
                          uint32_t(saturated);
    if (got.word != word && ++wrong <= 3)
      bench.error("OF record " + std::to_string(n) + ": S_A " + std::to_string(sum_a) + " S_F " + std::to_string(sum_f) +
                  " gives " + std::to_string(got.word) + ", expected " + std::to_string(word));
  }
  std::printf("OF records against the second form: %d of 20000 differ, %d with a valid time, %d clamped\n", wrong, valid,
              clamped);
}

}  // namespace

// MODEL SELF-TEST
DKY_TEST(model_selftest) {
  frame_example(bench);
  filter_steps(bench);
  pedestal_steps(bench);
  precision(bench);
  scripted_event(bench);
  scripted_triggers(bench);
  decimated_run(bench);
  return_to_run(bench);
  return_at_realignment(bench);
  of_frame_examples(bench);
  of_record_cases(bench);
  of_scripted_busy(bench);
  of_set_words(bench);
  of_record_random(bench);
}
