// Directed corner cases: saturation inside a gated pedestal interval, refill after a pause,
// pedestal settings committed during acquisition.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

void start(Bench& bench, const RunSetup& setup, const std::vector<std::pair<uint32_t, uint32_t>>& writes,
           bool to_run = true) {
  bench.reset();
  for (const auto& [address, value] : writes) bench.write(address, value);
  review::lock(bench, setup, to_run);
}

uint16_t level(Bench& bench, int channel, int64_t crossing, double above) {
  return uint16_t(std::lround(bench.adc.true_baseline(channel, crossing) + above));
}

// Pedestal of a channel once a period; a gated span shows as equal readings in a row, and an
// update with a saturated sample as a jump of tens of counts at k = 4
std::vector<uint32_t> pedestal_trace(Bench& bench, int channel, int periods) {
  std::vector<uint32_t> readings;
  for (int i = 0; i < periods; i++) {
    bench.wait_phase(9);
    readings.push_back(review::read(bench, reg::lane_value(channel, reg::CH_PEDESTAL)) & 0xFFFFFF);
  }
  return readings;
}

void check_trace(Bench& bench, const std::string& what, const std::vector<uint32_t>& readings) {
  int longest = 0, run = 0;
  int64_t jump = 0;
  for (size_t i = 1; i < readings.size(); i++) {
    run = readings[i] == readings[i - 1] ? run + 1 : 0;
    longest = std::max(longest, run);
    jump = std::max<int64_t>(jump, std::llabs(int64_t(readings[i]) - int64_t(readings[i - 1])));
  }
  std::printf("%s: pedestal constant over %d periods, largest step %.3f counts\n", what.c_str(), longest + 1,
              double(jump) / 1024);
  if (longest + 1 < 5) bench.error(what + ": pedestal not held over the gate window");
  if (jump > 1024) bench.error(what + ": pedestal stepped by " + std::to_string(double(jump) / 1024) + " counts");
}

const dky::ShippedChannel* find_shipped(const dky::Event& event, int channel) {
  for (const auto& entry : event.shipped)
    if (entry.channel == channel) return &entry;
  return nullptr;
}

}  // namespace

// SATURATED SAMPLE INSIDE A GATED PEDESTAL INTERVAL
// Channel B never crosses its own threshold, so only the neighbour hit and the saturation
// gate its updates. Each round saturates B inside the gate window of a hit: of a neighbour in
// another lane, of a neighbour in another row, and of the adjacent chip's edge bit.
DKY_TEST(saturated_gate) {
  bench.budget = 500000;
  const dky::Params& params = bench.params;
  const int columns = bench.map.columns;
  const int row = 1;
  const int edge_channel = row * columns;  // first column, maps edge_left_in[row]
  const int inner = row * columns + 2;
  RunSetup setup;
  setup.short_filter = false;
  setup.peak_only = false;
  setup.latency = 24;
  setup.orbit_length = 64;
  setup.pedestal_crossings = 120;
  const std::vector<std::pair<uint32_t, uint32_t>> writes = {
      {reg::SAT_LEVEL, 1000},
      {reg::PEDESTAL, 4},
      {reg::channel(inner, reg::CH_THRESHOLD), 4095 | 0x50 << 16},
      {reg::channel(edge_channel, reg::CH_THRESHOLD), 4095 | 0x50 << 16},
  };
  start(bench, setup, writes);
  bench.run_crossings(setup.latency + 20);

  struct Round {
    std::string name;
    int channel, neighbour;  // neighbour -1: the left chip's bit of the channel's row
    int saturated_at;        // relative to the hit
  };
  const std::vector<Round> rounds = {
      {"neighbour in another lane, saturation one crossing after", inner, inner + 1, 1},
      {"neighbour in another row, saturation one crossing before", inner, inner + columns, -1},
      {"adjacent chip, saturation two crossings after", edge_channel, -1, 2},
  };
  std::vector<std::pair<int64_t, int>> flagged;  // t0 and channel expected with the saturated flag
  for (const Round& round : rounds) {
    const int64_t hit = review::next_crossing(bench) + 4;
    const int64_t saturated = hit + round.saturated_at;
    if (round.neighbour >= 0) bench.adc.forced[{round.neighbour, hit}] = level(bench, round.neighbour, hit, 300);
    bench.adc.forced[{round.channel, saturated}] = 1200;
    const int64_t t0 = round.saturated_at > 0 ? hit + 1 : hit;
    review::l1a_at(bench, t0 + setup.latency);
    flagged.push_back({t0, round.channel});
    bench.run_crossings(hit - 1 - bench.captured());
    if (round.neighbour < 0) review::set_edges(bench, hit, uint8_t(1 << row), 0);
    check_trace(bench, round.name, pedestal_trace(bench, round.channel, 16));
    bench.run_crossings(setup.latency + 10);
  }

  // Saturation alone, outside any gate window
  const int64_t alone = review::next_crossing(bench) + 4;
  bench.adc.forced[{inner, alone}] = 1200;
  bench.run_crossings(30);

  // Unmask on a run of saturated samples with a neighbour hit among them: the prime waits
  // for the first unsaturated sample, and the slot acquires
  bench.write(reg::channel(inner, reg::CH_CTRL), 1);
  bench.commit();
  bench.run_crossings(10);
  bench.write(reg::channel(inner, reg::CH_CTRL), 0);
  const int64_t unmask = review::commit_ahead(bench, 6);
  review::expect_undrawn(bench, unmask, "saturated run at the unmask");
  for (int64_t t = unmask; t < unmask + 3; t++) bench.adc.forced[{inner, t}] = 1200;
  bench.adc.forced[{inner + 1, unmask + 1}] = level(bench, inner + 1, unmask + 1, 300);
  review::l1a_at(bench, unmask + 1 + setup.latency);
  while (bench.captured() < unmask + 12) bench.step();
  if (!(review::read(bench, reg::lane_value(inner, reg::CH_STATUS)) & 1))
    bench.error("channel " + std::to_string(inner) + " not acquiring 12 crossings after its unmask");
  bench.run_crossings(100);

  review::finish(bench, setup.latency);
  dky::check_readback(bench);

  // The frames of the rounds ship the channel with its saturated flag
  for (const auto& [t0, channel] : flagged) {
    bool found = false;
    for (size_t i = 0; i < bench.frames.size() && i < bench.model.events.size(); i++) {
      if (bench.model.events[i].t0 != t0) continue;
      found = true;
      const dky::ShippedChannel* entry = find_shipped(bench.frames[i].decoded, channel);
      if (!entry || !entry->saturated)
        bench.error("frame of crossing " + std::to_string(t0) + ": channel " + std::to_string(channel) +
                    (entry ? " shipped without its saturated flag" : " not shipped"));
    }
    if (!found) bench.error("no frame for crossing " + std::to_string(t0));
  }
  (void)params;
}

// REFILL AFTER A PAUSE
// With nothing outstanding, a PEDESTAL pause stops the writes from its first crossing up to
// the sixth before the return, and an OFF pause writes nothing. The first L1A after the
// return whose window the fill count covers ships in full. The one a crossing earlier, whose
// window starts on the last unwritten crossing, ships nothing and is flagged partial.
DKY_TEST(pause_refill) {
  bench.budget = 400000;
  RunSetup setup;
  setup.latency = 24;
  setup.orbit_length = 64;
  setup.window = 5 | 5 << 4 | 1 << 8;  // W = 6, offset 5, keep-all: a covered lane ships every channel
  const int offset = 5;
  review::start(bench, setup);

  // Past one wrap of the buffer, so that every address has been written before the pauses
  bench.run_crossings(std::max<int64_t>(setup.latency + 20, bench.params.buffer_crossings() + 10 - bench.captured()));

  std::vector<std::pair<int64_t, bool>> expected;  // trigger and whether it is covered
  // Each pause once alone and once with a rejected L1A in its last crossing
  for (int pass = 0; pass < 4; pass++) {
    const int mode = pass % 2 ? dky::MODE_OFF : dky::MODE_PEDESTAL;
    const bool rejected = pass >= 2;
    review::drain(bench);
    dky::set_mode(bench, mode);
    const int64_t last = bench.captured() + 31;  // set_mode waits for phase 2 of the next period
    if (rejected) review::l1a_at(bench, last);
    bench.run_crossings(30);
    dky::set_mode(bench, dky::MODE_RUN);
    const int64_t back = bench.captured() + 1;
    if (back != last + 1) throw dky::Failure("pause did not end at crossing " + std::to_string(last));
    const int64_t first_written = mode == dky::MODE_OFF ? back : back - 6;
    const int64_t covered = first_written + setup.latency + offset;  // fill count L + off - 6 at P(T)
    for (int64_t trigger : {covered - 1, covered}) {
      review::l1a_at(bench, trigger);
      expected.push_back({trigger, trigger >= covered});
    }
    std::printf("pause in mode %d%s: back to RUN at crossing %lld, first covered L1A at %lld\n", mode,
                rejected ? " with an L1A in its last crossing" : "", (long long)back, (long long)covered);
    bench.run_crossings(covered + 10 - bench.captured());
  }
  // A short pause between the window and T - 7: the window was written, the span after it
  // was not, so the event ships nothing
  review::drain(bench);
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  const int64_t first_paused = bench.captured() + 1;
  bench.run_crossings(3);
  dky::set_mode(bench, dky::MODE_RUN);
  const int64_t back = bench.captured() + 1;
  const int64_t trigger = first_paused + setup.latency - 8;  // t0 eight crossings before the pause
  if (trigger - 7 < back - 6 || trigger <= back) throw dky::Failure("short pause too long for the window");
  review::l1a_at(bench, trigger);
  expected.push_back({trigger, false});
  std::printf("short pause from crossing %lld to %lld, L1A at %lld\n", (long long)first_paused, (long long)back - 1,
              (long long)trigger);
  bench.run_crossings(setup.latency + 10);
  review::finish(bench, setup.latency);

  // The expectation above, written out from the specification, agrees with the model
  for (const auto& [trigger, covered] : expected) {
    for (const dky::Event& event : bench.model.events) {
      if (event.trigger != trigger) continue;
      const bool all = std::all_of(event.lane_covered.begin(), event.lane_covered.end(), [](bool c) { return c; });
      if (all != covered || event.partial == covered)
        bench.error("model: L1A at crossing " + std::to_string(trigger) + " expected " +
                    (covered ? "covered" : "partial"));
    }
  }
}

// PEDESTAL SETTINGS COMMITTED DURING ACQUISITION
// The weight and decimation change at crossing B while every channel updates. The lane values
// are read three crossings later, before a slower weight can wash out an update that used the
// other crossing's settings.
DKY_TEST(pedestal_commit) {
  bench.budget = 200000;
  RunSetup setup;
  setup.orbit_length = 48;
  setup.latency = 24;
  setup.pedestal_crossings = 200;
  start(bench, setup, {{reg::PEDESTAL, 4}}, false);

  const uint32_t settings[] = {12, 6 | 1 << 4, 9 | 2 << 4, 4};
  for (uint32_t value : settings) {
    bench.write(reg::PEDESTAL, value);
    bench.commit();
    bench.run_crossings(3);
  }
  review::stop_and_check(bench);
}
