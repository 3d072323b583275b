// Directed tests of realignment against the model: lane values and triggers around the cut.

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <set>

#include "Vdky_top.h"
#include "review_cases.h"
#include "review_util.h"

namespace review = dky::review;
using dky::Bench;
using dky::RunSetup;

namespace dky {
namespace realign {

// PILE-UP FLAG OF THE CUT TESTS
constexpr int PILEUP_STEP = 40;
constexpr int PILEUP_WINDOW = 4;

// LANE VALUES
std::vector<int> readback_channels(const Params& params) {
  std::vector<int> indices;
  for (int c = 0; c < params.channels; c++) indices.push_back(c);
  for (int j = 0; j < 4; j++) indices.push_back(128 + j);
  return indices;
}

int compare_slots(Bench& bench, const std::string& when, const std::vector<int>& indices,
                  std::vector<uint32_t>* hit_counts, std::vector<uint32_t>* statuses) {
  const Params& params = bench.params;
  bench.model.crossings.resize(size_t(bench.captured() + 1));
  bench.model.run();
  int mismatches = 0;
  std::vector<int> by_slot(11, 0);
  if (hit_counts) hit_counts->clear();
  if (statuses) statuses->clear();
  for (int index : indices) {
    const int slot = params.slot_of_index(index);
    const uint32_t want[4] = {
        uint32_t(bench.model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF,
        uint32_t(bench.model.pedestal[size_t(slot)].noise) & 0xFFFF,
        bench.model.hit_count[size_t(slot)],
        uint32_t(bench.model.acquiring_now[size_t(slot)]),
    };
    const uint32_t offsets[4] = {reg::CH_PEDESTAL, reg::CH_NOISE, reg::CH_HIT_COUNT, reg::CH_STATUS};
    const char* names[4] = {"CH_PEDESTAL", "CH_NOISE", "CH_HIT_COUNT", "CH_STATUS"};
    for (int i = 0; i < 4; i++) {
      const ApbResult seen = bench.read(reg::lane_value(index, offsets[i]));
      if (i == 2 && hit_counts) hit_counts->push_back(seen.data);
      if (i == 3 && statuses) statuses->push_back(seen.data);
      if (!seen.error && seen.data == want[i]) continue;
      by_slot[size_t(slot / params.lanes())]++;
      if (++mismatches <= 6)
        bench.error(when + ": channel " + std::to_string(index) + " (slot " + std::to_string(slot / params.lanes()) +
                    " of lane " + std::to_string(slot % params.lanes()) + ") " + names[i] + " reads " +
                    review::hex(seen.data) + ", expected " + review::hex(want[i]));
    }
  }
  if (mismatches > 6) bench.error(when + ": " + std::to_string(mismatches) + " lane values differ from the model");
  if (mismatches > 0) {
    std::printf("%s: differences by slot:", when.c_str());
    for (int s = 0; s < 11; s++) std::printf(" %d", by_slot[size_t(s)]);
    std::printf("\n");
  }
  return mismatches;
}

// Realigns at phase p of the period three crossings ahead and runs past the realigning capture
int64_t cut(Bench& bench, int phase) {
  const int64_t crossing = bench.realign(phase);
  while (bench.captured() < crossing) bench.step();
  return crossing;
}

// Edge selects of the tower map, random edge inputs and the pile-up flag on
void with_edges_and_pileup(Bench& bench, RunSetup& setup) {
  setup.edges = true;
  setup.pileup = PILEUP_STEP | PILEUP_WINDOW << 16;
  bench.edge_probability = 0.05;
}

// One sample of a channel, a number of counts above its baseline
void spike(Bench& bench, int channel, int64_t crossing, int counts) {
  const long base = std::lround(bench.adc.baseline[size_t(channel)]);
  bench.adc.forced[{channel, crossing}] = uint16_t(base + counts);
}

std::vector<int> edge_channels(Bench& bench, bool left) {
  std::vector<int> list;
  for (int word = 0; word < 2; word++)
    for (int i = 0; i < 4; i++) {
      const uint32_t entry = bench.map.edge_word(left, word) >> (8 * i) & 0xFF;
      if (entry & 0x80) list.push_back(int(entry & 0x7F));
    }
  return list;
}

// PEDESTAL, NOISE AND EDGE BITS AROUND A CUT
// The slots acquire from OFF at k = 4, track at k = 4 for a while, and the strobe then moves to
// phase p of P(n). Spikes on the left edge channels at n - 3 and on the right ones at n - 2 put
// hit bits on the edge outputs across the cut. The lanes stop a few crossings later, so that the
// readback shows the updates around the cut before later updates wash them out.
void pedestal_sweep(Bench& bench, const std::vector<int>& phases) {
  dky::RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  with_edges_and_pileup(bench, setup);
  bench.reset();
  dky::configure(bench, setup);
  bench.write(reg::PEDESTAL, 4);
  bench.commit();
  bench.start_strobes();
  for (int phase : phases) {
    dky::set_mode(bench, MODE_PEDESTAL);
    bench.run_crossings(95);
    const int64_t n = bench.captured() + 8;
    for (int channel : edge_channels(bench, true)) {
      spike(bench, channel, n - 5, 300);
      spike(bench, channel, n - 3, 300);
    }
    for (int channel : edge_channels(bench, false)) spike(bench, channel, n - 2, 300);
    while (bench.captured() < n - 3) bench.step();
    if (cut(bench, phase) != n + 1) throw Failure("the cut missed its crossing");
    bench.run_crossings(3);
    dky::set_mode(bench, MODE_OFF);
    bench.run_crossings(12);
    const int mismatches =
        compare_slots(bench, "realignment at phase " + std::to_string(phase), readback_channels(bench.params));
    std::printf("realignment at phase %d: %d lane values differ from the model\n", phase, mismatches);
  }
  dky::check_against_model(bench);
  review::expect_register(bench, review::PHASE_REALIGNS, uint32_t(phases.size()), "PHASE_REALIGNS after the sweep");
}

// ACQUISITION AROUND A CUT
// Per phase p (10 is the ordinary strobe, with nothing cut), the lanes leave OFF at c and the
// strobe moves at phase p of P(n), with n = c + 7 or c + 8, so that the loads of c that the
// table of cut updates names are not made. H is live again from n + 68 in slots p + 2 to 5
// for p <= 3, and from n + 67 in the other slots, whose load was cut or not. With n = c the
// cut drops the prime of c, the sample of n + 1 primes and loads, and H is live from n + 73.
// With n = c + 9 at phase 0 every load of c is made, and slot 10 of n - 1, the record that
// arrives in the realigning cycle, follows the prime of c by eight crossings. The cut leaves
// out the updates of n - 8 in slots 6 to 10 and of n - 7 in slots 0 to 5, and the dropped
// crossings n - 1 in slots 2 to 10 and n give none, so H is live from n + 65 in slots 0 and 1
// and from n + 66 in slots 2 to 10.
// A spike on every channel at its first live crossing must count once in CH_HIT_COUNT, and
// CH_STATUS must read 0 after it. Thresholds of 100 counts and no seeds keep over-threshold
// bits out of the count of 64.
// Takes the hit counters read before, and leaves those read after, in the order of
// readback_channels.
void acquisition_cut(Bench& bench, int phase, int lead, std::vector<uint32_t>& hit_counts) {
  const Params& params = bench.params;
  const std::vector<int> channels = readback_channels(params);
  const std::vector<uint32_t> before = hit_counts;
  if (lead == 9 && phase != 0) throw Failure("n = c + 9 is a case of phase 0 only");

  int64_t start = 0, n = 0;
  if (lead == 0) {
    n = bench.realign(phase) - 1;
    start = n;
    while (bench.captured() < start - 1) bench.step();
    dky::set_mode(bench, MODE_PEDESTAL);
    while (bench.captured() < n + 1) bench.step();
  } else {
    dky::set_mode(bench, MODE_PEDESTAL);
    start = bench.captured() + 1;
    while (bench.captured() < start + lead - 3) bench.step();
    if (phase < 10) {
      n = cut(bench, phase) - 1;
    } else {
      n = start + lead;
      while (bench.captured() < n + 1) bench.step();
    }
  }
  if (n != start + lead) throw Failure("the cut missed its crossing");

  auto live = [&](int slot) -> int64_t {
    const int s = slot / params.lanes();
    if (lead == 0) return n + 73;
    if (lead == 9) return n + (s <= 1 ? 65 : 66);
    return n + (phase <= 3 && s >= phase + 2 && s <= 5 ? 68 : 67);
  };
  for (int c = 0; c < params.channels; c++) spike(bench, c, live(params.slot_of_index(c)), 400);
  while (bench.captured() < n + 75) bench.step();
  dky::set_mode(bench, MODE_OFF);
  bench.run_crossings(12);

  const std::string when = "cut at phase " + std::to_string(phase) + " with n = c + " + std::to_string(lead);
  std::vector<uint32_t> statuses;
  const int mismatches = compare_slots(bench, when, channels, &hit_counts, &statuses);
  int late = 0;
  for (size_t index = 0; index < channels.size(); index++) {
    const int channel = channels[index];
    const int slot = params.slot_of_index(channel);
    const std::string name = "channel " + std::to_string(channel) + " (slot " + std::to_string(slot / params.lanes()) +
                             " of lane " + std::to_string(slot % params.lanes()) + ")";
    bool missed = false;
    if (channel < params.channels) {
      const uint32_t counted = hit_counts[index] - before[index];
      if (counted != 1) {
        missed = true;
        if (late < 4)
          bench.error(when + ": " + name + " counted " + std::to_string(counted) + " peaks for the spike at n + " +
                      std::to_string(live(slot) - n) + ", expected 1");
      }
    }
    if (statuses[index] & 1) {
      missed = true;
      if (late < 4) bench.error(when + ": " + name + " still acquiring after crossing n + 75");
    }
    if (bench.model.acquiring[size_t(live(slot))][size_t(slot)])
      bench.error(when + ": the model has " + name + " acquiring at n + " + std::to_string(live(slot) - n));
    late += missed;
  }
  std::printf("%s: %d lane values differ from the model, %d channels not live by the bound\n", when.c_str(),
              mismatches, late);
}

// The cases are pairs of phase and n - c. Called after pedestal_sweep or a first acquisition,
// with the lanes OFF.
void acquisition_cuts(Bench& bench, const std::vector<std::pair<int, int>>& cases) {
  const Params& params = bench.params;
  const int64_t realigns = review::read(bench, review::PHASE_REALIGNS);
  bench.adc.seed_probability = 0;
  for (int c = 0; c < params.channels; c++) bench.write(reg::channel(c, reg::CH_THRESHOLD), 100 | 0x50 << 16);
  bench.commit();
  bench.run_crossings(60);
  std::vector<uint32_t> hit_counts;
  for (int c = 0; c < params.channels; c++) hit_counts.push_back(review::read(bench, reg::lane_value(c, reg::CH_HIT_COUNT)));
  int cuts = 0;
  for (const auto& [phase, lead] : cases) {
    acquisition_cut(bench, phase, lead, hit_counts);
    cuts += phase < 10;
  }
  review::expect_register(bench, review::PHASE_REALIGNS, uint32_t(realigns + cuts), "PHASE_REALIGNS after the acquisition cuts");
}

// EDGE SELECTS AT A COMMIT
// Entry i names channel (i + shift) mod NUM_LANES, so every entry is a channel of slot 0
uint32_t slot_zero_word(const Params& params, int shift, int word) {
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) value |= (0x80u | uint32_t((4 * word + i + shift) % params.lanes())) << (8 * i);
  return value;
}

uint8_t selected_bits(const Model& model, const Config& config, int64_t crossing, bool left) {
  uint8_t bits = 0;
  for (int i = 0; i < 8; i++) {
    const int entry = left ? config.edge_left[i] : config.edge_right[i];
    if ((entry & 0x80) && (entry & 0x7F) < model.params().channels)
      bits |= uint8_t(model.hit[size_t(crossing)][size_t(entry & 0x7F)] << i);
  }
  return bits;
}

// EDGE INPUTS AT A CUT
// The adjacent chips realign with us, each at its own strobe offset d and board delay b. Their
// first row carries a hit at n - 3, their middle row one at n - 2, and the first row another at
// n + 8. At a cut at phase 5 to 8 a chip with d + b < 5 - p gives its bits of n - 2 for n - 3,
// so its first row gates nothing around the cut and its middle row also gates n - 5. The keep
// of n - 4 to n - 2 is never shipped, because no window that reaches n is covered, so the
// pedestals of the edge channels show the rule. L1As trigger n - 5, n - 3 and n - 1, which
// ship nothing, and n + 3 and n + 8, which are covered.
struct EdgeCut {
  int phase;
  AdjacentChip left, right;
};

bool takes_next(const EdgeCut& cut, const AdjacentChip& chip) {
  return cut.phase >= 5 && chip.offset + chip.delay < 5 - cut.phase;
}

std::string chip_name(const EdgeCut& cut, const AdjacentChip& chip) {
  return "d " + std::to_string(chip.offset) + " b " + std::to_string(chip.delay) + " (bits of n - " +
         (cut.phase < 5 ? "3 lost)" : takes_next(cut, chip) ? "2 for n - 3)" : "3)");
}

// Edge channels whose pedestal or noise the model predicts otherwise when the chip on one side
// had the other timing at the cut
int told_apart(Bench& bench, int64_t n, bool left, const AdjacentChip& other) {
  Model changed = bench.model;
  CrossingInput& capture = changed.crossings[size_t(n + 1)];
  (left ? capture.left_chip : capture.right_chip) = other;
  changed.run();
  int count = 0;
  for (int channel : edge_channels(bench, left)) {
    const size_t slot = size_t(bench.params.slot_of_index(channel));
    const PedestalState& want = bench.model.pedestal[slot];
    const PedestalState& there = changed.pedestal[slot];
    count += want.accumulator != there.accumulator || want.noise != there.noise;
  }
  return count;
}

void edge_cut(Bench& bench, const EdgeCut& cut, int latency) {
  bench.left_offset = cut.left.offset;
  bench.left_delay = cut.left.delay;
  bench.right_offset = cut.right.offset;
  bench.right_delay = cut.right.delay;
  dky::set_mode(bench, MODE_RUN);
  bench.run_crossings(95);

  const int64_t n = bench.captured() + 8;
  const uint8_t first = 0x01, middle = uint8_t(1 << (bench.map.rows / 2));
  bench.scripted_edges[n - 3] = {first, first};
  bench.scripted_edges[n - 2] = {middle, middle};
  bench.scripted_edges[n + 8] = {first, first};
  for (int64_t t0 : {n - 5, n - 3, n - 1, n + 3, n + 8}) review::l1a_at(bench, t0 + latency);
  while (bench.captured() < n - 3) bench.step();
  if (realign::cut(bench, cut.phase) != n + 1) throw Failure("the cut missed its crossing");
  while (bench.captured() < n + 12 + latency) bench.step();
  dky::set_mode(bench, MODE_OFF);
  bench.run_crossings(12);

  const std::string when = "cut at phase " + std::to_string(cut.phase) + ", left chip " + chip_name(cut, cut.left) +
                           ", right chip " + chip_name(cut, cut.right);
  std::vector<int> channels = edge_channels(bench, true);
  for (int channel : edge_channels(bench, false)) channels.push_back(channel);
  const int mismatches = compare_slots(bench, when, channels);

  // A cut at phase 5 to 8 must tell the two rules apart on either side
  int apart[2] = {0, 0};
  if (cut.phase >= 5 && cut.phase <= 8) {
    const AdjacentChip level{0, 0}, leading{-4, 0};
    apart[0] = told_apart(bench, n, true, takes_next(cut, cut.left) ? level : leading);
    apart[1] = told_apart(bench, n, false, takes_next(cut, cut.right) ? level : leading);
    if (apart[0] == 0 || apart[1] == 0) bench.error(when + ": the pedestals do not tell the two rules apart");
  }
  std::printf("%s: %d lane values differ from the model; the other rule changes %d left and %d right edge channels\n",
              when.c_str(), mismatches, apart[0], apart[1]);
}

// Per phase, chips whose bits of n - 2 are taken for n - 3, against chips that lead by less,
// are level or lag, alternately on the left and the right
std::vector<EdgeCut> edge_cuts() {
  std::vector<EdgeCut> cuts;
  for (int phase = 5; phase <= 8; phase++) {
    std::vector<AdjacentChip> early, late;
    for (int d = -4; d <= 4; d++)
      for (int b = 0; b <= 1; b++) {
        const int margin = d + b - (5 - phase);
        if (margin < 0) early.push_back({d, b});
        else if (margin <= 1 || d == 0 || (d == 1 && b == 0) || d == 4) late.push_back({d, b});
      }
    const size_t count = std::max(early.size(), late.size());
    for (size_t i = 0; i < count; i++) {
      const AdjacentChip a = early[i % early.size()], b = late[i % late.size()];
      cuts.push_back(i % 2 ? EdgeCut{phase, b, a} : EdgeCut{phase, a, b});
    }
  }
  cuts.push_back({4, {-4, 0}, {-1, 0}});
  cuts.push_back({9, {-4, 0}, {4, 1}});
  return cuts;
}

// REALIGNMENT WHILE THE LANES ARE OFF
// The lanes leave RUN at m, so the updates of m - 1 are the last they make, and the strobe
// then moves at phase p of P(m + lead). Phase 10 is the ordinary strobe, with nothing cut.
// The lane values are read while the lanes stand still in OFF, and the lanes then go back to
// RUN for long enough that their acquisition ends and the frames ship hits again. Seeds and
// L1As run throughout.
constexpr int OFF_RUN_CROSSINGS = 100;

struct OffCut {
  int lead, phase;
};

// The cut leaves the updates of n - 8 in slots p + 6 to 10 and of n - 7 in slots
// max(p - 5, 0) to 5 unmade, so where those crossings ran the model must make none of them
int cut_updates_made(Bench& bench, int64_t n, int phase) {
  const Params& params = bench.params;
  const Model& model = bench.model;
  int made = 0;
  for (int64_t t : {n - 8, n - 7}) {
    if (model.mode[size_t(t)] == MODE_OFF) continue;
    for (int q = 0; q < params.slots(); q++) {
      const int s = q / params.lanes();
      const bool unmade = t == n - 8 ? s >= phase + 6 : s >= std::max(phase - 5, 0) && s <= 5;
      if (unmade && params.index_of_slot(q) >= 0 && model.updated[size_t(t)][size_t(q)]) made++;
    }
  }
  return made;
}

void off_cut(Bench& bench, const OffCut& cut_case, int& mode_waits) {
  const int64_t m = bench.captured() + 14;
  mode_waits = review::access_in_cycle(bench, bench.capture_cycle(m), reg::RUN_MODE, true, MODE_OFF, MODE_RUN,
                                       mode_waits).waits;
  const int64_t n = m + cut_case.lead;
  review::run_to(bench, n - 3);
  if (cut_case.phase < 10 && cut(bench, cut_case.phase) != n + 1) throw Failure("the cut missed its crossing");
  review::run_to(bench, std::max(n + 1, m + 10));

  const std::string when = "OFF at m, " + std::string(cut_case.phase < 10 ? "cut" : "no cut") + " at phase " +
                           std::to_string(cut_case.phase) + " of P(m + " + std::to_string(cut_case.lead) + ")";
  const int mismatches = compare_slots(bench, when, readback_channels(bench.params));
  const Model& model = bench.model;
  if (model.mode[size_t(m - 1)] != MODE_RUN || model.mode[size_t(m)] != MODE_OFF)
    bench.error(when + ": crossings m - 1 and m have run modes " + std::to_string(model.mode[size_t(m - 1)]) +
                " and " + std::to_string(model.mode[size_t(m)]) + ", aimed at RUN and OFF");
  const int wrong = cut_case.phase < 10 ? cut_updates_made(bench, n, cut_case.phase) : 0;
  if (wrong > 0) bench.error(when + ": the model makes " + std::to_string(wrong) + " updates that the cut leaves unmade");
  std::printf("%s: %d lane values differ from the model\n", when.c_str(), mismatches);

  set_mode(bench, MODE_RUN);
  bench.run_crossings(OFF_RUN_CROSSINGS);
}

// RUN with seeds and L1As, the cases in turn, then frames, counters, lane values and the
// phase-lock counters against the model
void off_cuts(Bench& bench, const std::vector<OffCut>& cases) {
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  with_edges_and_pileup(bench, setup);
  bench.adc.seed_probability = 0.005;
  bench.ready_pattern = READY_EIGHT_OF_ELEVEN;
  bench.reset();
  bench.write(reg::TP_CTRL, 1);
  review::lock(bench, setup);
  bench.l1a_rate = 1.0 / 6;
  bench.run_crossings(OFF_RUN_CROSSINGS);

  int mode_waits = -1, cuts = 0;
  for (const OffCut& cut_case : cases) {
    off_cut(bench, cut_case, mode_waits);
    cuts += cut_case.phase < 10;
  }

  drain_and_stop(bench, setup.latency);
  const ScoreboardResult result = check_against_model(bench);
  check_counters(bench);
  compare_slots(bench, "end of the run", readback_channels(bench.params));
  review::expect_register(bench, review::PHASE_REALIGNS, uint32_t(cuts), "PHASE_REALIGNS");
  review::expect_register(bench, review::STROBE_PHASE_ERRORS, uint32_t(3 * cuts), "STROBE_PHASE_ERRORS");
  bench.check_trigger_primitives();
  int shipped = 0;
  for (const Event& event : bench.model.events) shipped += int(event.shipped.size());
  std::printf("%zu cases, %d cuts, %d frames checked, %d channels shipped, %llu trigger-primitive frames checked\n",
              cases.size(), cuts, result.frames_checked, shipped, (unsigned long long)bench.tp_frames_checked());
  if (shipped == 0) bench.error("no frame shipped a channel");
  if (bench.tp_frames_checked() == 0) bench.error("no trigger-primitive frame checked");
}

}  // namespace realign
}  // namespace dky

// ACQUISITION CUT BY A REALIGNMENT
DKY_TEST(realign_acquire) {
  bench.budget = 900000;
  bench.adc.seed_probability = 0.003;
  dky::realign::pedestal_sweep(bench, {0});
  std::vector<std::pair<int, int>> cases;
  for (int phase = 0; phase <= 10; phase++) {
    cases.push_back({phase, 7});
    if (phase < 5) cases.push_back({phase, 8});
  }
  cases.push_back({0, 0});
  dky::realign::acquisition_cuts(bench, cases);
  dky::check_against_model(bench);
}

// PRIME EIGHT CROSSINGS BEFORE THE RECORD OF A CUT AT PHASE 0
// The lanes acquire once from OFF, so that the pedestal is near the baseline, and are OFF
// again before the case n = c + 9 at phase 0 of the acquisition cuts.
DKY_TEST(realign_prime_phase0) {
  bench.budget = 60000;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  dky::realign::with_edges_and_pileup(bench, setup);
  bench.reset();
  dky::configure(bench, setup);
  bench.write(dky::reg::PEDESTAL, 4);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(95);
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(12);
  dky::realign::acquisition_cuts(bench, {{0, 9}});
  dky::check_against_model(bench);
}

// EDGE SELECTS AT A COMMIT MET BY A CUT AT PHASE 0
// Edge selects naming channels of slot 0 are committed at B, and the strobe moves at phase 0
// of P(B + 2). H(B) keeps only slot 0 and must go out with the selects of B - 1, the tower
// map's. The channels named by either set spike at B - 4, B - 2, B, B + 3, B + 5 and B + 7,
// so the edge outputs of those crossings tell the two sets apart. A second commit puts the
// tower map's selects back under the same cut. The monitor takes the edge outputs in every
// cycle and fails a change inside a period, and the scoreboard compares each period's value
// with the model.
DKY_TEST(realign_edge_commit) {
  bench.budget = 60000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.pedestal_crossings = 100;
  dky::realign::with_edges_and_pileup(bench, setup);
  review::start(bench, setup);
  bench.run_crossings(10);

  const uint32_t addresses[4] = {dky::reg::EDGE_LEFT_0, dky::reg::EDGE_LEFT_0 + 4, dky::reg::EDGE_RIGHT_0, dky::reg::EDGE_RIGHT_0 + 4};
  const uint32_t map_words[4] = {bench.map.edge_word(true, 0), bench.map.edge_word(true, 1),
                                 bench.map.edge_word(false, 0), bench.map.edge_word(false, 1)};
  const uint32_t slot_zero_words[4] = {dky::realign::slot_zero_word(params, 1, 0), dky::realign::slot_zero_word(params, 1, 1),
                                       dky::realign::slot_zero_word(params, 2, 0), dky::realign::slot_zero_word(params, 2, 1)};
  std::set<int> named;
  for (const uint32_t* words : {map_words, slot_zero_words})
    for (int i = 0; i < 4; i++)
      for (int b = 0; b < 4; b++)
        if (words[i] >> (8 * b) & 0x80) named.insert(int(words[i] >> (8 * b) & 0x7F));

  std::vector<int64_t> commits;
  for (int round = 0; round < 2; round++) {
    const uint32_t* words = round == 0 ? slot_zero_words : map_words;
    for (int i = 0; i < 4; i++) bench.write(addresses[i], words[i]);
    const int64_t b = review::commit_ahead(bench, 12);
    review::expect_undrawn(bench, b - 4, "spike before B");
    for (int64_t t : {b - 4, b - 2, b, b + 3, b + 5, b + 7})
      for (int channel : named) dky::realign::spike(bench, channel, t, 300);
    while (bench.captured() < b - 1) bench.step();
    if (dky::realign::cut(bench, 0) != b + 3) throw dky::Failure("the cut missed P(B + 2)");
    commits.push_back(b);
    bench.run_crossings(20);
  }
  review::stop_and_check(bench);
  review::expect_register(bench, review::PHASE_REALIGNS, 2, "PHASE_REALIGNS");
  review::expect_register(bench, review::STROBE_PHASE_ERRORS, 6, "STROBE_PHASE_ERRORS");
  const dky::Model& model = bench.model;
  for (int64_t b : commits) {
    for (int64_t t = b - 4; t <= b + 7; t++)
      if (!bench.edge_left_seen.count(t)) bench.error("no edge outputs seen for crossing " + std::to_string(t));
    const dky::Config own = model.config_at(b), earlier = model.config_at(b - 1);
    const uint8_t own_left = dky::realign::selected_bits(model, own, b, true);
    const uint8_t own_right = dky::realign::selected_bits(model, own, b, false);
    const uint8_t earlier_left = dky::realign::selected_bits(model, earlier, b, true);
    const uint8_t earlier_right = dky::realign::selected_bits(model, earlier, b, false);
    if (own_left == earlier_left && own_right == earlier_right)
      bench.error("the hits of crossing " + std::to_string(b) + " do not tell its edge selects from those of the crossing before");
    std::printf("commit at %lld met by a cut at phase 0 of P(B + 2): H(B) on the edge outputs %02X %02X, "
                "with its own selects it would be %02X %02X\n",
                (long long)b, bench.edge_left_seen[b], bench.edge_right_seen[b], own_left, own_right);
  }
}

// L1A WITH A REALIGNING STROBE AT EVERY PHASE
// Per phase p, L1As at the last crossing with a strobe before the cut (n - 2), with the
// realigning strobe (n + 1), right after it (n + 2, below the minimum spacing) and L crossings
// after it, so that a window spans the dropped crossings n - 1 and n. The link runs at 8 of 11
// cycles, so events are outstanding across the cut.
// The channels of lane 0 spike at n - 1 and n + 4, with their baseline between. Slots p to 10
// skip n in the pile-up state, so the rise of n + 4 is flagged in them (four crossings since
// the last rise) and not in slots 0 to p - 1 (five), and the L1A of n + 4 + L ships it.
DKY_TEST(realign_l1a) {
  bench.budget = 600000;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.min_spacing = 3;
  dky::realign::with_edges_and_pileup(bench, setup);
  bench.adc.seed_probability = 0.01;
  bench.adc.share = 0.3;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 20);
  const int lanes = bench.params.lanes();
  for (int phase = 0; phase <= 9; phase++) {
    const int64_t n = bench.captured() + 3;
    for (int64_t t : {n - 2, n + 1, n + 2, n + 1 + setup.latency, n + 4 + setup.latency}) review::l1a_at(bench, t);
    for (int c = 0; c < bench.params.channels; c += lanes)
      for (int64_t t = n - 1; t <= n + 5; t++) dky::realign::spike(bench, c, t, t == n - 1 ? 600 : t == n + 4 ? 100 : 0);
    dky::realign::cut(bench, phase);
    bench.run_crossings(setup.latency + 20);
  }

  // Ignored strobes at phase 4 of P(T - 2), P(T - 1) and P(T), with the strobe of T and an L1A
  // between the second and the third. That strobe breaks the row, so nothing realigns and the
  // L1A of T is decided as usual.
  const int64_t t = bench.captured() + 4;
  for (int64_t period = t - 2; period <= t; period++) bench.stray_strobes.insert(bench.capture_cycle(period) + 5);
  review::l1a_at(bench, t);
  bench.run_crossings(setup.latency + 20);

  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  dky::check_counters(bench);
  review::expect_register(bench, review::PHASE_REALIGNS, 10, "PHASE_REALIGNS");
  review::expect_register(bench, review::STROBE_PHASE_ERRORS, 33, "STROBE_PHASE_ERRORS");
  int empty = 0, flagged = 0;
  for (const dky::Event& event : bench.model.events) {
    empty += event.shipped.empty() && !event.partial;
    for (const dky::ShippedChannel& channel : event.shipped) flagged += channel.pileup;
  }
  std::printf("%zu frames, %u accepted, %u rejected for spacing, %d without a channel and not partial, "
              "%d shipped channels flagged for pile-up\n",
              bench.frames.size(), bench.model.accepted, bench.model.rejected_spacing, empty, flagged);
}

// EDGE INPUTS AT A CUT WITH A LEADING CHIP
DKY_TEST(realign_edge_lead) {
  const std::vector<dky::realign::EdgeCut> cuts = dky::realign::edge_cuts();
  bench.budget = 400000 + 6000 * uint64_t(bench.params.channels / 32) * cuts.size();
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  bench.reset();
  dky::configure(bench, setup);
  bench.write(dky::reg::PEDESTAL, 4);
  bench.commit();
  bench.start_strobes();
  for (const dky::realign::EdgeCut& cut : cuts) dky::realign::edge_cut(bench, cut, setup.latency);
  const dky::ScoreboardResult result = dky::check_against_model(bench);
  review::expect_register(bench, review::PHASE_REALIGNS, uint32_t(cuts.size()), "PHASE_REALIGNS");
  int kept = 0;
  for (const dky::Event& event : bench.model.events) kept += int(event.shipped.size());
  std::printf("%zu cuts, %zu frames, %d frames checked, %d channels shipped\n", cuts.size(), bench.frames.size(),
              result.frames_checked, kept);
  if (kept == 0) bench.error("no frame shipped a channel");
}

// REALIGNMENT IN OFF AFTER THE LAST UPDATES OF RUN
// The strobe moves at phases 0 to 3 of P(m + 7), m the first OFF crossing, which cuts the
// updates of m - 1 in slots p + 6 to 10.
DKY_TEST(realign_off) {
  bench.budget = 200000;
  std::vector<dky::realign::OffCut> cases;
  for (int phase = 0; phase <= 3; phase++) cases.push_back({7, phase});
  dky::realign::off_cuts(bench, cases);
}

// The same from P(m + 5) to P(m + 9) at every phase, and without a cut
DKY_TEST(realign_off_sweep) {
  std::vector<dky::realign::OffCut> cases;
  for (int lead = 5; lead <= 9; lead++)
    for (int phase = 0; phase <= 10; phase++) cases.push_back({lead, phase});
  bench.budget = 20000 + 4000 * uint64_t(bench.params.channels / 8) * cases.size();
  dky::realign::off_cuts(bench, cases);
}
