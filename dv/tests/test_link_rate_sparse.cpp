#include <algorithm>
#include <cstdio>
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
constexpr int STORE_CROSSINGS = 60;      // link held not ready after the L1A
constexpr int TRIGGER_LEAD = 18;         // crossings from the first undrawn one to the L1A
constexpr uint64_t FRAME_LIMIT = 20000;  // cycles from the first ready cycle to the last word
constexpr uint32_t PILEUP_STEP = 1000;
constexpr uint16_t PATTERNS[] = {rate::LOW_8_9_10, rate::LOW_3_7_10, rate::LOW_1_5_8, rate::LOW_0_1_6};

uint32_t window_value(int window, int offset, bool keep_all) {
  return uint32_t(window - 1) | uint32_t(offset) << 4 | uint32_t(keep_all) << 8;
}

// NEIGHBOUR MAPS
// Left, right and four channels either side, or no entry at all
void write_map(Bench& bench, bool neighbours) {
  const dky::Params& params = bench.params;
  for (int c = 0; c < params.channels; c++) {
    std::vector<uint8_t> entries;
    if (neighbours)
      for (int step : {-1, 1, -4, 4})
        if (c + step >= 0 && c + step < params.channels) entries.push_back(uint8_t(c + step));
    entries.resize(8, 0xFF);
    for (int word = 0; word < params.neighbors / 4; word++)
      bench.write(reg::channel(c, word ? reg::CH_NEIGHBORS_1 : reg::CH_NEIGHBORS_0),
                  dky::neighbor_entries_word(entries, word));
  }
}

void start(Bench& bench, bool neighbours) {
  RunSetup setup;
  setup.tower_map = false;
  setup.latency = LATENCY;
  setup.window = int(window_value(1, 0, false));
  setup.orbit_length = 64;
  bench.ready_pattern = dky::READY_STALLED;
  bench.reset();
  write_map(bench, neighbours);
  review::lock(bench, setup);
  bench.run_crossings(LATENCY + 20);
}

// READOUT
// Ready pattern and the ready cycle of the pattern at which the frame starts, one pair per event
struct Readout {
  uint16_t pattern;
  int index;
};

Readout readout(int event) {
  constexpr int count = int(sizeof PATTERNS / sizeof PATTERNS[0]);
  return {PATTERNS[event % count], (event / count) % 8};
}

std::string readout_name(const Readout& readout) {
  return "ready " + rate::pattern_name(readout.pattern) + " from its ready cycle " + std::to_string(readout.index);
}

// Returns the trigger crossing of an L1A placed so that every crossing from t0 - 2 on is still
// to be drawn
int64_t place_trigger(Bench& bench) {
  const int64_t trigger = review::next_crossing(bench) + TRIGGER_LEAD;
  review::expect_undrawn(bench, trigger - LATENCY - 2, "pulse before t0");
  review::l1a_at(bench, trigger);
  return trigger;
}

// One event stored whole with the link stalled, then read out on the pattern
void read_event(Bench& bench, rate::RateLink& link, int64_t trigger, const Readout& readout) {
  review::run_to(bench, trigger);
  bench.run_crossings(STORE_CROSSINGS);
  rate::read_frame(bench, link, readout.pattern, readout.index, FRAME_LIMIT);
}

// SHAPES
struct Shape {
  std::string name;
  std::vector<int> channels;
  std::vector<int> saturating;
  std::vector<int> piled;  // pile-up without saturation, once PILEUP.WINDOW is 1
};

std::vector<Shape> shapes(const dky::Params& params) {
  const int channels = params.channels;
  Shape spread{"one channel in each group of 16", {}, {}};
  for (int group = 0; 16 * group < channels; group++) {
    const int channel = std::min(16 * group + 15, channels - 1);
    spread.channels.push_back(channel);
    if (group % 2) spread.saturating.push_back(channel);
  }
  Shape last_group{"last group of 16", {}, {}};
  for (int c = (channels - 1) / 16 * 16; c < channels; c++) last_group.channels.push_back(c);
  Shape every{"every channel", {}, {}};
  for (int c = 0; c < channels; c++) every.channels.push_back(c);
  return {spread, {"first channel", {0}, {}}, {"last channel", {channels - 1}, {}}, last_group, every,
          {"no channel", {}, {}}};
}

// FLAG SHAPES
// An odd number of channels in each block of 32, so that every block after the first starts
// its flags inside a word. Successive channels are 1 to 14 apart, never a multiple of 4, 10
// or 12, so no two of them follow each other in one lane on any build.
Shape block_shape(const dky::Params& params, const std::string& name, const std::vector<int>& offsets) {
  Shape shape{name, {}, {}, {}};
  for (int block = 0; 32 * block < params.channels; block++)
    for (int offset : offsets)
      if (32 * block + offset < params.channels) shape.channels.push_back(32 * block + offset);
  return shape;
}

std::vector<Shape> flag_shapes(const dky::Params& params) {
  Shape saturated = block_shape(params, "3 channels a block, all saturated", {0, 9, 18});
  saturated.saturating = saturated.channels;

  Shape alternate = block_shape(params, "5 channels a block, every other one saturated", {3, 10, 17, 24, 29});
  for (size_t i = 1; i < alternate.channels.size(); i += 2) alternate.saturating.push_back(alternate.channels[i]);

  Shape piled = block_shape(params, "7 channels a block, saturated, piled up or neither", {1, 6, 11, 16, 21, 26, 27});
  for (size_t i = 0; i < piled.channels.size(); i++) {
    if (i % 3 == 0) piled.saturating.push_back(piled.channels[i]);
    if (i % 3 == 1) piled.piled.push_back(piled.channels[i]);
  }
  return {saturated, alternate, piled};
}

// A pulse of 4000 counts rises by more than PILEUP.STEP in both of its first two crossings,
// so with PILEUP.WINDOW at 1 it flags pile-up at its peak. A saturating pulse does the same.
double amplitude(const Shape& shape, int channel) {
  auto has = [channel](const std::vector<int>& list) { return std::count(list.begin(), list.end(), channel) > 0; };
  if (has(shape.saturating)) return 17000;
  return has(shape.piled) ? 4000 : 300;
}

// A pulse peaks one crossing after its start, so the hits are at t0
void pulse_shape(Bench& bench, const Shape& shape, int64_t t0) {
  for (int channel : shape.channels) bench.adc.add_pulse(channel, t0 - 1, amplitude(shape, channel));
}

// With the map empty only the pulsed channels may ship, so a shape that the model does not
// ship as drawn is a fault of the stimulus
void check_shapes(Bench& bench, const std::vector<std::vector<int>>& drawn) {
  const auto& events = bench.model.events;
  for (size_t f = 0; f < drawn.size() && f < events.size(); f++) {
    std::vector<int> shipped;
    for (const auto& channel : events[f].shipped) shipped.push_back(channel.channel);
    if (shipped != drawn[f])
      bench.error("stimulus: frame " + std::to_string(f) + " ships " + std::to_string(shipped.size()) +
                  " channels in the model, not the " + std::to_string(drawn[f].size()) + " of its shape");
  }
}

// A flag shape whose model frame lacks a set flag in a block, or pile-up where it was drawn,
// is a fault of the stimulus
void check_flags(Bench& bench, const std::vector<const Shape*>& sent) {
  const auto& events = bench.model.events;
  for (size_t f = 0; f < sent.size() && f < events.size(); f++) {
    if (!sent[f]) continue;
    std::vector<bool> flagged(size_t(bench.params.bitmap_words()), false);
    bool piled = false;
    for (const auto& channel : events[f].shipped) {
      if (channel.saturated || channel.pileup) flagged[size_t(channel.channel / 32)] = true;
      piled = piled || channel.pileup;
    }
    const std::string frame = "stimulus: frame " + std::to_string(f) + " of " + sent[f]->name;
    if (std::count(flagged.begin(), flagged.end(), false) > 0)
      bench.error(frame + " has a block without a set flag in the model");
    if (piled != !sent[f]->piled.empty())
      bench.error(frame + (piled ? " has" : " has no") + " pile-up in the model");
  }
}

}  // namespace

// LINK RATE WITH SPARSE EVENTS
// One event at a time, stored whole before the link turns ready on 8 fixed cycles of 11, with
// pulses of 100 to 2000 counts on 0.2% to 5% of the channels in every crossing and the map of
// left, right and four channels either side. W = 1 to 8 without keep-all, then again with OF
// records after the samples.
DKY_TEST(link_rate_sparse) {
  bench.budget = 300000;
  rate::RateLink link(bench);
  start(bench, true);
  bench.adc.seed_low = 100;
  bench.adc.seed_high = 2000;
  bench.adc.share = 0;

  std::vector<std::string> labels;
  int event = 0;
  auto sweep = [&](bool of, const std::vector<double>& odd_rates, const std::vector<double>& even_rates) {
    for (int window = 1; window <= 8; window++) {
      const int offset = (3 * window + 1) % 8;  // clamped to W - 1 by the design
      review::commit_value(bench, reg::WINDOW, window_value(window, offset, false));
      for (double percent : window % 2 ? odd_rates : even_rates) {
        bench.adc.seed_probability = percent / 100;
        const int64_t trigger = place_trigger(bench);
        const Readout out = readout(event++);
        read_event(bench, link, trigger, out);
        char text[48];
        std::snprintf(text, sizeof text, ", %.1f%% hit", percent);
        labels.push_back("W = " + std::to_string(window) + (of ? " with OF" : "") + text + ", " + readout_name(out));
      }
    }
  };
  sweep(false, {0.4, 0.2, 1, 5}, {0.4, 5, 0.2, 1});
  bench.of_program(dky::of_bench_table(bench.adc, 5, 2), true, false);
  sweep(true, {0.4, 5}, {0.2, 1});

  bench.adc.seed_probability = 0;
  bench.ready_pattern = dky::READY_ALWAYS;
  review::finish(bench, LATENCY);
  rate::check_rate(bench, link, labels, "link rate sparse");
}

// LINK RATE WITH CHOSEN CHANNEL PATTERNS
// Shipped sets that load the flag section and payload at their edges: one channel in each group
// of 16 (half of them saturated), the first or last channel alone, the last group of 16, every
// channel without keep-all, and no channel, each at W = 1, 2 and 8. Then keep-all at W = 1, and
// records-only frames, measured up to their last flag or bitmap word. Last, without OF, shapes
// with 3, 5 or 7 channels in each block of 32 whose flags are set in every block, the last one
// with pile-up, at W = 1, 2 and 8. The map is empty, so exactly the pulsed channels ship.
DKY_TEST(link_rate_shapes) {
  bench.budget = 300000;
  rate::RateLink link(bench);
  bench.adc.noise_rms = 0.3;
  start(bench, false);

  const std::vector<Shape> all = shapes(bench.params);
  std::vector<std::string> labels;
  std::vector<std::vector<int>> drawn;
  std::vector<const Shape*> flag_sent;
  int event = 0;
  auto send = [&](const Shape& shape, int window, const std::string& mode, const std::vector<int>& shipped,
                  bool flags = false) {
    const int64_t trigger = place_trigger(bench);
    pulse_shape(bench, shape, trigger - LATENCY);
    const Readout out = readout(event++);
    read_event(bench, link, trigger, out);
    labels.push_back(shape.name + ", W = " + std::to_string(window) + mode + ", " + readout_name(out));
    drawn.push_back(shipped);
    flag_sent.push_back(flags ? &shape : nullptr);
  };

  for (int window : {1, 2, 8}) {
    review::commit_value(bench, reg::WINDOW, window_value(window, window / 2, false));
    for (const Shape& shape : all)
      for (int repeat = 0; repeat < 2; repeat++) send(shape, window, "", shape.channels);
  }

  const Shape keep_all{"keep-all", {}, {}};
  review::commit_value(bench, reg::WINDOW, window_value(1, 0, true));
  for (int repeat = 0; repeat < 2; repeat++) send(keep_all, 1, "", all[all.size() - 2].channels);

  bench.of_program(dky::of_bench_table(bench.adc, 5, 2), true, true);
  for (int window : {1, 2, 8}) {
    review::commit_value(bench, reg::WINDOW, window_value(window, window / 2, false));
    for (size_t s : {size_t(0), size_t(1), size_t(3), all.size() - 1})
      send(all[s], window, ", records-only", all[s].channels);
  }

  // FLAGS IN EVERY BLOCK
  bench.of_control(false, false);
  const std::vector<Shape> flagged = flag_shapes(bench.params);
  for (const Shape& shape : flagged) {
    if (!shape.piled.empty()) review::commit_value(bench, reg::PILEUP, PILEUP_STEP | 1 << 16);
    for (int window : {1, 2, 8}) {
      review::commit_value(bench, reg::WINDOW, window_value(window, window / 2, false));
      for (int repeat = 0; repeat < 2; repeat++) send(shape, window, "", shape.channels, true);
    }
  }

  bench.ready_pattern = dky::READY_ALWAYS;
  review::finish(bench, LATENCY);
  check_shapes(bench, drawn);
  check_flags(bench, flag_sent);
  rate::check_rate(bench, link, labels, "link rate shapes");
}
