#include "link_rate_util.h"

#include <algorithm>
#include <cstdio>

#include "Vdky_top.h"

namespace dky {
namespace link_rate {

// READY PATTERNS
std::string pattern_name(uint16_t pattern) {
  std::string low;
  for (int i = 0; i < 11; i++)
    if (!(pattern >> i & 1)) low += (low.empty() ? "" : " ") + std::to_string(i);
  return "low " + low;
}

int ready_position(uint16_t pattern, int index) {
  int seen = 0;
  for (int i = 0; i < 11; i++)
    if (pattern >> i & 1 && seen++ == index) return i;
  throw Failure("ready pattern " + pattern_name(pattern) + " has no ready cycle " + std::to_string(index));
}

// LINK RECORD
RateLink::RateLink(Bench& bench) : state_(std::make_shared<State>()) {
  std::shared_ptr<State> state = state_;
  bench.cycle_hooks.push_back([state](Bench& b) {
    if (!state->driving) return;
    b.top->link_ready = state->pattern >> (b.cycle % 11) & 1;
    b.top->eval();
    state->cycles.push_back({b.cycle, bool(b.top->link_ready), bool(b.top->link_valid), bool(b.top->link_last)});
  });
}

void RateLink::drive(uint16_t pattern) {
  state_->pattern = pattern;
  state_->driving = true;
}

void RateLink::hold() { state_->driving = false; }

void RateLink::align(Bench& bench, uint16_t pattern, int index) {
  const uint64_t position = uint64_t(ready_position(pattern, index));
  while (bench.cycle % 11 != position) bench.step();
}

void read_frame(Bench& bench, RateLink& link, uint16_t pattern, int index, uint64_t limit) {
  const size_t before = bench.frames.size();
  link.align(bench, pattern, index);
  const uint64_t end = bench.cycle + limit;
  link.drive(pattern);
  while (bench.frames.size() == before) {
    if (bench.cycle > end)
      throw Failure("no frame within " + std::to_string(limit) + " cycles of ready " + pattern_name(pattern));
    bench.step();
  }
  link.hold();
}

// WORD RATE
size_t last_rate_word(const Params& params, const Event& event) {
  const std::vector<uint32_t> words = encode_frame(params, event);
  const size_t records = event.of_enable ? event.shipped.size() : 0;
  return words.size() - 3 - records;
}

RateTotals check_rate(Bench& bench, const RateLink& link, const std::vector<std::string>& labels,
                      const std::string& name) {
  const std::vector<LinkCycle>& cycles = link.cycles();

  // Words of each frame by record index
  std::vector<std::vector<size_t>> word_at(1);
  for (size_t i = 0; i < cycles.size(); i++) {
    if (!cycles[i].ready || !cycles[i].valid) continue;
    word_at.back().push_back(i);
    if (cycles[i].last) word_at.emplace_back();
  }
  word_at.pop_back();

  const Model& model = bench.model;
  if (word_at.size() != labels.size() || model.events.size() != labels.size())
    throw Failure(std::to_string(word_at.size()) + " frames under the ready patterns and " +
                  std::to_string(model.events.size()) + " predicted, for " + std::to_string(labels.size()) +
                  " events sent");

  RateTotals totals;
  for (size_t f = 0; f < labels.size(); f++) {
    const Event& want = model.events[f];
    const std::vector<size_t>& words = word_at[f];
    const size_t last = last_rate_word(bench.params, want);
    const std::string frame = "frame " + std::to_string(f) + ", " + labels[f] + ", " +
                              std::to_string(want.shipped.size()) + " channels";
    if (last >= words.size()) {
      bench.error(frame + ": " + std::to_string(words.size()) + " words, shorter than its predicted frame");
      totals.failed++;
      continue;
    }

    int ready = 0, idle = 0;
    std::string gaps;
    int listed = 0;
    for (size_t i = words.front(); i <= words[last]; i++) {
      if (!cycles[i].ready) continue;
      ready++;
      if (cycles[i].valid) continue;
      idle++;
      if (listed++ < 4) {
        const auto taken = size_t(std::lower_bound(words.begin(), words.end(), i) - words.begin());
        gaps += (gaps.empty() ? "" : ", ") + std::string("cycle ") + std::to_string(cycles[i].cycle) + " (mod 11 = " +
                std::to_string(cycles[i].cycle % 11) + ", after word " + std::to_string(taken - 1) + ")";
      }
    }
    std::printf("%s: %s, words 0 to %zu: %d ready cycles, %d without a word\n", name.c_str(), frame.c_str(), last,
                ready, idle);
    if (idle > 0) {
      bench.error(frame + ": " + std::to_string(idle) + " of " + std::to_string(ready) + " ready cycles from H0 to word " +
                  std::to_string(last) + " without a word, first at " + gaps);
      totals.failed++;
    }
    totals.frames++;
    totals.ready += ready;
    totals.idle += idle;
  }
  std::printf("%s: build %d/%d/%d, %d frames, %d ready cycles from H0 to the last payload, flag or bitmap word, "
              "%d without a word, %d frames with a gap\n",
              name.c_str(), bench.params.channels, bench.params.neighbors, bench.params.latency_depth, totals.frames,
              totals.ready, totals.idle, totals.failed);
  return totals;
}

}  // namespace link_rate
}  // namespace dky
