// Directed tests of realignment against the model: lane values and triggers around the cut.

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "Vdky_top.h"
#include "review_cases.h"
#include "review_util.h"

namespace review = dky::review;
using dky::Bench;
using dky::RunSetup;

namespace dky {
namespace realign {

// LANE VALUES
int compare_slots(Bench& bench, const std::string& when) {
  const Params& params = bench.params;
  bench.model.crossings.resize(size_t(bench.captured() + 1));
  bench.model.run();
  std::vector<int> indices;
  for (int c = 0; c < params.channels; c++) indices.push_back(c);
  for (int j = 0; j < 4; j++) indices.push_back(128 + j);
  int mismatches = 0;
  std::vector<int> by_slot(11, 0);
  for (int index : indices) {
    const int slot = params.slot_of_index(index);
    const uint32_t want[3] = {
        uint32_t(bench.model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF,
        uint32_t(bench.model.pedestal[size_t(slot)].noise) & 0xFFFF,
        bench.model.hit_count[size_t(slot)],
    };
    const uint32_t offsets[3] = {reg::CH_PEDESTAL, reg::CH_NOISE, reg::CH_HIT_COUNT};
    const char* names[3] = {"CH_PEDESTAL", "CH_NOISE", "CH_HIT_COUNT"};
    for (int i = 0; i < 3; i++) {
      const ApbResult seen = bench.read(reg::lane_value(index, offsets[i]));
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

// PEDESTAL AND NOISE AROUND A CUT
// The slots acquire from OFF at k = 4, track at k = 4 for a while, and the strobe then moves to
// phase p. The lanes stop a few crossings later, so that the readback shows the updates around
// the cut before later updates wash them out.
void pedestal_sweep(Bench& bench, const std::vector<int>& phases) {
  dky::RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.edges = false;
  bench.reset();
  bench.edge_probability = 0;
  dky::configure(bench, setup);
  bench.write(reg::PEDESTAL, 4);
  bench.commit();
  bench.start_strobes();
  for (int phase : phases) {
    dky::set_mode(bench, MODE_PEDESTAL);
    bench.run_crossings(100);
    cut(bench, phase);
    bench.run_crossings(3);
    dky::set_mode(bench, MODE_OFF);
    bench.run_crossings(12);
    const int mismatches = compare_slots(bench, "realignment at phase " + std::to_string(phase));
    std::printf("realignment at phase %d: %d lane values differ from the model\n", phase, mismatches);
  }
  review::expect_register(bench, review::PHASE_REALIGNS, uint32_t(phases.size()), "PHASE_REALIGNS after the sweep");
}

}  // namespace realign
}  // namespace dky

// L1A WITH A REALIGNING STROBE AT EVERY PHASE
// Per phase p, L1As at the last crossing with a strobe before the cut (n - 2), with the
// realigning strobe (n + 1), right after it (n + 2, below the minimum spacing) and L crossings
// after it, so that a window spans the dropped crossings n - 1 and n. The link runs at 8 of 11
// cycles, so events are outstanding across the cut.
DKY_TEST(realign_l1a) {
  bench.budget = 600000;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.edges = false;
  setup.min_spacing = 3;
  bench.edge_probability = 0;
  bench.adc.seed_probability = 0.01;
  bench.adc.share = 0.3;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 20);
  for (int phase = 0; phase <= 9; phase++) {
    const int64_t n = bench.captured() + 3;
    for (int64_t t : {n - 2, n + 1, n + 2, n + 1 + setup.latency, n + 4 + setup.latency}) review::l1a_at(bench, t);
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
  int empty = 0;
  for (const dky::Event& event : bench.model.events) empty += event.shipped.empty() && !event.partial;
  std::printf("%zu frames, %u accepted, %u rejected for spacing, %d without a channel and not partial\n",
              bench.frames.size(), bench.model.accepted, bench.model.rejected_spacing, empty);
}
