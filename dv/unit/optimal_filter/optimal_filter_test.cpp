#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vdky_optimal_filter.h"
#include "verilated.h"

#ifndef OF_CHANNELS
#define OF_CHANNELS 128
#endif

namespace {

constexpr int kChannels = OF_CHANNELS;
constexpr int kMaxChannels = 128;
constexpr int kSets = 4;
constexpr int kTaps = 8;
constexpr int kSampleMax = 16383;
constexpr int kCoefMin = -32768;
constexpr int kCoefMax = 32767;
constexpr int kTimeMinMax = (1 << 17) - 1;
constexpr int kRandomFrames = 2500;
constexpr int kRecordTimeout = 64;  // cycles from a last item to its record at the port
constexpr int kStallLimit = 4000;

// Item fields as the package packs of_item_t, item 0 in the low bits
constexpr int kItemW = 27;
constexpr int kValidBit = 26;
constexpr int kChannelLsb = 19;
constexpr int kIndexLsb = 16;
constexpr int kLastBit = 15;
constexpr int kSaturatedBit = 14;

int64_t floor_div(int64_t value, int64_t unit) {
  return value >= 0 ? value / unit : -((-value + unit - 1) / unit);
}

struct Config {
  std::array<std::array<int, kTaps>, kSets> a{};
  std::array<std::array<int, kTaps>, kSets> b{};
  std::array<int, kMaxChannels> set{};
  int time_min = 400;
};

struct Channel {
  int channel = 0;
  bool saturated = false;
  std::vector<int> samples;
};

struct Item {
  int channel;
  int index;
  bool last;
  bool saturated;
  int sample;
};

// RECORD AS THE SPECIFICATION FORMS IT
uint32_t reference_record(const Config& config, const Channel& channel) {
  const int set = config.set[channel.channel];
  int64_t sum_a = 0;
  int64_t sum_f = 0;
  for (size_t i = 0; i < channel.samples.size(); ++i) {
    sum_a += int64_t{config.a[set][i]} * channel.samples[i];
    sum_f += int64_t{config.b[set][i]} * channel.samples[i];
  }
  int64_t energy = floor_div(sum_a + 512, 1024);
  energy = std::clamp<int64_t>(energy, -131072, 131071);
  const bool time_valid = !channel.saturated && energy >= config.time_min && energy >= 1;
  int64_t tau = 0;
  if (time_valid) {
    const __int128 magnitude = sum_f < 0 ? -__int128{sum_f} : __int128{sum_f};
    const __int128 q = (512 * magnitude + sum_a) / (2 * __int128{sum_a});
    if (sum_f >= 0) {
      tau = static_cast<int64_t>(std::min<__int128>(q, 2047));
    } else {
      tau = static_cast<int64_t>(std::max<__int128>(-q, -2048));
    }
  }
  return (static_cast<uint32_t>(energy) & 0x3FFFFu) << 14 | (static_cast<uint32_t>(tau) & 0xFFFu) << 2 |
         uint32_t{!time_valid} << 1 | uint32_t{channel.saturated};
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : context_(context), top_(new Vdky_optimal_filter(context)) {}

  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->test_mode = 0;
    top_->lf_of_active = 0;
    top_->lf_of_frame_start = 0;
    top_->lf_of_item = 0;
    top_->lf_of_record_pop = 0;
    apply_config();
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    top_->eval();
  }

  Config config;
  int errors = 0;
  long records_checked = 0;
  long cycles = 0;
  long two_record_cycles = 0;

  void apply_config() {
    for (int word = 0; word < 32; ++word) top_->cfg_of_coef[word] = 0;
    for (int s = 0; s < kSets; ++s) {
      for (int i = 0; i < kTaps; ++i) {
        set_field(top_->cfg_of_coef, 256 * s + 128 + 16 * i, config.a[s][i] & 0xFFFF);
        set_field(top_->cfg_of_coef, 256 * s + 16 * i, config.b[s][i] & 0xFFFF);
      }
    }
    for (int word = 0; word < 8; ++word) top_->cfg_of_set[word] = 0;
    for (int c = 0; c < kMaxChannels; ++c) set_field(top_->cfg_of_set, 2 * c, config.set[c] & 3);
    top_->cfg_of_time_min = static_cast<uint32_t>(config.time_min);
  }

  // One frame: the start pulse, the items at the given rate and pops until the last record
  void frame(const std::vector<Channel>& channels, int rate_mode, int pop_percent, bool idle_after) {
    std::deque<Item> items;
    for (const Channel& channel : channels) {
      const int window = static_cast<int>(channel.samples.size());
      for (int i = 0; i < window; ++i) {
        items.push_back({channel.channel, i, i == window - 1, channel.saturated, channel.samples[i]});
      }
    }
    std::deque<uint32_t> expected;
    std::deque<long> due;  // cycle by which each record must be at the port
    size_t channel_next = 0;
    size_t popped = 0;

    // START
    top_->lf_of_active = 1;
    top_->lf_of_frame_start = 1;
    step();
    top_->lf_of_frame_start = 0;
    const int lead = static_cast<int>(rng_() % 4);
    for (int k = 0; k < lead; ++k) step();

    long stall = 0;
    while (popped < channels.size()) {
      if (++stall > kStallLimit) {
        std::printf("frame stalled: %zu of %zu records popped\n", popped, channels.size());
        ++errors;
        break;
      }

      // ITEMS OF THE CYCLE
      int take = 2;
      if (rate_mode == 1) take = static_cast<int>(rng_() % 3);
      if (rate_mode == 2) take = (rng_() % 8) ? 2 : 0;
      if (rate_mode == 3) take = static_cast<int>(rng_() % 2) + 1;
      uint64_t word = 0;
      const bool second_only = take == 1 && rng_() % 16 == 0;
      for (int slot = 0; slot < take && !items.empty(); ++slot) {
        const Item item = items.front();
        items.pop_front();
        const int position = second_only ? 1 : slot;
        word |= pack(item) << (kItemW * position);
        if (item.last) {
          expected.push_back(reference_record(config, channels[channel_next]));
          due.push_back(cycles + kRecordTimeout);
          ++channel_next;
        }
      }
      top_->lf_of_item = word;
      top_->eval();

      // RECORD PORT
      const bool valid = top_->of_lf_record_valid;
      if (valid && expected.empty()) {
        std::printf("cycle %ld: record valid with no channel closed\n", cycles);
        ++errors;
      }
      if (!due.empty() && cycles > due.front() && !valid) {
        std::printf("cycle %ld: record %zu not at the port in time\n", cycles, popped);
        ++errors;
        due.front() = cycles + kStallLimit;
      }
      bool pop = valid && !expected.empty() && static_cast<int>(rng_() % 100) < pop_percent;
      if (pop) {
        const uint32_t seen = top_->of_lf_record;
        if (seen != expected.front()) {
          std::printf("cycle %ld: record %zu of channel %d: seen %08x, expected %08x\n", cycles, popped,
                      channels[popped].channel, seen, expected.front());
          ++errors;
        }
        expected.pop_front();
        due.pop_front();
        ++popped;
        ++records_checked;
      }
      top_->lf_of_record_pop = pop;
      // The framer may let the event go in the cycle of its last pop
      if (pop && popped == channels.size() && idle_after && rng_() % 2) top_->lf_of_active = 0;
      step();
      top_->lf_of_record_pop = 0;
      top_->lf_of_item = 0;
      if (errors > 20) return;
    }

    // END
    top_->eval();
    if (top_->of_lf_record_valid) {
      std::printf("cycle %ld: record valid after the last record\n", cycles);
      ++errors;
    }
    if (idle_after) {
      top_->lf_of_active = 0;
      const int gap = static_cast<int>(rng_() % 6);
      for (int k = 0; k < gap; ++k) step();
    }
  }

  std::mt19937_64& rng() { return rng_; }

  void finish() { top_->final(); }

 private:
  template <typename Wide>
  static void set_field(Wide& wide, int lsb, uint32_t value) {
    for (int bit = 0; bit < 16; ++bit) {
      if (value >> bit & 1u) wide[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
    }
  }

  static uint64_t pack(const Item& item) {
    return uint64_t{1} << kValidBit | uint64_t(item.channel) << kChannelLsb | uint64_t(item.index) << kIndexLsb |
           uint64_t{item.last} << kLastBit | uint64_t{item.saturated} << kSaturatedBit | uint64_t(item.sample);
  }

  // The inputs settle while the clock is low, as the clock gates need
  void step() {
    top_->eval();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    ++cycles;
  }

  VerilatedContext* context_;
  std::unique_ptr<Vdky_optimal_filter> top_;
  std::mt19937_64 rng_{7};
};

// STIMULUS
int random_coefficient(std::mt19937_64& rng) {
  switch (rng() % 6) {
    case 0: return kCoefMax;
    case 1: return kCoefMin;
    case 2: return static_cast<int>(rng() % 9) - 4;
    case 3: return static_cast<int>(rng() % 8193) - 4096;
    default: return static_cast<int>(rng() % 65536) + kCoefMin;
  }
}

int random_sample(std::mt19937_64& rng, int mode) {
  switch (mode) {
    case 0: return static_cast<int>(rng() % (kSampleMax + 1));
    case 1: return (rng() % 4) ? kSampleMax : static_cast<int>(rng() % (kSampleMax + 1));
    case 2: return static_cast<int>(rng() % 64);
    default: return 200 + static_cast<int>(rng() % 50);
  }
}

void random_config(Config& config, std::mt19937_64& rng) {
  for (int s = 0; s < kSets; ++s) {
    for (int i = 0; i < kTaps; ++i) {
      config.a[s][i] = random_coefficient(rng);
      config.b[s][i] = random_coefficient(rng);
    }
  }
  // A set with a positive amplitude and small time weights gives times inside the field
  if (rng() % 2) {
    const int s = static_cast<int>(rng() % kSets);
    for (int i = 0; i < kTaps; ++i) {
      config.a[s][i] = static_cast<int>(rng() % 4096) + 64;
      config.b[s][i] = static_cast<int>(rng() % 1024) - 512;
    }
  }
  for (int c = 0; c < kMaxChannels; ++c) config.set[c] = static_cast<int>(rng() % kSets);
  switch (rng() % 4) {
    case 0: config.time_min = 0; break;
    case 1: config.time_min = static_cast<int>(rng() % 2000); break;
    case 2: config.time_min = static_cast<int>(rng() % (kTimeMinMax + 1)); break;
    default: config.time_min = 400; break;
  }
}

std::vector<Channel> random_channels(std::mt19937_64& rng, int count, int window) {
  std::vector<int> all(kChannels);
  for (int c = 0; c < kChannels; ++c) all[c] = c;
  std::shuffle(all.begin(), all.end(), rng);
  all.resize(count);
  std::sort(all.begin(), all.end());
  const int mode = static_cast<int>(rng() % 4);
  std::vector<Channel> channels;
  for (int c : all) {
    Channel channel;
    channel.channel = c;
    channel.saturated = rng() % 8 == 0;
    for (int i = 0; i < window; ++i) channel.samples.push_back(random_sample(rng, mode));
    channels.push_back(channel);
  }
  return channels;
}

// DIRECTED SUMS
// Taps 0 to W - 2 take samples of 16383 and tap W - 1 a sample of 1, so any sum within reach
// is made exactly by the coefficients of one set
struct Target {
  int64_t sum_a;
  int64_t sum_f;
  bool saturated;
};

bool craft(int64_t target, int window, std::array<int, kTaps>& taps) {
  taps.fill(0);
  int64_t rest = target;
  for (int i = 0; i < window - 1; ++i) {
    const int64_t coefficient = std::clamp<int64_t>(rest / kSampleMax, kCoefMin, kCoefMax);
    taps[i] = static_cast<int>(coefficient);
    rest -= coefficient * kSampleMax;
  }
  if (rest < kCoefMin || rest > kCoefMax) return false;
  taps[window - 1] = static_cast<int>(rest);
  return true;
}

// Up to four targets in a frame, one set each, every channel of the frame on one of them
void directed_frame(Bench& bench, const std::vector<Target>& targets, int window, int time_min) {
  Config& config = bench.config;
  config.time_min = time_min;
  for (size_t t = 0; t < targets.size(); ++t) {
    if (!craft(targets[t].sum_a, window, config.a[t]) || !craft(targets[t].sum_f, window, config.b[t])) {
      std::printf("directed target %lld %lld out of reach at W = %d\n", static_cast<long long>(targets[t].sum_a),
                  static_cast<long long>(targets[t].sum_f), window);
      ++bench.errors;
      return;
    }
  }
  std::vector<Channel> channels;
  for (int c = 0; c < kChannels; ++c) {
    const size_t t = c % targets.size();
    config.set[c] = static_cast<int>(t);
    Channel channel;
    channel.channel = c;
    channel.saturated = targets[t].saturated;
    for (int i = 0; i < window; ++i) channel.samples.push_back(i == window - 1 ? 1 : kSampleMax);
    channels.push_back(channel);
  }
  bench.apply_config();
  bench.frame(channels, 0, 100, true);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench(context.get());
  std::mt19937_64& rng = bench.rng();
  bench.reset();

  // WORKED EXAMPLE
  // Set 0 of the example in the specification, channel 1 with samples 1000 and 1200
  {
    Config& config = bench.config;
    config = Config{};
    config.a[0][0] = -4096;
    config.a[0][1] = 4096;
    config.b[0][0] = -2048;
    config.b[0][1] = 2048;
    bench.apply_config();
    std::vector<Channel> channels = {{1, false, {1000, 1200}}};
    if (reference_record(config, channels[0]) != 0x00C80200u) {
      std::printf("reference: worked example gives %08x, expected 00c80200\n",
                  reference_record(config, channels[0]));
      ++bench.errors;
    }
    bench.frame(channels, 0, 100, true);
  }

  // DIRECTED CORNERS
  const int64_t reach = 7 * int64_t{kSampleMax} * kCoefMax + kCoefMax;
  const int64_t energy_top = 131071 * int64_t{1024} - 512;  // E = 131071
  const int64_t energy_bottom = -131072 * int64_t{1024} - 512;  // E = -131072
  const std::vector<std::pair<std::vector<Target>, int>> corners = {
    {{{-1000000, 5, false}, {0, 0, false}, {-1, -1, false}, {-reach, reach, false}}, 8},
    {{{512, 0, false}, {511, 100, false}, {-512, 7, false}, {-513, 7, false}}, 4},
    {{{1535, 3, false}, {1536, 3, false}, {512, 1, false}, {512, -1, false}}, 2},
    {{{512, 4095, false}, {512, 4094, false}, {512, -4095, false}, {512, -4097, false}}, 3},
    {{{512, -4093, false}, {512, 8190, false}, {512, reach, false}, {512, -reach, false}}, 8},
    {{{energy_top, 1, false}, {energy_top + 1024, 1, false}, {energy_bottom, 1, false},
      {energy_bottom - 1, 1, false}}, 2},
    {{{reach, reach, false}, {reach, -reach, false}, {-reach, -reach, false}, {100000, 2000, true}}, 8},
    {{{819200, 409600, true}, {819200, 409600, false}, {1 << 30, (int64_t{1} << 30) + 7, false},
      {(int64_t{1} << 31) + 5, -(int64_t{1} << 31) - 3, false}}, 7},
  };
  for (const auto& [targets, window] : corners) {
    directed_frame(bench, targets, window, 1);
  }
  for (int window = 1; window <= kTaps; ++window) {
    directed_frame(bench, {{512, 256, false}, {12345, -6789, false}}, window, 0);
  }

  // Energy just under and at OF_TIME_MIN
  for (int k = 0; k < 40; ++k) {
    const int time_min = k < 4 ? std::array<int, 4>{0, 1, 2, kTimeMinMax}[k]
                               : 1 + static_cast<int>(rng() % kTimeMinMax);
    const int64_t at = int64_t{time_min} * 1024 - 512;
    directed_frame(bench, {{at, 1000, false}, {at - 1, 1000, false}, {at + 1023, -1000, false},
                           {at - 1025, 5, false}}, 2 + static_cast<int>(rng() % 7), time_min);
  }

  // W = 1 for every channel, two records a cycle
  for (int k = 0; k < 20; ++k) {
    random_config(bench.config, rng);
    bench.apply_config();
    bench.frame(random_channels(rng, kChannels, 1), 0, k % 2 ? 100 : 30, k % 3 != 0);
  }

  // RANDOM FRAMES
  for (int frame = 0; frame < kRandomFrames && bench.errors <= 20; ++frame) {
    if (frame % 10 == 0) {
      random_config(bench.config, rng);
      bench.apply_config();
    }
    int count = static_cast<int>(rng() % (kChannels + 1));
    if (rng() % 8 == 0) count = rng() % 2 ? kChannels : 0;
    const int window = 1 + static_cast<int>(rng() % kTaps);
    const int rate_mode = static_cast<int>(rng() % 4);
    const int pop_percent = std::array<int, 4>{100, 50, 10, 90}[rng() % 4];
    bench.frame(random_channels(rng, count, window), rate_mode, pop_percent, rng() % 4 != 0);
  }

  bench.finish();
  std::printf("%s optimal_filter: %d channels, %ld records, %ld cycles, %d errors\n",
              bench.errors ? "FAIL" : "PASS", kChannels, bench.records_checked, bench.cycles, bench.errors);
  return bench.errors ? EXIT_FAILURE : EXIT_SUCCESS;
}
