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

// ACQUISITION AROUND A CUT
// The lanes leave OFF at crossing c, and a cut at phase 0 drops the prime that c carries
// (n = c), or does not make the load of c in slots 0 to 5 (n = c + 7) or 6 to 10 (n = c + 8).
// The dropped start comes last, so that a difference there cannot carry into the other two.
// Called after pedestal_sweep, with the lanes OFF.
void acquisition_cuts(Bench& bench) {
  const int64_t realigns = review::read(bench, review::PHASE_REALIGNS);
  const int leads[] = {7, 8, 0};
  for (int lead : leads) {
    int64_t start = 0, crossing = 0;
    if (lead == 0) {
      crossing = bench.realign(0);
      start = crossing - 1;
      while (bench.captured() < start - 1) bench.step();
      dky::set_mode(bench, MODE_PEDESTAL);
      while (bench.captured() < crossing) bench.step();
    } else {
      dky::set_mode(bench, MODE_PEDESTAL);
      start = bench.captured() + 1;
      while (bench.captured() < start + lead - 3) bench.step();
      crossing = cut(bench, 0);
    }
    if (crossing - 1 != start + lead) throw Failure("the cut missed its crossing");
    bench.run_crossings(3);
    dky::set_mode(bench, MODE_OFF);
    bench.run_crossings(12);
    const int mismatches = compare_slots(bench, "cut at n = c + " + std::to_string(lead));
    std::printf("cut at n = c + %d after leaving OFF at c: %d lane values differ from the model\n", lead, mismatches);
  }
  review::expect_register(bench, review::PHASE_REALIGNS, uint32_t(realigns + 3), "PHASE_REALIGNS after the acquisition cuts");
}

}  // namespace realign
}  // namespace dky

// ACQUISITION CUT BY A REALIGNMENT
DKY_TEST(realign_acquire) {
  bench.budget = 300000;
  bench.adc.seed_probability = 0.003;
  dky::realign::pedestal_sweep(bench, {0});
  dky::realign::acquisition_cuts(bench);
}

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
