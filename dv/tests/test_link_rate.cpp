#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vdky_top.h"
#include "of_coef.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

constexpr int LATENCY = 16;
constexpr int STORE_CROSSINGS = 60;  // link held not ready after the L1A
constexpr uint64_t FRAME_LIMIT = 20000;  // cycles from the first ready cycle to the last word

// LINK RECORD
struct LinkCycle {
  uint64_t cycle;
  bool ready, valid, last;
};

struct Measured {
  int window;
  bool of;
};

uint32_t window_value(int window) { return uint32_t(window - 1) | 1u << 4 | 1u << 8; }

// One keep-all event, stored in full with the link stalled, then read out with ready on 8 of 11
void read_one(Bench& bench, int window, bool of, std::vector<Measured>& measured) {
  bench.ready_pattern = dky::READY_STALLED;
  review::commit_value(bench, reg::WINDOW, window_value(window));
  const int64_t trigger = review::next_crossing(bench) + 1;
  review::l1a_at(bench, trigger);
  review::run_to(bench, trigger);
  bench.run_crossings(STORE_CROSSINGS);

  const size_t before = bench.frames.size();
  const uint64_t limit = bench.cycle + FRAME_LIMIT;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  while (bench.frames.size() == before) {
    if (bench.cycle > limit)
      throw dky::Failure("W = " + std::to_string(window) + ": no frame within " + std::to_string(FRAME_LIMIT) +
                         " cycles of ready on 8 of 11");
    bench.step();
  }
  bench.ready_pattern = dky::READY_STALLED;
  measured.push_back({window, of});
}

// Index of the last payload word in the frame that the model lays out for the event
size_t last_payload_word(const dky::Params& params, const dky::Event& event) {
  const std::vector<uint32_t> words = dky::encode_frame(params, event);
  const size_t records = event.of_enable ? event.shipped.size() : 0;
  return words.size() - 3 - records;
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

  // The hooks run before the step evaluates this cycle's inputs, so the design is evaluated
  // here to see link_valid beside the link_ready just driven
  std::vector<LinkCycle> link;
  bench.cycle_hooks.push_back([&link](Bench& b) {
    if (b.ready_pattern != dky::READY_EIGHT_OF_ELEVEN) return;
    b.top->eval();
    link.push_back({b.cycle, bool(b.top->link_ready), bool(b.top->link_valid), bool(b.top->link_last)});
  });

  review::start(bench, setup);
  bench.run_crossings(LATENCY + 20);

  std::vector<Measured> measured;
  for (int window = 2; window <= 8; window++) read_one(bench, window, false, measured);
  bench.of_program(dky::of_bench_table(bench.adc, 5, 2), true, false);
  for (int window = 2; window <= 8; window++) read_one(bench, window, true, measured);

  bench.ready_pattern = dky::READY_ALWAYS;
  review::finish(bench, LATENCY);

  // Words of each frame by cycle
  std::vector<std::vector<size_t>> word_at(1);
  for (size_t i = 0; i < link.size(); i++) {
    if (!link[i].ready || !link[i].valid) continue;
    word_at.back().push_back(i);
    if (link[i].last) word_at.emplace_back();
  }
  word_at.pop_back();

  const dky::Model& model = bench.model;
  if (word_at.size() != measured.size() || model.events.size() != measured.size())
    throw dky::Failure(std::to_string(word_at.size()) + " frames under ready 8 of 11 and " +
                       std::to_string(model.events.size()) + " predicted, for " + std::to_string(measured.size()) +
                       " events sent");

  int ready_total = 0, idle_total = 0;
  for (size_t f = 0; f < measured.size(); f++) {
    const dky::Event& want = model.events[f];
    if (want.shipped.empty() || (want.of_enable && want.records_only))
      throw dky::Failure("frame " + std::to_string(f) + " has no payload to measure");
    const size_t last = last_payload_word(bench.params, want);
    if (last >= word_at[f].size())
      throw dky::Failure("frame " + std::to_string(f) + " is shorter than its predicted payload");

    const size_t first = word_at[f].front(), end = word_at[f][last];
    int ready = 0, idle = 0;
    std::vector<std::string> gaps;
    for (size_t i = first; i <= end; i++) {
      if (!link[i].ready) continue;
      ready++;
      if (link[i].valid) continue;
      idle++;
      if (gaps.size() < 4) {
        const auto words = size_t(std::lower_bound(word_at[f].begin(), word_at[f].end(), i) - word_at[f].begin());
        gaps.push_back("cycle " + std::to_string(link[i].cycle) + " (mod 11 = " + std::to_string(link[i].cycle % 11) +
                       ", after word " + std::to_string(words - 1) + ")");
      }
    }
    std::printf("link rate: frame %zu, W = %d%s, %zu channels, words 0 to %zu: %d ready cycles, %d without a word\n",
                f, measured[f].window, measured[f].of ? " with OF" : "", want.shipped.size(), last, ready, idle);
    if (idle > 0) {
      std::string where;
      for (const std::string& gap : gaps) where += (where.empty() ? "" : ", ") + gap;
      bench.error("frame " + std::to_string(f) + ", W = " + std::to_string(measured[f].window) +
                  (measured[f].of ? " with OF" : "") + ": " + std::to_string(idle) + " of " + std::to_string(ready) +
                  " ready cycles from H0 to the last payload word without a word, first at " + where);
    }
    ready_total += ready;
    idle_total += idle;
  }
  std::printf("link rate: build %d/%d/%d, %d ready cycles from H0 to the last payload word, %d without a word\n",
              bench.params.channels, bench.params.neighbors, bench.params.latency_depth, ready_total, idle_total);
}
