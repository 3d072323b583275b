// Directed tests of the monitor counters and the derandomizer high-water mark.

#include <algorithm>
#include <cstdio>

#include "Vdky_top.h"
#include "review_cases.h"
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

// Items stop being occupied when the prefetcher moves them into its queue of 8, so a lane with
// nothing taken by the framer holds all but 8 of its items
constexpr int PREFETCH_ITEMS = 8;
int standing(int items) { return items - std::min(items, PREFETCH_ITEMS); }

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
  // Several lanes tie at the largest count, and the framer, held on the first header word, has
  // taken nothing from most of them. The first event's part is in the prefetch queue before the
  // second is complete, so the mark seen before the clear is the standing occupancy too.
  const std::vector<int> items = lane_items(bench);
  const int fullest = standing(*std::max_element(items.begin(), items.end()));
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

  // One more event in a second stall, seen by the mark whole when its part completes, because
  // the prefetch queue is empty then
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

// CLEARS THAT MEET A COUNTED EVENT
namespace dky {
namespace monitor {

namespace {
constexpr uint32_t BCR_MISALIGNED = 0x0130;

// Completes a COUNTER_CLEAR write in the given cycle. A first write 20 cycles earlier gives the
// wait states to allow for, and clears whatever came before.
void land_clear(Bench& bench, uint64_t cycle) {
  const uint64_t probe = cycle - 20;
  if (bench.cycle + 2 > probe) throw Failure("too late to place the clear in cycle " + std::to_string(cycle));
  while (bench.cycle + 1 < probe) bench.step();
  const int waits = bench.write(reg::COUNTER_CLEAR, 1).waits;
  while (bench.cycle + 1 + uint64_t(waits) < cycle) bench.step();
  bench.write(reg::COUNTER_CLEAR, 1);
  const uint64_t done = bench.model.writes.back().cycle;
  if (done != cycle)
    bench.error("COUNTER_CLEAR completed in cycle " + std::to_string(done) + ", not in cycle " + std::to_string(cycle));
}

// Event in c - 2, c - 1 or c: counters that change two edges after their event count from c - 1
// on, the others from c on
void expect_landing(Bench& bench, uint32_t address, const std::string& name, int before, bool two_edges) {
  const uint32_t want = before == 2 ? 0 : before == 1 ? (two_edges ? 1 : 0) : 1;
  bench.steps(30);
  review::expect_register(bench, address, want, name + " with its event in c - " + std::to_string(before));
}

int64_t crossing_ahead(Bench& bench, int64_t lead) { return bench.captured() + lead; }
}  // namespace

void clear_landings(Bench& bench) {
  bench.budget = bench.cycle + 100000;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.edges = false;
  setup.min_spacing = 4;
  bench.reset();
  bench.edge_probability = 0;
  bench.ready_pattern = READY_ALWAYS;
  dky::configure(bench, setup);
  bench.start_strobes();
  set_mode(bench, MODE_PEDESTAL);
  bench.run_crossings(100);

  // Event in each of the last three cycles of the access, for every counter the ports can time
  for (int before = 2; before >= 0; before--) {
    const int64_t t = crossing_ahead(bench, 12);
    review::l1a_at(bench, t);
    land_clear(bench, bench.capture_cycle(t) + 2 + uint64_t(before));
    expect_landing(bench, reg::REJECTED_MODE, "REJECTED_MODE", before, true);
  }
  for (int before = 2; before >= 0; before--) {
    const uint64_t stray = bench.capture_cycle(crossing_ahead(bench, 12)) + 5;
    bench.stray_strobes.insert(stray);
    land_clear(bench, stray + uint64_t(before));
    expect_landing(bench, review::STROBE_PHASE_ERRORS, "STROBE_PHASE_ERRORS", before, false);
  }
  // BCID 0 falls on crossing 0 of every orbit until a BCR moves it
  int64_t bcid_zero = 0;
  for (int before = 2; before >= 0; before--) {
    int64_t bcr = crossing_ahead(bench, 12);
    if ((bcr - bcid_zero) % setup.orbit_length == 0) bcr++;
    bench.scripted[bcr].bcr = true;
    bcid_zero = bcr;
    land_clear(bench, bench.capture_cycle(bcr) + uint64_t(before));
    expect_landing(bench, BCR_MISALIGNED, "BCR_MISALIGNED", before, true);
  }

  set_mode(bench, MODE_RUN);
  bench.run_crossings(setup.latency + 20);
  for (int before = 2; before >= 0; before--) {
    const int64_t t = crossing_ahead(bench, 12);
    review::l1a_at(bench, t);
    land_clear(bench, bench.capture_cycle(t) + 2 + uint64_t(before));
    expect_landing(bench, reg::ACCEPTED, "ACCEPTED", before, true);
  }
  for (int before = 2; before >= 0; before--) {
    const int64_t t = crossing_ahead(bench, 12);
    review::l1a_at(bench, t - 1);
    review::l1a_at(bench, t);
    land_clear(bench, bench.capture_cycle(t) + 2 + uint64_t(before));
    expect_landing(bench, reg::REJECTED_SPACING, "REJECTED_SPACING", before, true);
  }

  // Sixteen held on a stalled link, then one more L1A a round
  review::drain(bench);
  bench.ready_pattern = READY_STALLED;
  const int64_t burst = crossing_ahead(bench, 3);
  for (int i = 0; i < 16; i++) review::l1a_at(bench, burst + 4 * i);
  bench.run_crossings(70);
  review::expect_register(bench, reg::OUTSTANDING, 16, "OUTSTANDING before the REJECTED_FULL landings");
  for (int before = 2; before >= 0; before--) {
    const int64_t t = crossing_ahead(bench, 12);
    review::l1a_at(bench, t);
    land_clear(bench, bench.capture_cycle(t) + 2 + uint64_t(before));
    expect_landing(bench, reg::REJECTED_FULL, "REJECTED_FULL", before, true);
  }
  bench.ready_pattern = READY_ALWAYS;
  review::drain(bench);

  // A realigning strobe counts in both strobe counters; the last rounds, because the crossing
  // numbers of capture_cycle() restart from it
  for (int before = 2; before >= 0; before--) {
    const int phase = 3 + before;
    const int64_t crossing = bench.realign(phase);
    const uint64_t strobe = bench.capture_cycle(crossing - 1) + 1 + uint64_t(phase);
    land_clear(bench, strobe + uint64_t(before));
    bench.steps(30);
    const uint32_t want = before == 0 ? 1 : 0;
    const std::string when = " with the realigning strobe in c - " + std::to_string(before);
    review::expect_register(bench, review::PHASE_REALIGNS, want, "PHASE_REALIGNS" + when);
    review::expect_register(bench, review::STROBE_PHASE_ERRORS, want, "STROBE_PHASE_ERRORS" + when);
    bench.run_crossings(5);
  }

  drain_and_stop(bench, setup.latency);
  check_against_model(bench);
}

}  // namespace monitor
}  // namespace dky

// COUNTER SATURATION
// ACCEPTED is set to two below full through the public build in the third cycle of reset, where
// the checkers are off, since one of them holds every counter still between its counts. The
// asynchronous reset acts on its falling edge only, so the value stays. From then on ACCEPTED
// must read that value plus the model's accepts, held at 0xFFFFFFFF, and a COUNTER_CLEAR takes
// it to the accepts after the clear.
namespace {
constexpr uint32_t COUNTER_FULL = 0xFFFFFFFF;

review::Signal accepted_counter() {
  std::vector<review::Instance> found;
  for (const auto& instance : review::instances("dky_sat_counter"))
    if (instance.name.find("u_monitor.g_counter[0].") != std::string::npos) found.push_back(instance);
  if (found.size() != 1)
    throw dky::Failure(std::to_string(found.size()) + " counter instances named u_monitor.g_counter[0]");
  return review::signal(found[0], "count_value");
}

uint32_t saturating(uint64_t start, uint64_t events) { return uint32_t(std::min<uint64_t>(start + events, COUNTER_FULL)); }
}  // namespace

DKY_TEST(counter_saturation) {
  bench.budget = 60000;
  if (!review::public_access()) throw dky::Failure("counter_saturation needs a build with public signal access");
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.edges = false;
  setup.min_spacing = 4;
  bench.edge_probability = 0;
  const review::Signal counter = accepted_counter();
  const uint32_t start = COUNTER_FULL - 2;
  int reset_cycles = 0;
  bench.cycle_hooks.push_back([&](Bench& b) {
    if (!b.top->rst_n && ++reset_cycles == 3) review::put(counter, {start});
  });
  review::start(bench, setup);
  bench.cycle_hooks.pop_back();
  if (reset_cycles < 3) bench.error("reset too short to set the counter");
  bench.run_crossings(10);
  review::expect_register(bench, reg::ACCEPTED, start, "ACCEPTED before the first L1A");

  // One accept a round, read well after its decision
  for (int round = 1; round <= 5; round++) {
    review::l1a_at(bench, review::next_crossing(bench) + 2);
    bench.run_crossings(setup.latency + 10);
    const dky::Model model = review::model_now(bench);
    if (model.accepted != uint32_t(round)) bench.error("the model accepts " + std::to_string(model.accepted) +
                                                       " of " + std::to_string(round) + " L1As");
    review::expect_register(bench, reg::ACCEPTED, saturating(start, model.accepted),
                            "ACCEPTED after accept " + std::to_string(round));
  }

  // The clear starts the count again from 0
  review::drain(bench);
  bench.write(reg::COUNTER_CLEAR, 1);
  const dky::Model cleared = review::model_now(bench);
  review::expect_register(bench, reg::ACCEPTED, 0, "ACCEPTED after COUNTER_CLEAR");
  for (int round = 0; round < 2; round++) {
    review::l1a_at(bench, review::next_crossing(bench) + 2);
    bench.run_crossings(setup.latency + 10);
  }

  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  const dky::Model& model = bench.model;
  const uint32_t after_clear = model.accepted - cleared.accepted;
  review::expect_register(bench, reg::ACCEPTED, after_clear, "ACCEPTED after the clear");
  review::expect_register(bench, reg::REJECTED_MODE, model.rejected_mode - cleared.rejected_mode, "REJECTED_MODE");
  review::expect_register(bench, reg::REJECTED_FULL, model.rejected_full - cleared.rejected_full, "REJECTED_FULL");
  review::expect_register(bench, reg::REJECTED_SPACING, model.rejected_spacing - cleared.rejected_spacing,
                          "REJECTED_SPACING");
  if (after_clear != 2) bench.error("the model accepts " + std::to_string(after_clear) + " of 2 L1As after the clear");
  std::printf("counter_saturation: %u accepts, %u after the clear\n", model.accepted, after_clear);
}
