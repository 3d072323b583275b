#include <string>
#include <vector>

#include "link_rate_util.h"
#include "of_coef.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;
namespace rate = dky::link_rate;

constexpr int LATENCY = 16;
constexpr int STORE_CROSSINGS = 60;  // link held not ready after the L1A
constexpr uint64_t FRAME_LIMIT = 20000;  // cycles from the first ready cycle to the last word

uint32_t window_value(int window) { return uint32_t(window - 1) | 1u << 4 | 1u << 8; }

// One keep-all event, stored in full with the link stalled, then read out with ready on 8 of 11
void read_one(Bench& bench, rate::RateLink& link, int window, bool of, std::vector<std::string>& labels) {
  review::commit_value(bench, reg::WINDOW, window_value(window));
  const int64_t trigger = review::next_crossing(bench) + 1;
  review::l1a_at(bench, trigger);
  review::run_to(bench, trigger);
  bench.run_crossings(STORE_CROSSINGS);

  rate::read_frame(bench, link, rate::LOW_8_9_10, 0, FRAME_LIMIT);
  labels.push_back("W = " + std::to_string(window) + (of ? " with OF" : ""));
}

}  // namespace

// LINK RATE AT 8 OF 11
// Keep-all events with W = 2 to 8, without and then with OF records after the samples. Each is
// stored whole before the link turns ready, so from H0 to the last payload word every ready
// cycle must carry a word.
DKY_TEST(link_rate) {
  bench.budget = 400000;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.window = int(window_value(2));
  setup.orbit_length = 64;
  bench.ready_pattern = dky::READY_STALLED;
  rate::RateLink link(bench);

  review::start(bench, setup);
  bench.run_crossings(LATENCY + 20);

  std::vector<std::string> labels;
  for (int window = 2; window <= 8; window++) read_one(bench, link, window, false, labels);
  bench.of_program(dky::of_bench_table(bench.adc, 5, 2), true, false);
  for (int window = 2; window <= 8; window++) read_one(bench, link, window, true, labels);

  bench.ready_pattern = dky::READY_ALWAYS;
  review::finish(bench, LATENCY);
  rate::check_rate(bench, link, labels, "link rate");
}
