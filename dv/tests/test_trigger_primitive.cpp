#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::Failure;
using dky::Params;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

// REGISTERS AND LIMITS
constexpr uint32_t TP_CTRL = 0x00C0, TP_THRESHOLD = 0x00C4;
constexpr uint32_t TP_ENABLE = 1;
constexpr uint32_t CH_MASK = 1, CH_TP_ENABLE = 4;
constexpr int THRESHOLD_RESET = 4;
constexpr int FULL_SCALE = 16383;
// Start to first live crossing when the slot's own over bit stays clear. From reset the
// pedestal is 0 until the load, so the seven crossings after it are over threshold and skip
// their updates.
constexpr int ACQUIRING_CROSSINGS = 72;
constexpr int ACQUIRING_FROM_RESET = ACQUIRING_CROSSINGS + 7;
constexpr int ORBIT = 64;

int num_towers(const Params& params) { return (params.channels + 3) / 4; }
int tp_words(const Params& params) { return (7 * num_towers(params) + 31) / 32; }
int slot_of_channel(const Params& params, int channel) { return channel / params.lanes(); }
std::string text(int64_t value) { return std::to_string(value); }

// TOWER CODE AND FRAME
int tower_code(uint32_t value) {
  if (value < 8) return int(value);
  const int n = 31 - __builtin_clz(value);
  return 8 * (n - 2) + int((value >> (n - 3)) & 7);
}

uint8_t crc8(const std::vector<uint8_t>& bytes) {
  uint8_t crc = 0xFF;
  for (uint8_t byte : bytes) {
    crc ^= byte;
    for (int i = 0; i < 8; i++) crc = uint8_t(crc & 0x80 ? (crc << 1) ^ 0x07 : crc << 1);
  }
  return crc;
}

std::vector<uint32_t> encode(const Params& params, uint32_t bcid, bool lost, const std::vector<int>& codes) {
  const int words = tp_words(params);
  std::vector<uint32_t> frame(size_t(words + 1), 0);
  bool marked = false;
  for (size_t j = 0; j < codes.size(); j++) {
    marked = marked || codes[j] == 127;
    for (int b = 0; b < 7; b++) {
      if (!(codes[j] >> (6 - b) & 1)) continue;
      const size_t bit = 7 * j + size_t(b);
      frame[1 + bit / 32] |= 1u << (31 - bit % 32);
    }
  }
  const uint32_t header = 0xB5u << 24 | (bcid & 0xFFF) << 12 | uint32_t(marked) << 11 | uint32_t(lost) << 10;
  std::vector<uint8_t> bytes = {uint8_t(header >> 24), uint8_t(header >> 16), uint8_t(header >> 8)};
  for (int w = 1; w <= words; w++)
    for (int shift = 24; shift >= 0; shift -= 8) bytes.push_back(uint8_t(frame[size_t(w)] >> shift));
  frame[0] = header | crc8(bytes);
  return frame;
}

// EXPECTED FRAMES
// Settings as active per crossing, kept by the test from its own commits
struct Settings {
  bool enable = true;
  int shift = 0, threshold = THRESHOLD_RESET, sat_level = FULL_SCALE;
  std::vector<bool> tp_enable, mask;
};

class TpCheck {
 public:
  explicit TpCheck(Bench& bench) : bench_(bench), params_(bench.params) { restart(true); }

  // After a reset, with ENABLE as the test will commit it before the first strobe
  void restart(bool enable) {
    Settings initial;
    initial.enable = enable;
    initial.tp_enable.assign(size_t(params_.channels), true);
    initial.mask.assign(size_t(params_.channels), false);
    settings_.clear();
    settings_[-1000] = initial;
    acquiring_.assign(size_t(params_.channels), {});
    kept_slots_.clear();
    lost_.clear();
  }

  int base(int channel) const { return 300 + 5 * channel; }

  Settings& change(int64_t from) {
    Settings copy = at(from);
    return settings_[from] = copy;
  }

  const Settings& at(int64_t crossing) const { return std::prev(settings_.upper_bound(crossing))->second; }

  // One sample counts above the channel's baseline, or the full-scale sample
  void pulse(int channel, int64_t crossing, int counts) {
    review::expect_undrawn(bench_, crossing, "pulse on channel " + text(channel));
    bench_.adc.forced[{channel, crossing}] = uint16_t(std::clamp(base(channel) + counts, 0, FULL_SCALE));
  }
  void saturate(int channel, int64_t crossing) { pulse(channel, crossing, FULL_SCALE - base(channel)); }

  void acquiring(int channel, int64_t from, int64_t to) { acquiring_[size_t(channel)].push_back({from, to}); }
  void leave_off(int64_t crossing, int length = ACQUIRING_CROSSINGS) {
    for (int c = 0; c < params_.channels; c++) acquiring(c, crossing, crossing + length - 1);
  }

  // Slots above last_slot of the crossing give nothing, as after a realignment
  void cut(int64_t crossing, int last_slot, bool lost) {
    kept_slots_[crossing] = last_slot;
    if (lost) lost_.insert(crossing);
  }

  int64_t first_from(uint64_t cycle) const {
    int64_t t = bench_.captured() + 1;
    while (t > 0 && bench_.model.crossings[size_t(t - 1)].capture_cycle >= cycle) t--;
    return t;
  }

  // First crossing of a RUN_MODE write made now, at a phase of the period
  int64_t set_mode(int mode, int phase = 2) {
    bench_.wait_phase(phase);
    bench_.write(reg::RUN_MODE, uint32_t(mode));
    return first_from(bench_.model.writes.back().cycle);
  }

  int mode(int64_t crossing) const {
    const uint64_t capture = bench_.model.crossings[size_t(crossing)].capture_cycle;
    int mode = dky::MODE_OFF;
    for (const dky::ApbWrite& write : bench_.model.writes) {
      if (write.cycle > capture) break;
      if ((write.address & 0xFFFC) == reg::RUN_MODE && (write.strobe & 1) && (write.data & 3) != 3)
        mode = int(write.data & 3);
    }
    return mode;
  }

  bool active(int64_t crossing) const { return mode(crossing) == dky::MODE_RUN && at(crossing - 1).enable; }

  bool is_acquiring(int channel, int64_t crossing) const {
    for (const auto& [from, to] : acquiring_[size_t(channel)])
      if (crossing >= from && crossing <= to) return true;
    return false;
  }

  std::vector<int> codes(int64_t crossing) const {
    const Settings& s = at(crossing);
    const auto& samples = bench_.model.crossings[size_t(crossing)].samples;
    const auto cut = kept_slots_.find(crossing);
    std::vector<int> result;
    for (int j = 0; j < num_towers(params_); j++) {
      uint32_t sum = 0;
      bool marked = false;
      for (int c = 4 * j; c < 4 * j + 4 && c < params_.channels; c++) {
        if (s.mask[size_t(c)] || !s.tp_enable[size_t(c)] || is_acquiring(c, crossing)) continue;
        if (cut != kept_slots_.end() && slot_of_channel(params_, c) > cut->second) continue;
        const int x = samples[size_t(c)];
        const int d = x - base(c);
        if (d >= s.threshold) sum += uint32_t(d);
        marked = marked || x >= s.sat_level;
      }
      result.push_back(marked ? 127 : tower_code(sum >> s.shift));
    }
    return result;
  }

  std::vector<uint32_t> frame(int64_t crossing) const {
    if (!active(crossing)) return {};
    return encode(params_, uint32_t(crossing % bench_.orbit_length), lost_.count(crossing) > 0, codes(crossing));
  }

  // Period P(k), first and last cycle
  std::pair<uint64_t, uint64_t> period(int64_t k) const {
    const auto& crossings = bench_.model.crossings;
    if (k + 1 > bench_.captured()) throw Failure("period " + text(k) + " checked before it ended");
    return {crossings[size_t(k)].capture_cycle + 1, crossings[size_t(k + 1)].capture_cycle};
  }

  std::map<uint64_t, dky::TpWord> seen() const {
    std::map<uint64_t, dky::TpWord> words;
    for (const dky::TpWord& word : bench_.tp_words()) words[word.cycle] = word;
    return words;
  }

  int words_in(int64_t k) const {
    const auto [first, last] = period(k);
    int count = 0;
    for (const auto& [cycle, word] : seen()) count += cycle >= first && cycle <= last;
    return count;
  }

  // Every cycle of the periods that carry the frames of crossings from to to
  void check(int64_t from, int64_t to, const std::string& what) {
    const auto words = seen();
    for (int64_t t = std::max<int64_t>(from, 0); t <= to; t++) {
      const std::vector<uint32_t> want = frame(t);
      const auto [first, last] = period(t + 3);
      const size_t sent = std::min(want.size(), size_t(last - first + 1));
      bool good = true;
      for (uint64_t cycle = first; cycle <= last && good; cycle++) {
        const size_t i = size_t(cycle - first);
        const auto found = words.find(cycle);
        const std::string where = what + ": crossing " + text(t) + ", word " + text(int64_t(i)) + ", cycle " +
                                  text(int64_t(cycle));
        if (i >= sent) {
          if (found != words.end()) bench_.error(where + ": " + review::hex(found->second.data) + " sent, none due");
          good = found == words.end();
        } else if (found == words.end()) {
          bench_.error(where + ": nothing sent, expected " + review::hex(want[i]));
          good = false;
        } else if (found->second.data != want[i] || found->second.first != (i == 0)) {
          bench_.error(where + ": seen " + review::hex(found->second.data) + " first " + text(found->second.first) +
                       ", expected " + review::hex(want[i]) + " first " + text(i == 0));
          good = false;
        }
      }
      if (good && !want.empty()) frames++;
      if (good && want.empty()) silent++;
      if (!good) {
        std::string line = what + ": crossing " + text(t) + " expected";
        for (uint32_t word : want) line += " " + review::hex(word);
        line += ", seen";
        for (uint64_t cycle = first; cycle <= last; cycle++) {
          const auto found = words.find(cycle);
          if (found != words.end()) line += " " + review::hex(found->second.data);
        }
        std::printf("%s\n", line.c_str());
      }
    }
  }

  void expect_models_frames() {
    dky::check_against_model(bench_);
    bench_.check_trigger_primitives();
    const uint64_t checked = bench_.tp_frames_checked();
    std::printf("trigger primitives: %d frames and %d silent periods checked by the test, %llu frames by the model\n",
                frames, silent, (unsigned long long)checked);
    if (checked == 0) bench_.error("no trigger-primitive frame was checked against the model");
    if (frames == 0) bench_.error("no trigger-primitive frame was checked by the test");
  }

  int frames = 0, silent = 0;

 private:
  Bench& bench_;
  const Params& params_;
  std::map<int64_t, Settings> settings_;
  std::vector<std::vector<std::pair<int64_t, int64_t>>> acquiring_;
  std::map<int64_t, int> kept_slots_;
  std::set<int64_t> lost_;
};

// SETUP
// Pass-through filter and still baselines, so d is the pulse height exactly. A threshold of
// one count gates the update around every pulse of two counts or more, which keeps the
// pedestal on the baseline.
void setup_tp(Bench& bench, uint32_t tp_ctrl) {
  review::still_samples(bench);
  bench.write(TP_CTRL, tp_ctrl);
  for (int c = 0; c < bench.params.channels; c++) bench.write(reg::channel(c, reg::CH_THRESHOLD), 1 | 0x50 << 16);
  RunSetup setup;
  setup.short_filter = false;
  setup.peak_only = false;
  setup.edges = false;
  setup.latency = 16;
  setup.orbit_length = ORBIT;
  dky::configure(bench, setup);
}

// Locked, pedestals acquired in PEDESTAL, then RUN
void start_run(Bench& bench, TpCheck& tp) {
  bench.reset();
  tp.restart(true);
  setup_tp(bench, TP_ENABLE);
  bench.start_strobes();
  tp.leave_off(tp.set_mode(dky::MODE_PEDESTAL), ACQUIRING_FROM_RESET);
  bench.run_crossings(90);
  tp.set_mode(dky::MODE_RUN);
  bench.run_crossings(2);
}

void finish(Bench& bench, TpCheck& tp) {
  tp.set_mode(dky::MODE_OFF);
  bench.run_crossings(12);
  tp.expect_models_frames();
}

// Commit with B at least lead crossings ahead, returning B
int64_t commit(Bench& bench, int lead = 6) {
  review::wait_commit(bench);
  return review::commit_ahead(bench, lead);
}

// A tower sum spread over the channels of the tower, each part under saturation
void tower_sum(TpCheck& tp, const Params& params, int tower, int64_t crossing, int sum, int rotate) {
  const int channels = std::min(4, params.channels - 4 * tower);
  if (sum < 12000) {
    tp.pulse(4 * tower + rotate % channels, crossing, sum);
    return;
  }
  for (int i = 0; i < channels; i++) tp.pulse(4 * tower + i, crossing, sum / channels + (i < sum % channels));
}

// Sums 2^k - 1 and 2^k over every exponent boundary, seen through SHIFT
std::vector<int> boundary_sums(int shift) {
  std::vector<int> sums;
  for (int k = 3; k + shift <= 15; k++) {
    sums.push_back((1 << (k + shift)) - 1);
    sums.push_back(1 << (k + shift));
  }
  sums.push_back(60000);
  return sums;
}

// Lays the sums on the towers of successive crossings from the first, returns the last crossing
int64_t lay_sums(Bench& bench, TpCheck& tp, int64_t first, const std::vector<int>& sums) {
  const int towers = num_towers(bench.params);
  int64_t t = first;
  for (size_t i = 0; i < sums.size(); i++) {
    t = first + int64_t(i) / towers;
    tower_sum(tp, bench.params, int(i) % towers, t, sums[i], int(i));
  }
  return t;
}

// Random sums on every tower for a few crossings
int64_t random_sums(Bench& bench, TpCheck& tp, int64_t first, int crossings) {
  for (int64_t t = first; t < first + crossings; t++)
    for (int j = 0; j < num_towers(bench.params); j++) tower_sum(tp, bench.params, j, t, bench.random.range(2, 60000), j);
  return first + crossings - 1;
}

}  // namespace

// CLUSTERS OVER THE TOWER MAP
// Seeds with shares on their map neighbours, and on the towers whose channels lie in two slots
// a fixed pattern per channel, the whole tower in one crossing and each slot's part alone in
// the next two.
DKY_TEST(tp_clusters) {
  bench.budget = 150000;
  const Params& params = bench.params;
  TpCheck tp(bench);
  start_run(bench, tp);

  std::vector<int> split;
  for (int j = 0; j < num_towers(params); j++)
    if (slot_of_channel(params, 4 * j) != slot_of_channel(params, std::min(4 * j + 3, params.channels - 1)))
      split.push_back(j);
  std::printf("towers across two slots:");
  for (int j : split) std::printf(" %d", j);
  std::printf("\n");
  if (params.channels == 100 && split.empty()) bench.error("no tower across two slots in the 100-channel build");

  const int64_t first = bench.captured() + 3, crossings = 150;
  std::map<std::pair<int, int64_t>, int> counts;
  for (int64_t t = first; t < first + crossings; t++) {
    const int seeds = bench.random.range(1, std::max(1, num_towers(params) / 4));
    for (int i = 0; i < seeds; i++) {
      const int seed = bench.random.range(0, params.channels - 1);
      const int amplitude = bench.random.range(20, 4000);
      counts[{seed, t}] += amplitude;
      for (int neighbor : bench.map.physics_neighbors[size_t(seed)])
        counts[{neighbor, t}] += std::max(2, amplitude * bench.random.range(1, 40) / 100);
    }
    const int64_t step = t - first;
    if (step % 6 < 3 && !split.empty()) {
      const int j = split[size_t(step / 6) % split.size()];
      const int boundary = slot_of_channel(params, 4 * j);
      for (int c = 4 * j; c < 4 * j + 4 && c < params.channels; c++) {
        const bool low = slot_of_channel(params, c) == boundary;
        if (step % 6 == 0 || (step % 6 == 1) == low) counts[{c, t}] += 100 << (c - 4 * j);
      }
    }
  }
  for (const auto& [key, value] : counts) tp.pulse(key.first, key.second, std::min(value, 15000));

  review::run_to(bench, first + crossings + 4);
  tp.check(first - 4, first + crossings, "clusters");
  finish(bench, tp);
}

// TOWER CODES
// Channel values at and around TP_THRESHOLD, tower sums at both sides of every exponent
// boundary with SHIFT 0 and 3, saturated channels that must and must not mark their tower, a
// full-scale shadow replay, and a saturation level below the threshold.
DKY_TEST(tp_codes) {
  bench.budget = 250000;
  const Params& params = bench.params;
  const int towers = num_towers(params);
  TpCheck tp(bench);
  start_run(bench, tp);

  // Threshold 4 and sums at SHIFT 0
  int64_t t = bench.captured() + 3;
  const int64_t first = t;
  const int around[][4] = {{3, 0, 0, 0}, {4, 0, 0, 0}, {5, 0, 0, 0}, {3, 4, 0, 0},
                           {3, 3, 3, 3}, {2, 9, 0, 0}, {4, 4, 4, 4}, {5, 3, 2, 7}};
  for (int j = 0; j < 8; j++)
    for (int i = 0; i < 4; i++)
      if (around[j][i]) tp.pulse(4 * j + i, t, around[j][i]);
  t++;
  t = lay_sums(bench, tp, t, boundary_sums(0)) + 1;
  t = random_sums(bench, tp, t, 4);
  review::run_to(bench, t + 4);
  tp.check(first - 2, t, "threshold 4, SHIFT 0");

  // SHIFT 3
  bench.write(TP_CTRL, TP_ENABLE | 3 << 4);
  int64_t b = commit(bench);
  tp.change(b).shift = 3;
  t = lay_sums(bench, tp, b, boundary_sums(3));
  std::vector<int> truncated;
  for (int k = 0; k < 8; k++) truncated.push_back((k << 3) + 7);
  t = lay_sums(bench, tp, t + 1, truncated);
  t = random_sums(bench, tp, t + 1, 3);
  tp.pulse(0, b - 1, 40);
  review::run_to(bench, t + 4);
  tp.check(b - 3, t, "SHIFT 3");

  // Threshold 100; a masked channel stuck at full scale, a full-scale channel with TP_ENABLE
  // clear and one that marks; a shadow replay at full scale
  const int masked = 5, disabled = 10, marking = 15, replay_bcid = 10;
  bench.write(TP_CTRL, TP_ENABLE);
  bench.write(TP_THRESHOLD, 100);
  bench.write(reg::channel(masked, reg::CH_CTRL), CH_MASK | CH_TP_ENABLE);
  bench.write(reg::channel(disabled, reg::CH_CTRL), 0);
  bench.write(reg::ST_CTRL, 1 | replay_bcid << 4);
  for (int i = 0; i < 16; i++) bench.write(reg::ST_SHAPE + 4 * i, FULL_SCALE);
  b = commit(bench);
  Settings& hundred = tp.change(b);
  hundred.shift = 0;
  hundred.threshold = 100;
  hundred.mask[size_t(masked)] = true;
  hundred.tp_enable[size_t(disabled)] = false;
  for (int64_t s = b; s < b + 40; s++) {
    tp.saturate(masked, s);
    tp.saturate(disabled, s);
  }
  for (int64_t s = b - 2; s < b + 2; s++) {
    tp.pulse(0, s, 99);
    tp.pulse(4, s, 100);
    tp.pulse(8, s, 101);
    tp.pulse(12, s, 99);
    tp.pulse(13, s, 101);
  }
  tp.saturate(marking, b + 3);
  tp.pulse(12, b + 3, 150);
  tp.pulse(12, b + 4, 150);
  tp.pulse(marking, b + 5, 300);
  for (int64_t s = b + replay_bcid - 2; s < b + replay_bcid + 18; s += 3)
    for (int j = 3; j < towers; j++) tower_sum(tp, params, j, s, bench.random.range(2, 60000), j);
  review::run_to(bench, b + 44);
  tp.check(b - 3, b + 40, "threshold 100 and full-scale channels");

  // Threshold 0, where a sample under the pedestal still gives nothing
  bench.write(TP_THRESHOLD, 0);
  b = commit(bench);
  tp.change(b).threshold = 0;
  tp.pulse(0, b, -5);
  tp.pulse(1, b, 6);
  tp.pulse(4, b, 2);
  tp.pulse(8, b + 1, -3);
  tp.pulse(9, b + 1, 3);
  review::run_to(bench, b + 6);
  tp.check(b - 2, b + 2, "threshold 0");

  // Saturation level under the threshold
  bench.write(reg::SAT_LEVEL, 2000);
  bench.write(TP_THRESHOLD, 4000);
  b = commit(bench);
  Settings& low = tp.change(b);
  low.sat_level = 2000;
  low.threshold = 4000;
  tp.pulse(0, b + 1, 2000 - tp.base(0));
  tp.pulse(4, b + 1, 1999 - tp.base(4));
  tp.pulse(8, b + 2, 2500 - tp.base(8));
  review::run_to(bench, b + 7);
  tp.check(b - 2, b + 3, "saturation level under the threshold");

  finish(bench, tp);
}

// COMMITS WHILE RUNNING
// Each setting committed for crossing B, with pulses on every channel from B - 2 to B + 1
// whose tower codes differ between the old and the new setting.
DKY_TEST(tp_commit) {
  bench.budget = 200000;
  const Params& params = bench.params;
  TpCheck tp(bench);
  start_run(bench, tp);

  auto pulses = [&](int64_t b) {
    for (int64_t t = b - 2; t <= b + 1; t++) {
      const int k = int(t - b);
      for (int c = 0; c < params.channels; c++) tp.pulse(c, t, c % 2 ? 80 + 10 * k : 30 + 5 * k);
    }
  };
  auto around = [&](int64_t b, const std::string& what) {
    review::run_to(bench, b + 6);
    tp.check(b - 4, b + 2, what);
  };

  bench.write(TP_CTRL, 0);
  int64_t b = commit(bench);
  tp.change(b).enable = false;
  pulses(b);
  around(b, "ENABLE cleared");
  if (tp.words_in(b + 3) == 0 || tp.words_in(b + 4) != 0)
    bench.error("ENABLE cleared for B: the frame of B must be sent and that of B + 1 not");

  bench.write(TP_CTRL, TP_ENABLE);
  b = commit(bench);
  tp.change(b).enable = true;
  pulses(b);
  around(b, "ENABLE set");
  if (tp.words_in(b + 3) != 0 || tp.words_in(b + 4) == 0)
    bench.error("ENABLE set for B: the frame of B + 1 must be the first sent");

  bench.write(TP_CTRL, TP_ENABLE | 2 << 4);
  b = commit(bench);
  tp.change(b).shift = 2;
  pulses(b);
  around(b, "SHIFT 2");

  bench.write(TP_THRESHOLD, 50);
  b = commit(bench);
  tp.change(b).threshold = 50;
  pulses(b);
  around(b, "threshold 50");

  for (int c = 0; c < params.channels; c++)
    if (c % 4 < 2) bench.write(reg::channel(c, reg::CH_CTRL), 0);
  b = commit(bench);
  Settings& off = tp.change(b);
  for (int c = 0; c < params.channels; c++) off.tp_enable[size_t(c)] = c % 4 >= 2;
  pulses(b);
  around(b, "CH_CTRL.TP_ENABLE cleared");

  for (int c = 0; c < params.channels; c++)
    if (c % 4 < 2) bench.write(reg::channel(c, reg::CH_CTRL), CH_TP_ENABLE);
  b = commit(bench);
  Settings& on = tp.change(b);
  for (int c = 0; c < params.channels; c++) on.tp_enable[size_t(c)] = true;
  pulses(b);
  around(b, "CH_CTRL.TP_ENABLE set");

  // All four at once, back to the reset values
  bench.write(TP_CTRL, 0);
  bench.write(TP_THRESHOLD, THRESHOLD_RESET);
  for (int c = 0; c < params.channels; c++)
    if (c % 4 == 3) bench.write(reg::channel(c, reg::CH_CTRL), 0);
  b = commit(bench);
  Settings& all = tp.change(b);
  all.enable = false;
  all.shift = 0;
  all.threshold = THRESHOLD_RESET;
  for (int c = 0; c < params.channels; c++) all.tp_enable[size_t(c)] = c % 4 != 3;
  pulses(b);
  around(b, "all settings");

  finish(bench, tp);
}

// RUN-MODE AND ENABLE CHANGES
// Pauses in PEDESTAL of one, two and eight crossings and through OFF, each written at another
// phase of the frame in flight, then ENABLE off and on twice.
DKY_TEST(tp_modes) {
  bench.budget = 200000;
  const Params& params = bench.params;
  TpCheck tp(bench);
  start_run(bench, tp);

  auto pulses = [&](int64_t from, int64_t to) {
    for (int64_t t = from; t <= to; t++)
      for (int j = 0; j < num_towers(params); j++) tp.pulse(4 * j + int((t + j) % 4), t, 20 + 7 * int((t + j) % 9));
  };

  struct Pause {
    int mode, length, phase;
  };
  const Pause pauses[] = {{dky::MODE_PEDESTAL, 1, 3}, {dky::MODE_PEDESTAL, 2, 0}, {dky::MODE_PEDESTAL, 8, 6},
                          {dky::MODE_OFF, 1, 5},      {dky::MODE_OFF, 5, 1}};
  for (const Pause& pause : pauses) {
    const bool off = pause.mode == dky::MODE_OFF;
    const std::string what = std::string(off ? "OFF" : "PEDESTAL") + " for " + text(pause.length) + " crossings";
    pulses(bench.captured() + 2, bench.captured() + 3);
    bench.run_crossings(2);
    const int64_t m = tp.set_mode(pause.mode, pause.phase);

    // Leaving OFF primes the filter with the sample of r, which must be the baseline
    pulses(m + 1, off ? m + pause.length - 1 : m + pause.length + 4);
    review::run_to(bench, m + pause.length - 1);
    const int64_t r = tp.set_mode(dky::MODE_RUN, (pause.phase + 4) % 9);
    if (r != m + pause.length) bench.error(what + ": RUN again at crossing " + text(r) + ", aimed at " + text(m + pause.length));
    if (off) {
      tp.leave_off(r);
      for (int j = 0; j < num_towers(params); j++) {
        tp.pulse(4 * j, r + 2, 50);
        tp.acquiring(4 * j, r + ACQUIRING_CROSSINGS, r + ACQUIRING_CROSSINGS);
      }
    }
    review::run_to(bench, r + 8);
    tp.check(m - 5, r + 4, what);
    for (int64_t k = m; k < m + 3; k++)
      if (tp.words_in(k) != tp_words(params) + 1)
        bench.error(what + ": the frame of crossing " + text(k - 3) + " is not sent whole");
    for (int64_t k = m + 3; k < r + 3; k++)
      if (tp.words_in(k) != 0) bench.error(what + ": words sent in period " + text(k) + " for an inactive crossing");
    if (off) {
      review::run_to(bench, r + ACQUIRING_CROSSINGS - 6);
      pulses(r + ACQUIRING_CROSSINGS - 3, r + ACQUIRING_CROSSINGS + 3);
      review::run_to(bench, r + ACQUIRING_CROSSINGS + 8);
      tp.check(r + 5, r + ACQUIRING_CROSSINGS + 4, what + ", acquisition after it");
    }
  }

  for (int round = 0; round < 2; round++) {
    bench.write(TP_CTRL, 0);
    const int64_t off = commit(bench, 3 + round);
    tp.change(off).enable = false;
    pulses(off - 2, off + 2);
    bench.write(TP_CTRL, TP_ENABLE);
    const int64_t on = commit(bench, 3);
    tp.change(on).enable = true;
    pulses(on - 2, on + 2);
    review::run_to(bench, on + 6);
    tp.check(off - 4, on + 2, "ENABLE off and on, round " + text(round));
  }

  finish(bench, tp);
}

// REALIGNMENT IN MID-FRAME
// The strobe moves to phase p of P(n) for every p of 0 to 9, with pulses on every channel from
// n - 4 to n + 2.
DKY_TEST(tp_realign) {
  bench.budget = 200000;
  const Params& params = bench.params;
  TpCheck tp(bench);
  start_run(bench, tp);

  for (int phase = 0; phase <= 9; phase++) {
    const int64_t n = bench.captured() + 8;
    for (int64_t t = n - 4; t <= n + 2; t++)
      for (int c = 0; c < params.channels; c++) tp.pulse(c, t, 8 + int((7 * c + 13 * (t - n + 4)) % 50));
    review::run_to(bench, n - 3);
    if (bench.realign(phase) != n + 1) throw Failure("the realignment missed crossing " + text(n));
    tp.cut(n - 1, phase + 1, phase <= 8);
    tp.cut(n, -1, true);
    review::run_to(bench, n + 7);
    const std::string what = "realignment at phase " + text(phase);
    tp.check(n - 6, n + 3, what);
    const int sent = tp.words_in(n), due = std::min(phase, tp_words(params)) + 1;
    if (sent != due) bench.error(what + ": " + text(sent) + " words of the cut frame sent, expected " + text(due));
    std::printf("%s: the cut frame has %d words\n", what.c_str(), sent);
  }

  review::expect_register(bench, review::PHASE_REALIGNS, 10, "PHASE_REALIGNS");
  finish(bench, tp);
}

// RESET
// Resets in mid-frame, with the trigger-primitive ports watched in every cycle of reset and up
// to the first frame of the new lock, and an access to TP_CTRL in the first cycle after each.
DKY_TEST(tp_reset) {
  bench.budget = 200000;
  const Params& params = bench.params;
  TpCheck tp(bench);
  int busy_in_reset = 0;
  bool watching = false;
  uint64_t words_watched = 0, last_low = 0;

  // In reset and the two cycles of the synchronised release
  bench.cycle_hooks.push_back([&](Bench& b) {
    if (!b.top->rst_n) {
      b.top->eval();
      last_low = b.cycle;
    }
    const bool busy = b.top->tp_valid || b.top->tp_first || b.top->tp_data;
    if (!b.top->rst_n || b.cycle <= last_low + 2) {
      busy_in_reset += busy;
    } else if (watching && busy) {
      words_watched++;
    }
  });

  start_run(bench, tp);
  int64_t t = bench.captured() + 2;
  random_sums(bench, tp, t, 4);
  review::run_to(bench, t + 3);
  const int cut_phase = tp_words(params) / 2 + 1;
  bench.wait_phase(cut_phase);
  tp.check(t - 2, t - 1, "before the reset");
  const std::vector<uint32_t> partial = tp.frame(t);
  const uint64_t header = bench.model.crossings[size_t(t + 3)].capture_cycle + 1;
  const auto before = tp.seen();
  for (int i = 0; i < cut_phase; i++) {
    const auto found = before.find(header + uint64_t(i));
    if (found == before.end() || found->second.data != partial[size_t(i)])
      bench.error("word " + text(i) + " of the frame in flight at reset is not " + review::hex(partial[size_t(i)]));
  }

  // The frame in flight is abandoned at reset, and ENABLE is 0 after it
  bench.reset();
  const dky::ApbResult read = bench.read(TP_CTRL);
  if (read.error || read.data != 0) bench.error("TP_CTRL in the first cycle after reset reads " + review::hex(read.data));
  review::expect_register(bench, TP_THRESHOLD, THRESHOLD_RESET, "TP_THRESHOLD after reset");
  review::expect_register(bench, reg::channel(0, reg::CH_CTRL), CH_TP_ENABLE, "CH_CTRL after reset");
  watching = true;
  tp.restart(false);
  setup_tp(bench, 0);
  bench.start_strobes();
  tp.leave_off(tp.set_mode(dky::MODE_RUN), ACQUIRING_FROM_RESET);
  bench.run_crossings(20);
  if (words_watched) bench.error(text(int64_t(words_watched)) + " trigger-primitive words sent with ENABLE at its reset value");

  // A write of TP_CTRL in the first cycle after reset
  bench.reset();
  const dky::ApbResult write = bench.write(TP_CTRL, TP_ENABLE | 1 << 4);
  if (write.error) bench.error("TP_CTRL write in the first cycle after reset raised PSLVERR");
  review::expect_register(bench, TP_CTRL, TP_ENABLE | 1 << 4, "TP_CTRL written in the first cycle after reset");
  tp.restart(true);
  tp.change(-1000).shift = 1;
  setup_tp(bench, TP_ENABLE | 1 << 4);
  bench.start_strobes();
  tp.leave_off(tp.set_mode(dky::MODE_PEDESTAL), ACQUIRING_FROM_RESET);
  bench.run_crossings(20);
  if (words_watched) bench.error("trigger-primitive words sent before a TP-active crossing of the new lock");
  bench.run_crossings(70);
  tp.set_mode(dky::MODE_RUN);
  t = bench.captured() + 2;
  random_sums(bench, tp, t, 6);
  review::run_to(bench, t + 6);
  tp.check(t - 2, t + 2, "after the second reset");

  // Reset in the cycle of a header
  bench.wait_phase(0);
  bench.reset();
  watching = false;
  bench.cycle_hooks.clear();
  if (busy_in_reset) bench.error(text(busy_in_reset) + " cycles of reset with a trigger-primitive port not zero");

  // Frames again after a reset in mid-frame of the third lock
  tp.restart(true);
  start_run(bench, tp);
  t = bench.captured() + 2;
  random_sums(bench, tp, t, 4);
  review::run_to(bench, t + 8);
  tp.check(t - 2, t + 4, "third lock");
  finish(bench, tp);
}

// ACQUISITION
// RUN from OFF after reset and again after a pause in OFF, and an unmask while running. In
// each tower, a channel with pulses during the acquisition ends it one crossing later per pulse
// that its own over bit does not already skip, and the next two channels have pulses on the
// three crossings before and after the end.
DKY_TEST(tp_acquire) {
  bench.budget = 200000;
  const Params& params = bench.params;
  TpCheck tp(bench);
  bench.reset();
  tp.restart(true);
  setup_tp(bench, TP_ENABLE);
  bench.start_strobes();
  bench.run_crossings(4);

  auto leave = [&](int length, const std::string& what) {
    const int64_t c = tp.set_mode(dky::MODE_RUN);
    const int64_t live = c + length;
    tp.leave_off(c, length);
    std::printf("%s: RUN at crossing %lld, live from %lld\n", what.c_str(), (long long)c, (long long)live);
    for (int j = 0; j < num_towers(params); j++) {
      const int early = 4 * j, edge = 4 * j + 1, late = 4 * j + 2;
      tp.pulse(early, c + 40, 600);
      tp.pulse(early, c + 3, 500);
      tp.acquiring(early, live, live + (length == ACQUIRING_CROSSINGS));
      for (int64_t t = live - 3; t <= live + 3; t++) {
        tp.pulse(early, t, 40 + int(t - live));
        tp.pulse(edge, t, 200 + 10 * int(t - live));
        tp.pulse(late, t, 30);
      }
    }
    review::run_to(bench, live + 8);
    tp.check(c - 2, live + 4, what);
  };
  leave(ACQUIRING_FROM_RESET, "leaving OFF after reset");
  tp.set_mode(dky::MODE_OFF);
  bench.run_crossings(5);
  leave(ACQUIRING_CROSSINGS, "leaving OFF again");

  // Mask and unmask of the last channel of every tower
  for (int j = 0; j < num_towers(params); j++) bench.write(reg::channel(4 * j + 3, reg::CH_CTRL), CH_MASK | CH_TP_ENABLE);
  int64_t b = commit(bench);
  Settings& masked = tp.change(b);
  for (int j = 0; j < num_towers(params); j++) masked.mask[size_t(4 * j + 3)] = true;
  for (int j = 0; j < num_towers(params); j++) {
    tp.pulse(4 * j + 3, b - 1, 70);
    tp.pulse(4 * j + 3, b, 70);
  }
  review::wait_commit(bench);
  for (int j = 0; j < num_towers(params); j++) bench.write(reg::channel(4 * j + 3, reg::CH_CTRL), CH_TP_ENABLE);
  const int64_t u = commit(bench);
  Settings& unmasked = tp.change(u);
  for (int j = 0; j < num_towers(params); j++) {
    unmasked.mask[size_t(4 * j + 3)] = false;
    tp.acquiring(4 * j + 3, u, u + ACQUIRING_CROSSINGS - 1);
    for (int64_t t : {u - 1, u + 71, u + 72, u + 73}) {
      tp.pulse(4 * j + 3, t, 90 + int(t - u));
      tp.pulse(4 * j, t, 25);
    }
  }
  review::run_to(bench, u + 78);
  tp.check(b - 2, b + 2, "mask");
  tp.check(u - 3, u + 74, "unmask while running");
  finish(bench, tp);
}
