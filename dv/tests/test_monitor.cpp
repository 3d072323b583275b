// Directed tests of the monitor counters and the derandomizer high-water mark.

#include <algorithm>
#include <cstdio>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

// Items of every accepted event so far, per lane, from the model
std::vector<int> lane_items(Bench& bench) {
  dky::Model model = bench.model;
  model.crossings.resize(size_t(bench.captured() + 1));
  model.run();
  std::vector<int> items(size_t(bench.params.lanes()), 0);
  for (const dky::Event& event : model.events)
    for (const dky::ShippedChannel& ch : event.shipped) items[size_t(ch.channel % bench.params.lanes())] += event.window;
  return items;
}

uint32_t high_water(Bench& bench) { return review::read(bench, reg::DR_HIGH_WATER) & 0x1FF; }

}  // namespace

// HIGH-WATER MARK CLEARED DURING A LINK STALL
// Keep-all events at W = 8 fill every lane while the link is stalled, so the occupancy stands
// still. A few channels are masked so that the lanes hold different counts.
DKY_TEST(high_water_clear) {
  bench.budget = 400000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.window = 7 | 2 << 4 | 1 << 8;
  setup.edges = false;
  bench.reset();
  dky::configure(bench, setup);
  for (int c : {0, params.lanes(), 2 * params.lanes(), 1})
    bench.write(reg::channel(c, reg::CH_CTRL), 1);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(setup.pedestal_crossings);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.run_crossings(setup.latency + 20);
  if (high_water(bench) != 0) bench.error("DR_HIGH_WATER is not 0 before the first event");

  // Two events with the link stalled
  bench.ready_pattern = dky::READY_STALLED;
  const int64_t first = review::next_crossing(bench) + 1;
  review::l1a_at(bench, first);
  review::l1a_at(bench, first + 3);
  bench.run_crossings(60);
  const std::vector<int> items = lane_items(bench);
  const int fullest = *std::max_element(items.begin(), items.end());
  std::printf("items per lane:");
  for (int count : items) std::printf(" %d", count);
  std::printf("\n");
  if (fullest == 0 || fullest > 256) throw dky::Failure("the events do not give a standing occupancy of 1 to 256");
  review::expect_register(bench, reg::OUTSTANDING, 2, "OUTSTANDING during the stall");
  review::expect_register(bench, reg::DR_HIGH_WATER, uint32_t(fullest), "DR_HIGH_WATER before the clear");

  // Clear with the occupancy standing: 0 at the clear, the standing occupancy from 8 cycles on
  for (int round = 0; round < 3; round++) {
    bench.write(reg::COUNTER_CLEAR, 1);
    bench.steps(8 + uint64_t(round) * 40);
    review::expect_register(bench, reg::DR_HIGH_WATER, uint32_t(fullest),
                            "DR_HIGH_WATER " + std::to_string(8 + round * 40) + " cycles after a clear in the stall");
  }
  review::expect_register(bench, reg::ACCEPTED, 0, "ACCEPTED after the clear");

  // The link drains the lanes, and the mark keeps the largest occupancy since the clear
  bench.ready_pattern = dky::READY_ALWAYS;
  review::drain(bench);
  review::expect_register(bench, reg::DR_HIGH_WATER, uint32_t(fullest), "DR_HIGH_WATER after the link drained");
  bench.write(reg::COUNTER_CLEAR, 1);
  bench.steps(20);
  review::expect_register(bench, reg::DR_HIGH_WATER, 0, "DR_HIGH_WATER after a clear with empty lanes");

  // One more event in a second stall, seen by the mark as it fills
  bench.ready_pattern = dky::READY_STALLED;
  const int64_t last = review::next_crossing(bench) + 1;
  review::l1a_at(bench, last);
  bench.run_crossings(40);
  const std::vector<int> after = lane_items(bench);
  int added = 0;
  for (size_t l = 0; l < after.size(); l++) added = std::max(added, after[l] - items[l]);
  review::expect_register(bench, reg::DR_HIGH_WATER, uint32_t(added), "DR_HIGH_WATER after one more event");
  bench.ready_pattern = dky::READY_ALWAYS;

  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  review::expect_register(bench, reg::ACCEPTED, 1, "ACCEPTED after the second clear");
}
