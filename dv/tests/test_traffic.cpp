// Traffic tests checked frame by frame against the reference model.
#include <cmath>
#include <cstdio>

#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace review = dky::review;

// Clusters at 20% occupancy with adjacent-chip edge bits
void cluster_stimulus(Bench& bench) {
  bench.adc.seed_probability = review::seed_probability(bench.params, 0.20);
  bench.adc.seed_low = 10;
  bench.adc.seed_high = 60;
  bench.adc.share = 0.05;
  bench.edge_probability = 0.03;
}

int64_t crossing_now(Bench& bench) { return bench.captured() + 2; }

void schedule_l1a(Bench& bench, int64_t crossing) { bench.scripted[crossing].l1a = true; }

// Trigger primitives on from the first commit, with a drawn shift and threshold and a few
// channels left out of their towers
void start(Bench& bench, const RunSetup& setup) {
  bench.reset();
  const uint32_t shift = uint32_t(bench.random.range(0, 7));
  const uint32_t threshold = uint32_t(bench.random.range(0, 30));
  bench.write(dky::reg::TP_CTRL, 1 | shift << 4);
  bench.write(dky::reg::TP_THRESHOLD, threshold);
  std::printf("trigger primitives: shift %u threshold %u, off in channels", shift, threshold);
  for (int c = 0; c < bench.params.channels; c++) {
    if (!bench.random.chance(0.1)) continue;
    bench.write(dky::reg::channel(c, dky::reg::CH_CTRL), 0);
    std::printf(" %d", c);
  }
  std::printf("\n");
  review::lock(bench, setup);
}

void finish(Bench& bench, int latency) {
  review::finish(bench, latency);
  bench.check_trigger_primitives();
  std::printf("trigger primitives: %llu frames checked\n", (unsigned long long)bench.tp_frames_checked());
  if (bench.tp_frames_checked() == 0) bench.error("no trigger-primitive frame was checked");
}

void commit_register(Bench& bench, uint32_t address, uint32_t value) {
  bench.write(address, value);
  bench.commit();
}

}  // namespace

// END TO END
DKY_TEST(e2e_basic) {
  bench.budget = 400000;
  RunSetup setup;
  cluster_stimulus(bench);
  bench.adc.pileup_probability = 0.0005;
  bench.left_offset = -2;
  bench.right_offset = 3;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  start(bench, setup);
  bench.l1a_rate = 1.0 / 40;
  bench.run_crossings(bench.params.latency_depth + 4500);
  finish(bench, bench.params.latency_depth);
  std::printf("accepted %u, L1A sent %zu\n", bench.model.accepted, bench.l1a_crossings.size());
}

// RANDOM BACKPRESSURE
DKY_TEST(e2e_backpressure) {
  bench.budget = 300000;
  RunSetup setup;
  cluster_stimulus(bench);
  bench.ready_pattern = dky::READY_RANDOM;
  start(bench, setup);
  bench.l1a_rate = 1.0 / 20;
  bench.run_crossings(bench.params.latency_depth + 2500);
  finish(bench, bench.params.latency_depth);
  std::printf("accepted %u, L1A sent %zu\n", bench.model.accepted, bench.l1a_crossings.size());
}

// OPTIMAL FILTER UNDER BACKPRESSURE
// A drawn table at the default window with a low OF_TIME_MIN, records only from a commit made with
// events in flight, and every record checked against the model
DKY_TEST(e2e_of) {
  bench.budget = 400000;
  RunSetup setup;
  cluster_stimulus(bench);
  bench.ready_pattern = dky::READY_RANDOM;
  start(bench, setup);
  dky::Random of_random(bench.of_random_seed());
  dky::OfTable table = dky::random_of_table(of_random, bench.params, 5);
  table.time_min = of_random.range(0, 100);
  bench.of_write_table(table);
  bench.of_control(true, false);
  bench.l1a_rate = 1.0 / 20;
  bench.run_crossings(bench.params.latency_depth + 800);
  bench.of_control(true, true);
  bench.run_crossings(bench.params.latency_depth + 800);
  finish(bench, bench.params.latency_depth);

  int with_records = 0, records_only = 0, records = 0, timed = 0;
  for (const dky::Event& event : bench.model.events) {
    with_records += event.of_enable;
    records_only += event.records_only;
    for (const dky::ShippedChannel& ch : event.shipped) {
      records += event.of_enable;
      timed += event.of_enable && !(ch.record >> 1 & 1);
    }
  }
  std::printf("e2e_of: %d frames with OF, %d of them records-only, %d records, %d with a time\n", with_records,
              records_only, records, timed);
  if (with_records == records_only || records_only == 0) bench.error("frames with and without samples were not both sent");
}

// READOUT WINDOWS
DKY_TEST(windows) {
  bench.budget = 600000;
  RunSetup setup;
  setup.orbit_length = 64;
  setup.latency = 24;
  bench.adc.seed_probability = review::seed_probability(bench.params, 0.20);
  bench.adc.seed_low = 10;
  bench.adc.seed_high = 60;
  bench.adc.share = 0.05;
  start(bench, setup);
  bench.l1a_rate = 1.0 / 12;
  for (int w = 1; w <= 8; w++) {
    for (int offset = 0; offset <= 7; offset++) {
      commit_register(bench, dky::reg::WINDOW, uint32_t(w - 1) | uint32_t(offset) << 4);
      schedule_l1a(bench, crossing_now(bench) + setup.orbit_length / 2);
      bench.run_crossings(setup.orbit_length);
    }
  }
  finish(bench, setup.latency);
}

// LATENCY LIMITS
DKY_TEST(latency_edges) {
  bench.budget = 600000;
  RunSetup setup;
  setup.orbit_length = bench.params.latency_depth + 100;
  setup.latency = 16;
  bench.adc.seed_probability = review::seed_probability(bench.params, 0.20);
  bench.adc.seed_low = 10;
  bench.adc.seed_high = 60;
  bench.adc.share = 0.05;
  start(bench, setup);
  bench.l1a_rate = 1.0 / 30;
  const int depth = bench.params.latency_depth;
  // Each commit is asked for about 40 crossings before the next orbit boundary
  for (int latency : {16, depth, 0, 1023, 17, depth - 1}) {
    commit_register(bench, dky::reg::LATENCY, uint32_t(latency));
    bench.run_crossings(depth + 50);
  }
  finish(bench, depth);
}

// OVERLAPPING WINDOWS
DKY_TEST(overlap) {
  bench.budget = 400000;
  RunSetup setup;
  setup.orbit_length = 200;
  setup.latency = 40;
  setup.window = 7 | 3 << 4;
  bench.adc.seed_probability = review::seed_probability(bench.params, 0.20);
  bench.adc.seed_low = 10;
  bench.adc.seed_high = 60;
  bench.adc.share = 0.05;
  start(bench, setup);
  bench.run_crossings(setup.latency + 20);

  // Pairs at every distance inside the window, then a burst past the queue depth
  int64_t base = crossing_now(bench) + 5;
  for (int distance = 1; distance <= 8; distance++) {
    schedule_l1a(bench, base);
    schedule_l1a(bench, base + distance);
    base += 40;
  }
  for (int i = 0; i < 20; i++) schedule_l1a(bench, base + i);
  base += 100;
  for (int i = 0; i < 6; i++) schedule_l1a(bench, base + 2 * i);
  bench.run_crossings(base + 20 - crossing_now(bench));

  // Minimum spacing of three
  commit_register(bench, dky::reg::TRIGGER, 3);
  base = crossing_now(bench) + 5;
  for (int distance : {1, 2, 3, 4, 1, 1, 5}) {
    schedule_l1a(bench, base);
    base += distance;
  }
  bench.run_crossings(base + 20 - crossing_now(bench));
  finish(bench, setup.latency);
}

// CROSSING COUNTER WRAP
DKY_TEST(bcid_wrap) {
  bench.budget = 500000;
  RunSetup setup;
  setup.orbit_length = 100;
  setup.latency = 40;
  bench.bcr_at_orbit_wrap = true;
  bench.adc.seed_probability = review::seed_probability(bench.params, 0.20);
  bench.adc.seed_low = 10;
  bench.adc.seed_high = 60;
  bench.adc.share = 0.05;
  start(bench, setup);
  bench.run_crossings(setup.latency + 20);

  // Short orbit: the crossing number modulo 100 is the BCID
  int64_t orbit_start = (crossing_now(bench) / 100 + 1) * 100;
  for (int orbit = 0; orbit < 4; orbit++) {
    for (int bcid : {99, 0, 1, 38, 39, 40, 41}) {
      const int64_t crossing = bcid == 99 ? orbit_start - 1 : orbit_start + bcid;
      schedule_l1a(bench, crossing + 100 * orbit);
    }
  }
  bench.run_crossings(orbit_start + 450 - crossing_now(bench));

  // Longest orbit, accepts on both sides of the wrap
  bench.bcr_at_orbit_wrap = false;
  bench.write(dky::reg::ORBIT_LEN, 4095);
  bench.commit();
  const uint64_t after = bench.commit_cycle + 1;
  int64_t start = 0;
  while (bench.capture_cycle(start) < after || start % 100 != 0) start++;
  bench.orbit_length = 4095;
  for (int64_t delta : {4093, 4094, 4095, 4096, 4095 + 39, 4095 + 40}) schedule_l1a(bench, start + delta);
  bench.run_crossings(start + 4095 + 60 - crossing_now(bench));
  finish(bench, setup.latency);
}
