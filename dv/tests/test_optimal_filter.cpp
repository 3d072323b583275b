// Directed tests of the optimal-filter records, frame sections and direct registers.

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace dky {
namespace realign {
int64_t cut(Bench& bench, int phase);
void spike(Bench& bench, int channel, int64_t crossing, int counts);
}  // namespace realign
}  // namespace dky

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

// REGISTERS
using reg::OF_CTRL;
using reg::OF_TIME_MIN;
using reg::OF_COEF;
using reg::OF_SET;
constexpr uint32_t OF_ENABLE = 1, OF_RECORDS_ONLY = 2;
constexpr uint32_t STATUS_OF_BUSY = 1u << 9;
constexpr int TIME_MIN_RESET = 400;
constexpr int SAMPLE_TOP = 16382;  // largest sample below the reset SAT_LEVEL

uint32_t coef_address(int set, bool time, int i) { return time ? reg::of_coef_b(set, i) : reg::of_coef_a(set, i); }

// Set, tap and kind (b for the time) of a coefficient address
struct CoefSlot {
  int set, tap;
  bool time;
};

CoefSlot coef_slot(uint32_t address) {
  const uint32_t offset = address - OF_COEF;
  return {int(offset / 0x40), int(offset % 0x20 / 4), offset % 0x40 >= 0x20};
}
uint32_t window_value(int w, int offset, bool keep_all) { return uint32_t(w - 1) | uint32_t(offset) << 4 | uint32_t(keep_all) << 8; }
std::string text(int64_t value) { return std::to_string(value); }

// COEFFICIENT SETS
struct CoefSet {
  int a[8] = {}, b[8] = {};
};

int16_t raw(double value) { return int16_t(std::clamp(std::lround(value), -32768L, 32767L)); }

// Makes the sums of the first w coefficients 0, moving the largest one
void baseline_free(int* c, int w) {
  int sum = 0, largest = 0;
  for (int i = 0; i < w; i++) {
    sum += c[i];
    if (std::abs(c[i]) > std::abs(c[largest])) largest = i;
  }
  c[largest] = raw(c[largest] - sum);
  sum = 0;
  for (int i = 0; i < w; i++) sum += c[i];
  if (sum != 0) c[(largest + 1) % w] -= sum;
}

// Least-variance weights for white noise with the pedestal fitted: minimum norm under
// a.g = 1, a.g' = 0, a.1 = 0 (and b.g = 0, b.g' = -1, b.1 = 0), from the normal equations
CoefSet optimal_set(const std::vector<double>& g, const std::vector<double>& slope) {
  const int w = int(g.size());
  CoefSet set;
  if (w < 2) return set;
  if (w == 2) {
    const double step = g[1] - g[0];
    const double k = std::fabs(step) > 1e-6 ? 4096.0 / step : 4096.0;
    set.a[0] = raw(-k);
    set.a[1] = raw(k);
    set.b[0] = raw(k / 2);
    set.b[1] = raw(-k / 2);
    baseline_free(set.a, 2);
    baseline_free(set.b, 2);
    return set;
  }
  const std::vector<double> rows[3] = {g, slope, std::vector<double>(size_t(w), 1.0)};
  double m[3][3];
  for (int r = 0; r < 3; r++)
    for (int c = 0; c < 3; c++) {
      m[r][c] = 0;
      for (int i = 0; i < w; i++) m[r][c] += rows[r][size_t(i)] * rows[c][size_t(i)];
    }
  auto solve = [&](const double target[3], int* out) {
    double a[3][4];
    for (int r = 0; r < 3; r++) {
      for (int c = 0; c < 3; c++) a[r][c] = m[r][c];
      a[r][3] = target[r];
    }
    for (int p = 0; p < 3; p++) {
      int best = p;
      for (int r = p + 1; r < 3; r++)
        if (std::fabs(a[r][p]) > std::fabs(a[best][p])) best = r;
      for (int c = 0; c < 4; c++) std::swap(a[p][c], a[best][c]);
      if (std::fabs(a[p][p]) < 1e-12) throw dky::Failure("stimulus: singular constraints for an optimal set");
      for (int r = 0; r < 3; r++) {
        if (r == p) continue;
        const double f = a[r][p] / a[p][p];
        for (int c = 0; c < 4; c++) a[r][c] -= f * a[p][c];
      }
    }
    double lambda[3];
    for (int r = 0; r < 3; r++) lambda[r] = a[r][3] / a[r][r];
    for (int i = 0; i < w; i++) {
      double value = 0;
      for (int r = 0; r < 3; r++) value += lambda[r] * rows[r][size_t(i)];
      out[i] = raw(4096.0 * value);
    }
    baseline_free(out, w);
  };
  const double energy[3] = {1, 0, 0}, time[3] = {0, -1, 0};
  solve(energy, set.a);
  solve(time, set.b);
  return set;
}

// Window samples of a unit pulse whose peak is at t0, and their slope per crossing
void pulse_shape(const Bench& bench, int w, int off, std::vector<double>& g, std::vector<double>& slope) {
  g.clear();
  slope.clear();
  for (int i = 0; i < w; i++) {
    const int64_t age = i - off + 1;
    g.push_back(bench.adc.shape(age));
    slope.push_back((bench.adc.shape(age + 1) - bench.adc.shape(age - 1)) / 2);
  }
}

CoefSet random_set(dky::Random& random, int w, bool free_of_baseline, int limit) {
  CoefSet set;
  for (int i = 0; i < 8; i++) {
    set.a[i] = random.range(-limit, limit);
    set.b[i] = random.range(-limit, limit);
  }
  if (free_of_baseline && w >= 2) {
    baseline_free(set.a, w);
    baseline_free(set.b, w);
  }
  return set;
}

// Extreme raw values, the most negative among them
CoefSet extreme_set(dky::Random& random) {
  const int values[] = {-32768, 32767, -32767, 1, -1, 0, 4096, -4096};
  CoefSet set;
  for (int i = 0; i < 8; i++) {
    set.a[i] = values[random.range(0, 7)];
    set.b[i] = values[random.range(0, 7)];
  }
  return set;
}

// RECORDS BY THE SPECIFICATION
struct Record {
  int64_t sum_a = 0, sum_f = 0;
  int energy = 0, tau = 0;
  bool invalid = true, saturated = false, energy_clamped = false, tau_clamped = false;
  uint32_t word() const {
    return (uint32_t(energy) & 0x3FFFF) << 14 | (uint32_t(tau) & 0xFFF) << 2 | uint32_t(invalid) << 1 | uint32_t(saturated);
  }
};

int64_t floor_div(int64_t n, int64_t d) { return n / d - ((n % d != 0) && ((n < 0) != (d < 0))); }

Record of_record(const CoefSet& set, const std::vector<uint16_t>& x, bool saturated, int time_min) {
  Record r;
  for (size_t i = 0; i < x.size(); i++) {
    r.sum_a += int64_t(set.a[i]) * x[i];
    r.sum_f += int64_t(set.b[i]) * x[i];
  }
  const int64_t e = floor_div(r.sum_a + 512, 1024);
  r.energy = int(std::clamp<int64_t>(e, -131072, 131071));
  r.energy_clamped = e != r.energy;
  r.saturated = saturated;
  r.invalid = saturated || r.energy < time_min || r.energy < 1;
  if (!r.invalid) {
    const int64_t q = (512 * std::llabs(r.sum_f) + r.sum_a) / (2 * r.sum_a);
    r.tau = r.sum_f >= 0 ? int(std::min<int64_t>(q, 2047)) : int(std::max<int64_t>(-q, -2048));
    r.tau_clamped = r.sum_f >= 0 ? q > 2047 : q > 2048;
  }
  return r;
}

std::string record_text(uint32_t word) {
  const int energy = int(word >> 14 ^ 0x20000) - 0x20000;
  const int tau = int((word >> 2 & 0xFFF) ^ 0x800) - 0x800;
  return review::hex(word) + " (E " + text(energy) + ", tau " + text(tau) + ", invalid " + text(word >> 1 & 1) +
         ", saturated " + text(word & 1) + ")";
}

// Sample vector x with sum(a x) = target, moving the samples of the given indices, the
// largest coefficient first. False when the target cannot be met.
bool solve(const int* c, std::vector<int>& x, int64_t target, std::vector<int> indices) {
  int64_t sum = 0;
  for (size_t i = 0; i < x.size(); i++) sum += int64_t(c[i]) * x[i];
  std::sort(indices.begin(), indices.end(), [&](int p, int q) { return std::abs(c[p]) > std::abs(c[q]); });
  for (int i : indices) {
    if (c[i] == 0) continue;
    const int64_t rest = target - sum;
    const int64_t step = std::clamp<int64_t>(std::llround(double(rest) / c[i]), -x[size_t(i)], SAMPLE_TOP - x[size_t(i)]);
    x[size_t(i)] += int(step);
    sum += step * c[i];
  }
  return sum == target;
}

// FRAME SECTIONS
struct Section {
  bool of = false, records_only = false;
  int n = 0, w = 0;
  std::vector<int> channels;
  std::vector<bool> saturated;
  std::vector<uint32_t> records;
  std::string error;
};

Section parse(const dky::Params& params, const std::vector<uint32_t>& words) {
  Section s;
  if (words.size() < 5) {
    s.error = "frame of " + text(int64_t(words.size())) + " words";
    return s;
  }
  const uint32_t h0 = words[0];
  s.n = int(h0 & 0xFF);
  s.w = int(h0 >> 16 & 0xF);
  s.of = h0 >> 8 & 1;
  s.records_only = h0 >> 9 & 1;
  if (h0 >> 10 & 3) s.error = "H0[11:10] not zero";
  if (s.records_only && !s.of) s.error = "H0[9] set without H0[8]";
  const size_t bitmap = 3, flags = bitmap + size_t(params.bitmap_words());
  if (words.size() < flags) {
    s.error = "frame shorter than its bitmap";
    return s;
  }
  for (int i = 0; i < params.bitmap_words(); i++)
    for (int j = 0; j < 32; j++)
      if (words[bitmap + size_t(i)] >> j & 1) s.channels.push_back(32 * i + j);
  if (int(s.channels.size()) != s.n) s.error = "bitmap holds " + text(int64_t(s.channels.size())) + " channels, H0 " + text(s.n);
  const size_t payload = flags + size_t((2 * s.n + 31) / 32);
  const size_t section = payload + (s.records_only ? 0 : size_t((14 * s.n * s.w + 31) / 32));
  const size_t length = section + (s.of ? size_t(s.n) : 0) + 2;
  if (words.size() != length) {
    s.error = text(int64_t(words.size())) + " words, expected " + text(int64_t(length)) + " from H0";
    return s;
  }
  for (int k = 0; k < s.n; k++) s.saturated.push_back(words[flags + size_t(2 * k / 32)] >> (31 - (2 * k) % 32) & 1);
  if (s.of) s.records.assign(words.begin() + long(section), words.begin() + long(section) + s.n);
  return s;
}

// The worked examples of the interface specification (Optimal filter, Frame sections)
void check_worked_example() {
  CoefSet set;
  set.a[0] = -4096;
  set.a[1] = 4096;
  set.b[0] = -2048;
  set.b[1] = 2048;
  const uint32_t records[2] = {of_record(set, {1000, 1200}, false, TIME_MIN_RESET).word(),
                               of_record(set, {16383, 900}, true, TIME_MIN_RESET).word()};
  dky::Params params;
  params.channels = 128;
  const std::vector<uint32_t> words = {0xDC122102, 0x00000005, 0x06400003, 0x00000082, 0, 0, 0, 0x20000000,
                                       0x0FA04B0F, 0xFFC38400, 0x00C80200, 0xC3850003, 0x000E0000, 0x22056AEE};
  const std::vector<uint32_t> only = {0xDC122302, 0x00000005, 0x06400003, 0x00000082, 0, 0, 0, 0x20000000,
                                      0x00C80200, 0xC3850003, 0x000C0000, 0xC09EDF9B};
  const Section with = parse(params, words), without = parse(params, only);
  const bool good = records[0] == 0x00C80200 && records[1] == 0xC3850003 && with.error.empty() && without.error.empty() &&
                    with.records == std::vector<uint32_t>({0x00C80200, 0xC3850003}) && without.records == with.records &&
                    with.saturated == std::vector<bool>({false, true}) && !with.records_only && without.records_only &&
                    dky::crc32(words, words.size() - 1) == words.back() && dky::crc32(only, only.size() - 1) == only.back();
  if (!good) throw dky::Failure("testbench: the worked example of the specification is not reproduced");
}

// DIRECT REGISTERS AS WRITTEN
struct OfState {
  CoefSet sets[4];
  std::vector<int> set_of;  // per physics channel
  int time_min = TIME_MIN_RESET;
};

struct Stats {
  int frames = 0, of_frames = 0, records_only = 0, truncated = 0, empty = 0, records = 0;
  int valid = 0, invalid = 0, saturated = 0, saturated_above_min = 0, negative = 0, zero = 0;
  int energy_clamped_high = 0, energy_clamped_low = 0, tau_high = 0, tau_low = 0, tau_at_min = 0;
  int below_min = 0, at_min = 0, smallest_divisor = 0;
  std::set<int> sets_used, windows;
  void print(const std::string& what) const {
    std::printf(
        "%s: %d frames, %d with OF (%d records-only, %d truncated, %d empty), %d records: %d valid, %d invalid, "
        "%d saturated (%d at or above OF_TIME_MIN), %d negative E, %d E = 0, E clamped %d high %d low, tau clamped "
        "%d high %d low, %d E one under OF_TIME_MIN, %d at it, %d with S_A = 512, sets %zu, windows %zu\n",
        what.c_str(), frames, of_frames, records_only, truncated, empty, records, valid, invalid, saturated,
        saturated_above_min, negative, zero, energy_clamped_high, energy_clamped_low, tau_high, tau_low, below_min, at_min,
        smallest_divisor, sets_used.size(), windows.size());
  }
};

class OfRun {
 public:
  explicit OfRun(Bench& bench) : bench_(bench) {
    check_worked_example();
    restart();
  }

  Bench& bench() { return bench_; }
  const OfState& state() const { return state_; }
  int latency = 24;

  // After a reset every register is at its reset value
  void restart() {
    state_ = OfState();
    state_.set_of.assign(size_t(bench_.params.channels), 0);
    history_.clear();
    history_.push_back({0, state_});
    pslverr_.clear();
    status_.clear();
    control_.clear();
    control_.push_back({INT64_MIN, 0});
    window_ = window_value(5, 2, false);
  }

  // A direct write, refused or not as the caller expects
  void direct(uint32_t address, uint32_t data, bool refused = false) {
    const dky::ApbResult result = bench_.write(address, data);
    seen(result.error);
    if (result.error != refused)
      bench_.error("write of " + review::hex(data) + " to " + review::hex(address) + (refused ? " taken" : " refused"));
    if (result.error) return;
    apply(address, data);
    history_.push_back({bench_.cycle - 1, state_});
  }

  // PSLVERR of the last recorded write, for the comparison with the model's refusals
  void seen(bool error) { pslverr_.push_back({bench_.model.writes.size() - 1, error}); }

  // STATUS read now, compared with the model at the check
  uint32_t status() {
    const uint32_t value = review::read(bench_, reg::STATUS);
    status_.push_back({bench_.cycle - 1, value});
    return value;
  }

  // STATUS read placed elsewhere
  void status_read(uint64_t last, uint32_t value) { status_.push_back({last, value}); }

  // A write made elsewhere and taken
  void taken(uint32_t address, uint32_t data) {
    apply(address, data);
    history_.push_back({bench_.cycle - 1, state_});
  }

  void write_set(int s, const CoefSet& set) {
    for (int i = 0; i < 8; i++) {
      direct(coef_address(s, false, i), uint32_t(set.a[i]) & 0xFFFF);
      direct(coef_address(s, true, i), uint32_t(set.b[i]) & 0xFFFF);
    }
  }

  void write_indices(const std::vector<int>& set_of) {
    const int channels = bench_.params.channels;
    for (int k = 0; k < (channels + 15) / 16; k++) {
      uint32_t word = 0;
      for (int j = 0; j < 16 && 16 * k + j < channels; j++) word |= uint32_t(set_of[size_t(16 * k + j)] & 3) << (2 * j);
      direct(OF_SET + 4 * uint32_t(k), word);
    }
  }

  void write_time_min(int value) { direct(OF_TIME_MIN, uint32_t(value)); }

  // Register value expected from the writes
  uint32_t expected(uint32_t address) const {
    if (address == OF_TIME_MIN) return uint32_t(state_.time_min);
    if (address >= OF_SET) {
      uint32_t word = 0;
      const int k = int(address - OF_SET) / 4;
      for (int j = 0; j < 16 && 16 * k + j < bench_.params.channels; j++) word |= uint32_t(state_.set_of[size_t(16 * k + j)]) << (2 * j);
      return word;
    }
    const CoefSlot slot = coef_slot(address);
    const CoefSet& set = state_.sets[slot.set];
    return uint32_t(slot.time ? set.b[slot.tap] : set.a[slot.tap]) & 0xFFFF;
  }

  // Staged OF_CTRL and WINDOW, taken from B on; before lock from the start
  void stage(uint32_t control, uint32_t window) {
    bench_.write(OF_CTRL, control);
    bench_.write(reg::WINDOW, window);
    pending_control_ = control;
    pending_window_ = window;
  }

  void staged_before_lock() {
    control_.push_back({INT64_MIN, pending_control_});
    window_ = pending_window_;
  }

  int64_t commit(uint32_t control, uint32_t window, int lead = 2) {
    stage(control, window);
    const int64_t b = review::commit_ahead(bench_, lead);
    control_.push_back({b, control});
    window_ = window;
    return b;
  }

  // Until the commit has completed, then until STATUS[9] reads 0
  void wait_idle(int crossings = 3000) {
    review::wait_commit(bench_);
    for (int i = 0; i < crossings; i++) {
      if (!(status() & STATUS_OF_BUSY)) return;
      bench_.run_crossings(1);
    }
    throw dky::Failure("STATUS[9] still 1 after " + text(crossings) + " crossings");
  }

  // Turns OF off, waits for the drain and writes the direct registers
  void rewrite(const CoefSet* sets, const std::vector<int>* set_of, int time_min = -1) {
    if (active_control(bench_.captured() + 1) & OF_ENABLE) commit(0, window_);
    wait_idle();
    if (sets)
      for (int s = 0; s < 4; s++) write_set(s, sets[s]);
    if (set_of) write_indices(*set_of);
    if (time_min >= 0) write_time_min(time_min);
  }

  uint32_t active_control(int64_t crossing) const {
    uint32_t value = 0;
    for (const auto& [from, control] : control_)
      if (from <= crossing) value = control;
    return value;
  }

  int window_w() const { return int(window_ & 7) + 1; }
  int window_off() const { return std::min(int(window_ >> 4 & 7), window_w() - 1); }

  // Forces the window samples of a channel for the L1A of crossing trigger
  void place(int64_t trigger, int channel, const std::vector<int>& x) {
    const int64_t first = trigger - latency - window_off();
    review::expect_undrawn(bench_, first, "window of channel " + text(channel));
    for (size_t i = 0; i < x.size(); i++) bench_.adc.forced[{channel, first + int64_t(i)}] = uint16_t(x[i]);
  }

  // A pulse peaking at t0 of the L1A of crossing trigger
  void pulse(int64_t trigger, int channel, double amplitude) {
    const int64_t start = trigger - latency - 1;
    review::expect_undrawn(bench_, start, "pulse on channel " + text(channel));
    bench_.adc.add_pulse(channel, start, amplitude);
  }

  // Earliest trigger whose window samples are still to be drawn
  int64_t next_trigger(int margin = 2) const { return bench_.captured() + 2 + latency + 7 + margin; }

  // Frames against the model, and every record against the specification
  Stats check(const std::string& what) {
    Stats stats = check_records(what, bench_.frames, true);
    stats.print(what);
    return stats;
  }

  Stats check_records(const std::string& what, const std::vector<dky::Frame>& frames, bool scoreboard) {
    if (scoreboard) dky::check_against_model(bench_);
    else {
      bench_.model.crossings.resize(size_t(bench_.captured() + 1));
      bench_.model.run();
    }
    const dky::Model& model = bench_.model;
    const dky::Params& params = bench_.params;
    Stats stats;
    int mismatches = 0;
    for (const auto& [index, error] : pslverr_) {
      if (index >= model.writes.size()) continue;
      const dky::ApbWrite& write = model.writes[index];
      if (model.refused(index) != error && ++mismatches <= 10)
        bench_.error(what + ": write of " + review::hex(write.data) + " to " + review::hex(write.address) +
                     " ending in cycle " + text(int64_t(write.cycle)) + (error ? " raised" : " did not raise") +
                     " PSLVERR, the model " + (model.refused(index) ? "refuses" : "takes") + " it");
    }
    for (const auto& [last, value] : status_) {
      const uint32_t want = model.read_value(reg::STATUS, last);
      if (value != want && ++mismatches <= 10)
        bench_.error(what + ": STATUS read ending in cycle " + text(int64_t(last)) + " gives " + review::hex(value) +
                     ", the model " + review::hex(want));
    }
    const size_t count = std::min(frames.size(), model.events.size());
    for (size_t f = 0; f < count; f++) {
      const dky::Frame& frame = frames[f];
      const dky::Event& want = model.events[f];
      const std::string name = what + ": frame " + text(int64_t(f)) + " (trigger " + text(want.trigger) + ")";
      stats.frames++;
      if (!scoreboard && frame.words != dky::encode_frame(params, want))
        bench_.error(name + ": words differ from the predicted frame");
      const Section s = parse(params, frame.words);
      if (!s.error.empty()) {
        bench_.error(name + ": " + s.error);
        continue;
      }
      const uint32_t control = active_control(want.trigger);
      const bool of = control & OF_ENABLE, records_only = of && (control & OF_RECORDS_ONLY);
      if (want.of_enable != of || want.records_only != records_only)
        bench_.error(name + ": the model has OF " + text(want.of_enable) + " records-only " + text(want.records_only) +
                     " for the trigger, the commits give " + text(of) + " and " + text(records_only));
      if (s.of != of || s.records_only != records_only) {
        bench_.error(name + ": H0[9:8] = " + text(int(s.records_only) * 2 + int(s.of)) + ", expected " +
                     text(int(records_only) * 2 + int(of)) + " from OF_CTRL active for the trigger");
        continue;
      }
      if (!of) continue;
      stats.of_frames++;
      stats.records_only += records_only;
      stats.truncated += frame.decoded.truncated;
      stats.empty += s.n == 0;
      stats.windows.insert(want.window * 8 + want.offset);
      const OfState& at = state_at(model.crossings[size_t(want.trigger)].capture_cycle + 3);  // after the decision cycle
      for (int k = 0; k < s.n; k++) {
        const int c = s.channels[size_t(k)];
        const auto found = std::find_if(want.shipped.begin(), want.shipped.end(),
                                        [&](const dky::ShippedChannel& ch) { return ch.channel == c; });
        if (found == want.shipped.end()) {
          bench_.error(name + ": channel " + text(c) + " not predicted");
          continue;
        }
        const int set = at.set_of[size_t(c)];
        const Record r = of_record(at.sets[set], found->samples, found->saturated, at.time_min);
        stats.records++;
        stats.sets_used.insert(set);
        stats.valid += !r.invalid;
        stats.invalid += r.invalid;
        stats.saturated += r.saturated;
        stats.saturated_above_min += r.saturated && r.energy >= at.time_min && r.energy >= 1;
        stats.negative += r.sum_a < 0;
        stats.zero += r.energy == 0;
        stats.energy_clamped_high += r.energy_clamped && r.sum_a > 0;
        stats.energy_clamped_low += r.energy_clamped && r.sum_a < 0;
        stats.tau_high += r.tau_clamped && r.sum_f > 0;
        stats.tau_low += r.tau_clamped && r.sum_f < 0;
        stats.below_min += r.energy == at.time_min - 1;
        stats.at_min += r.energy == at.time_min && at.time_min >= 1;
        stats.smallest_divisor += r.sum_a == 512 && !r.invalid;
        const std::string detail = "channel " + text(c) + " (set " + text(set) + ", S_A " + text(r.sum_a) + ", S_F " +
                                   text(r.sum_f) + ")";
        if (s.records[size_t(k)] != found->record && ++mismatches <= 10)
          bench_.error(name + ": " + detail + " record " + record_text(s.records[size_t(k)]) + ", the model " +
                       record_text(found->record));
        if (found->record != r.word() && ++mismatches <= 10)
          bench_.error(name + ": " + detail + " model record " + record_text(found->record) +
                       ", the specification's formula " + record_text(r.word()));
      }
    }
    if (mismatches > 10) bench_.error(what + ": " + text(mismatches) + " records differ from the specification");
    return stats;
  }

 private:
  Bench& bench_;
  OfState state_;
  std::vector<std::pair<uint64_t, OfState>> history_;  // from the cycle after each write on
  std::vector<std::pair<int64_t, uint32_t>> control_;  // OF_CTRL active from crossing B
  uint32_t window_ = 0, pending_control_ = 0, pending_window_ = 0;
  std::vector<std::pair<size_t, bool>> pslverr_;  // write index and PSLVERR of each direct write
  std::vector<std::pair<uint64_t, uint32_t>> status_;  // last cycle and value of each STATUS read

  void apply(uint32_t address, uint32_t data) {
    const int channels = bench_.params.channels;
    if (address == OF_TIME_MIN) {
      state_.time_min = int(data & 0x1FFFF);
    } else if (address >= OF_SET && address < OF_SET + 0x20) {
      const int k = int(address - OF_SET) / 4;
      for (int j = 0; j < 16 && 16 * k + j < channels; j++) state_.set_of[size_t(16 * k + j)] = int(data >> (2 * j) & 3);
    } else if (address >= OF_COEF && address < OF_COEF + 0x100) {
      const CoefSlot slot = coef_slot(address);
      const int value = int(int16_t(data & 0xFFFF));
      (slot.time ? state_.sets[slot.set].b : state_.sets[slot.set].a)[slot.tap] = value;
    }
  }

  const OfState& state_at(uint64_t cycle) const {
    const OfState* found = &history_.front().second;
    for (const auto& [from, state] : history_)
      if (from < cycle) found = &state;
    return *found;
  }
};

// COMMON STEPS
RunSetup of_setup() {
  RunSetup setup;
  setup.latency = 24;
  setup.orbit_length = 64;
  return setup;
}

// Reset, direct registers, staged OF_CTRL and WINDOW, then lock and RUN
void start(OfRun& run, const RunSetup& setup, const CoefSet* sets, const std::vector<int>* set_of, int time_min,
           uint32_t control, uint32_t window, const std::function<void()>& staged = nullptr) {
  Bench& bench = run.bench();
  bench.reset();
  if (staged) staged();
  run.restart();
  run.latency = std::clamp(setup.latency, 16, bench.params.latency_depth);
  if (sets)
    for (int s = 0; s < 4; s++) run.write_set(s, sets[s]);
  if (set_of) run.write_indices(*set_of);
  if (time_min >= 0) run.write_time_min(time_min);
  run.stage(control, window);
  RunSetup locked = setup;
  locked.window = int(window);
  run.staged_before_lock();
  review::lock(bench, locked);
}

std::vector<int> rotating_sets(const dky::Params& params, int shift = 0) {
  std::vector<int> set_of;
  for (int c = 0; c < params.channels; c++) set_of.push_back((c + c / 4 + shift) % 4);
  return set_of;
}

void finish(OfRun& run, int latency) {
  dky::drain_and_stop(run.bench(), latency);
}

// Errors past the first 30 are not printed, so a stimulus check prints its own line
void expect_stat(Bench& bench, bool condition, const std::string& what) {
  if (condition) return;
  std::printf("stimulus check failed: %s\n", what.c_str());
  bench.error("stimulus: " + what);
}

// Sets for window w: an optimal one and a random baseline-free one, two arbitrary ones
void window_sets(Bench& bench, int w, int off, CoefSet* sets) {
  std::vector<double> g, slope;
  pulse_shape(bench, w, off, g, slope);
  sets[0] = optimal_set(g, slope);
  sets[1] = random_set(bench.random, w, false, 9000);
  sets[2] = random_set(bench.random, w, true, 20000);
  sets[3] = extreme_set(bench.random);
}

}  // namespace

// WINDOWS AND OFFSETS
// Every W with off = 0, an interior offset and an OFFSET clamped to W - 1, the four sets in
// use across the channels and rewritten for each W with OF off and drained
DKY_TEST(of_windows) {
  bench.budget = 2000000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  bench.adc.seed_probability = 0.002;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  start(run, setup, nullptr, nullptr, 40, 0, window_value(1, 0, false));
  bench.run_crossings(30);

  for (int w = 1; w <= 8; w++) {
    CoefSet sets[4];
    window_sets(bench, w, std::min(w / 2, w - 1), sets);
    const std::vector<int> set_of = rotating_sets(params, w);
    run.rewrite(sets, &set_of);
    std::vector<int> offsets = {0};
    if (w >= 3) offsets.push_back(w / 2);
    offsets.push_back(std::min(w, 7));
    for (int offset : offsets) {
      run.commit(OF_ENABLE, window_value(w, offset, false));
      review::wait_commit(bench);
      for (int e = 0; e < 3; e++) {
        const int64_t t = run.next_trigger() + 12 * e;
        for (int k = 0; k < 4; k++) run.pulse(t, (5 * e + 7 * k + w) % params.channels, 60 + 700 * k + 40 * e);
        review::l1a_at(bench, t);
      }
      bench.run_crossings(60);
    }
  }
  finish(run, setup.latency);
  const Stats stats = run.check("of_windows");
  expect_stat(bench, stats.windows.size() == 1 + 2 + 6 * 3, "not every window and offset class framed with OF");
  expect_stat(bench, stats.sets_used.size() == 4, "not every coefficient set used");
  dky::check_counters(bench);
}

// SINGLE ACCEPTS AND BURSTS
namespace {

void fixed_sets(Bench& bench, CoefSet* sets) {
  std::vector<double> g, slope;
  pulse_shape(bench, 3, 1, g, slope);
  sets[0] = optimal_set(g, slope);  // baseline-free at every W from 3 on
  sets[1] = random_set(bench.random, 8, false, 6000);
  sets[2] = random_set(bench.random, 8, false, 30000);
  sets[3] = extreme_set(bench.random);
}

void accepts(Bench& bench, bool burst) {
  bench.budget = 3000000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params);
  bench.adc.seed_probability = 0.001;
  if (burst) bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  start(run, setup, sets, &set_of, 100, OF_ENABLE, window_value(3, 1, false));
  bench.run_crossings(30);
  uint32_t accepted = 0;
  for (int w = 3; w <= 8; w++) {
    run.commit(OF_ENABLE, window_value(w, (w - 1) / 2, false));
    review::wait_commit(bench);
    review::drain(bench);
    if (burst) {
      const int64_t t = run.next_trigger();
      for (int k = 0; k < 16; k++) {
        for (int j = 0; j < 2; j++) run.pulse(t + k, (3 * k + 11 * j + w) % params.channels, 80 + 150 * k + 900 * j);
        review::l1a_at(bench, t + k);
      }
      accepted += 16;
      bench.run_crossings(16 + setup.latency + 20);
      review::drain(bench);
    } else {
      for (int e = 0; e < 4; e++) {
        const int64_t t = run.next_trigger();
        for (int k = 0; k < 3; k++) run.pulse(t, (5 * e + 9 * k + w) % params.channels, 100 + 500 * k + 200 * e);
        review::l1a_at(bench, t);
        accepted++;
        review::run_to(bench, t + 1);
        review::drain(bench);
      }
    }
  }
  finish(run, setup.latency);
  const Stats stats = run.check(burst ? "of_burst16" : "of_single_accepts");
  expect_stat(bench, bench.model.accepted == accepted && bench.model.rejected_full == 0,
              text(bench.model.accepted) + " accepted of " + text(accepted));
  expect_stat(bench, stats.of_frames == int(accepted), "not every accepted event framed with OF");
  expect_stat(bench, stats.windows.size() == 6, "not every window from 3 to 8 framed");
  dky::check_counters(bench);
}

}  // namespace

DKY_TEST(of_single_accepts) { accepts(bench, false); }

DKY_TEST(of_burst16) { accepts(bench, true); }

// DRIFTING BASELINE
// A linear drift of 0.1 count per crossing moves every baseline by about 300 counts over the
// run. Pulses of equal amplitude and phase on a few channels then give energies that differ by
// the noise only, because the set is baseline-free and the slope adds the same to each.
DKY_TEST(of_baseline_drift) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  const int w = 5, off = 2;
  CoefSet sets[4];
  std::vector<double> g, slope;
  pulse_shape(bench, w, off, g, slope);
  sets[0] = optimal_set(g, slope);
  sets[1] = sets[0];
  sets[2] = random_set(bench.random, w, true, 8000);
  sets[3] = random_set(bench.random, w, false, 8000);
  sets[1].a[0] = raw(sets[1].a[0] + 4096);  // the same with the baseline let in
  std::vector<int> set_of(size_t(params.channels), 2);
  const std::vector<int> pulsed = {1, params.channels / 2 + 1, params.channels - 2};
  const int control = 3;
  for (int c : pulsed) set_of[size_t(c)] = 0;
  set_of[size_t(control)] = 1;
  bench.adc.noise_rms = 1.2;
  bench.adc.drift_amplitude = 0;
  start(run, setup, sets, &set_of, 0, OF_ENABLE, window_value(w, off, false), [&] { bench.write(reg::PEDESTAL, 4); });
  bench.adc.drift_slope = 0.1;
  const double amplitude = 700;
  for (int e = 0; e < 45; e++) {
    const int64_t t = run.next_trigger();
    for (int c : pulsed) run.pulse(t, c, amplitude);
    run.pulse(t, control, amplitude);
    review::l1a_at(bench, t);
    bench.run_crossings(60);
  }
  finish(run, setup.latency);
  const Stats stats = run.check("of_baseline_drift");

  // Energies of the pulsed channels across the run. With a baseline-free set each lies within
  // five standard deviations of the noise of the median, and a straight line fitted over the
  // run moves by less than three.
  double norm = 0;
  for (int i = 0; i < w; i++) norm += double(sets[0].a[i]) * sets[0].a[i];
  norm = std::sqrt(norm) / 4096;
  const double sigma = 4 * std::sqrt(1.2 * 1.2 + 1.0 / 12) * norm;
  std::map<int, std::vector<std::pair<int64_t, int>>> energies;  // trigger and E
  for (size_t f = 0; f < bench.frames.size() && f < bench.model.events.size(); f++) {
    const Section s = parse(params, bench.frames[f].words);
    for (int k = 0; k < s.n && s.of; k++) {
      const int c = s.channels[size_t(k)];
      if (std::find(pulsed.begin(), pulsed.end(), c) != pulsed.end() || c == control)
        energies[c].push_back({bench.model.events[f].trigger, int(s.records[size_t(k)] >> 14 ^ 0x20000) - 0x20000});
    }
  }
  for (const auto& [c, list] : energies) {
    std::vector<int> sorted;
    for (const auto& [t, e] : list) sorted.push_back(e);
    std::sort(sorted.begin(), sorted.end());
    const double median = sorted[sorted.size() / 2];
    double st = 0, se = 0, stt = 0, ste = 0;
    for (const auto& [t, e] : list) {
      st += double(t);
      se += e;
      stt += double(t) * double(t);
      ste += double(t) * e;
    }
    const double n = double(list.size());
    const double slope = (n * ste - st * se) / (n * stt - st * st);
    const double span = double(list.back().first - list.front().first);
    const double move = slope * span, baseline_move = bench.adc.drift_slope * span;
    std::printf("channel %d: %zu energies from %d to %d quarter counts, median %.0f, fitted change %.1f over a "
                "baseline change of %.0f counts (noise %.1f)\n",
                c, list.size(), sorted.front(), sorted.back(), median, move, baseline_move, sigma);
    if (c == control) {
      expect_stat(bench, move > 4 * 0.5 * baseline_move, "the control set does not follow the baseline");
    } else {
      if (std::max(median - sorted.front(), sorted.back() - median) > 5 * sigma + 2)
        bench.error("channel " + text(c) + ": an energy of equal pulses lies more than " + text(int64_t(5 * sigma + 2)) +
                    " quarter counts from the median with a baseline-free set");
      if (std::fabs(move) > 3 * sigma)
        bench.error("channel " + text(c) + ": energies of equal pulses follow the baseline with a baseline-free set");
      if (std::fabs(median - 4 * amplitude) > 0.02 * 4 * amplitude)
        bench.error("channel " + text(c) + ": median energy " + text(int64_t(median)) + " quarter counts for pulses of " +
                    text(int64_t(amplitude)) + " counts");
    }
    expect_stat(bench, list.size() >= 40, "channel " + text(c) + " in too few frames");
  }
  expect_stat(bench, energies.size() == pulsed.size() + 1, "a pulsed channel never shipped");
  expect_stat(bench, stats.valid > 0, "no valid time");
}

// LANE GATED AND UNGATED
DKY_TEST(of_lane_gate) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params, 1);
  bench.adc.seed_probability = 0.01;
  bench.adc.share = 0.3;
  start(run, setup, sets, &set_of, 100, OF_ENABLE, window_value(5, 2, false));
  bench.l1a_rate = 1.0 / 8;
  bench.run_crossings(100);

  const int lane = 1;
  const auto slots = review::lane_slots(params, lane);
  auto mask = [&](bool on) {
    for (int index : slots)
      if (index < params.channels) bench.write(reg::channel(index, reg::CH_CTRL), on ? 1 : 0);
  };
  mask(true);
  const int64_t gate = review::commit_ahead(bench, 4);
  for (int64_t delay : {-2, 0, 3, 10}) review::l1a_at(bench, gate + delay);
  review::wait_commit(bench);
  bench.run_crossings(120);
  mask(false);
  bench.l1a_rate = 0;
  review::drain(bench);
  const int64_t ungate = review::commit_ahead(bench, 4);
  for (int64_t delay : {1, 7, 12, 20, setup.latency + 2 + 6, setup.latency + 40})
    review::l1a_at(bench, ungate + delay);
  review::wait_commit(bench);
  bench.l1a_rate = 1.0 / 8;
  bench.run_crossings(150);
  finish(run, setup.latency);
  const Stats stats = run.check("of_lane_gate");

  int partial = 0, gated = 0;
  for (size_t f = 0; f < bench.model.events.size() && f < bench.frames.size(); f++) {
    const dky::Event& event = bench.model.events[f];
    partial += event.partial;
    gated += event.trigger - run.latency - 2 >= gate && event.trigger < ungate;
  }
  std::printf("%d frames of triggers with the lane gated, %d partial\n", gated, partial);
  expect_stat(bench, partial > 0 && gated > 0, "no partial frame or no frame with the lane gated");
  expect_stat(bench, stats.of_frames == stats.frames, "a frame without OF");
  dky::check_counters(bench);
}

// KEEP-ALL
DKY_TEST(of_keep_all) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params, 2);
  bench.adc.seed_probability = 0.003;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  start(run, setup, sets, &set_of, 100, OF_ENABLE, window_value(5, 2, true), [&] {
    for (int c = 2; c < params.channels; c += 9) bench.write(reg::channel(c, reg::CH_CTRL), 1);
  });
  bench.run_crossings(30);
  for (uint32_t window : {window_value(5, 2, true), window_value(8, 7, true), window_value(3, 0, true)}) {
    run.commit(OF_ENABLE, window);
    review::wait_commit(bench);
    review::drain(bench);
    for (int e = 0; e < 3; e++) {
      const int64_t t = run.next_trigger() + 90 * e;
      run.pulse(t, (7 * e) % params.channels, 400);
      review::l1a_at(bench, t);
    }
    bench.run_crossings(300);
  }
  finish(run, setup.latency);
  const Stats stats = run.check("of_keep_all");
  int masked = 0;
  for (int c = 2; c < params.channels; c += 9) masked++;
  for (const dky::Frame& frame : bench.frames) {
    const Section s = parse(params, frame.words);
    if (!frame.decoded.truncated && s.n != params.channels - masked)
      bench.error("keep-all frame with " + text(s.n) + " channels, expected " + text(params.channels - masked));
  }
  expect_stat(bench, stats.of_frames == 9, "not 9 keep-all frames with OF");
}

// SATURATED SAMPLES
// SAT_LEVEL is 12000. Each channel has one sample at or above it at a rotating place in the
// window, or at 11999, or at SAT_LEVEL just outside the window.
DKY_TEST(of_saturated) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  const int w = 6, off = 2, level = 12000;
  CoefSet sets[4];
  fixed_sets(bench, sets);
  for (int i = 0; i < 8; i++) sets[1].a[i] = 600;  // energies far above OF_TIME_MIN
  const std::vector<int> set_of = rotating_sets(params);
  review::still_samples(bench);
  start(run, setup, sets, &set_of, 100, OF_ENABLE, window_value(w, off, true), [&] { bench.write(reg::SAT_LEVEL, level); });
  bench.run_crossings(30);
  for (int e = 0; e < 4; e++) {
    const int64_t t = run.next_trigger() + 40 * e;
    for (int c = 0; c < params.channels; c++) {
      const int base = 300 + 5 * c;
      std::vector<int> x(size_t(w + 2), base);
      const int kind = (c + e) % 5;
      const int at = (c / 5 + e) % w;
      if (kind == 0) x[size_t(1 + at)] = level;
      if (kind == 1) x[size_t(1 + at)] = 16383;
      if (kind == 2) x[size_t(1 + at)] = level - 1;
      if (kind == 3) x[size_t(e % 2 ? 0 : w + 1)] = level;
      if (kind == 4) x[size_t(1 + at)] = base + 2000;
      const int64_t first = t - run.latency - off - 1;
      review::expect_undrawn(bench, first, "samples");
      for (size_t i = 0; i < x.size(); i++) bench.adc.forced[{c, first + int64_t(i)}] = uint16_t(x[i]);
    }
    review::l1a_at(bench, t);
  }
  bench.run_crossings(200);
  finish(run, setup.latency);
  const Stats stats = run.check("of_saturated");
  expect_stat(bench, stats.saturated_above_min > 0, "no saturated record with an energy that would give a time");
  expect_stat(bench, stats.saturated > 0 && stats.valid > 0, "no saturated or no valid record");
}

// ENERGY EDGES
// Set 0 has a = {-2047, 1, 2047, -1, 0} and b = {-1, 0, 0, 0, 1}, so S_A takes any value to
// about 16 million and S_F = x_4 - x_0. Set 1 has 32767 in place of 2047, for the clamps of E.
namespace {

CoefSet edge_set(int coarse) {
  CoefSet set;
  const int a[5] = {-coarse, 1, coarse, -1, 0}, b[5] = {-1, 0, 0, 0, 1};
  for (int i = 0; i < 5; i++) {
    set.a[i] = a[i];
    set.b[i] = b[i];
  }
  return set;
}

// Samples with the given S_A and S_F for a set of the form of edge_set
std::vector<int> edge_samples(const CoefSet& set, int64_t sum_a, int64_t sum_f) {
  for (int base : {8000, 4000, 12000, 8500, 2000, 14000, 100, 16000}) {
    std::vector<int> x = {base, 8000, 8000, 8000, 8000};
    if (solve(set.a, x, sum_a, {2, 1, 3}) && solve(set.b, x, sum_f, {4})) return x;
  }
  throw dky::Failure("stimulus: no samples give S_A = " + text(sum_a) + " and S_F = " + text(sum_f));
}

struct EdgeCase {
  int set;
  int64_t sum_a, sum_f;
};

// One event per list of cases, each case on a channel of its set, the other channels random
void edge_events(OfRun& run, const CoefSet* sets, const std::vector<EdgeCase>& cases, const std::vector<int>& set_of) {
  Bench& bench = run.bench();
  const dky::Params& params = bench.params;
  size_t next = 0;
  while (next < cases.size()) {
    const int64_t t = run.next_trigger();
    std::vector<bool> used(size_t(params.channels), false);
    for (; next < cases.size(); next++) {
      const EdgeCase& one = cases[next];
      int channel = -1;
      for (int c = 0; c < params.channels && channel < 0; c++)
        if (!used[size_t(c)] && set_of[size_t(c)] == one.set) channel = c;
      if (channel < 0) break;
      used[size_t(channel)] = true;
      run.place(t, channel, edge_samples(sets[one.set], one.sum_a, one.sum_f));
    }
    for (int c = 0; c < params.channels; c++) {
      if (used[size_t(c)]) continue;
      std::vector<int> x(5);
      for (int& v : x) v = bench.random.range(0, SAMPLE_TOP);
      run.place(t, c, x);
    }
    review::l1a_at(bench, t);
    bench.run_crossings(40);
  }
}

std::vector<int> edge_indices(const dky::Params& params) {
  std::vector<int> set_of;
  for (int c = 0; c < params.channels; c++) set_of.push_back(c % 8 < 5 ? 0 : c % 8 < 7 ? 1 : 2 + c / 8 % 2);
  return set_of;
}

}  // namespace

DKY_TEST(of_energy_edges) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4] = {edge_set(2047), edge_set(32767), random_set(bench.random, 5, true, 30000),
                     random_set(bench.random, 5, false, 30000)};
  const std::vector<int> set_of = edge_indices(params);
  start(run, setup, sets, &set_of, TIME_MIN_RESET, OF_ENABLE, window_value(5, 2, true));
  bench.run_crossings(30);

  // S_A negative, zero and around E = 0, 1 and OF_TIME_MIN; E at and past its clamps
  auto cases_for = [&](int time_min) {
    const int64_t at_min = int64_t(time_min) * 1024 - 512;
    const int near = at_min > 15000000 ? 1 : 0;
    std::vector<EdgeCase> cases = {
        {0, -5000, 100},  {0, -513, 3},       {0, -512, -3},        {0, 0, 5},
        {0, 511, 1},      {0, 512, 1},        {0, 1535, -1},        {0, 1536, 2},
        {near, at_min - 1, 700}, {near, at_min, -700}, {near, at_min + 1023, 50}, {near, at_min + 1024, -50},
        {1, 134216191, 10}, {1, 134217215, 10}, {1, 134217216, -10}, {1, 250000000, 4000},
        {1, -134217216, 10}, {1, -134218240, 10}, {1, -134218241, 10}, {1, -250000000, 10},
        {0, -16000000, 0}, {0, 16000000, 8000},
    };
    return cases;
  };
  edge_events(run, sets, cases_for(TIME_MIN_RESET), set_of);
  for (int time_min : {0, 1, 131071, 2}) {
    run.rewrite(nullptr, nullptr, time_min);
    run.commit(OF_ENABLE, window_value(5, 2, true));
    review::wait_commit(bench);
    edge_events(run, sets, cases_for(time_min), set_of);
  }
  finish(run, setup.latency);
  const Stats stats = run.check("of_energy_edges");
  expect_stat(bench, stats.negative > 0 && stats.zero > 0, "no negative S_A or no E = 0");
  expect_stat(bench, stats.below_min >= 5 && stats.at_min >= 5, "too few energies just under and at OF_TIME_MIN");
  expect_stat(bench, stats.energy_clamped_high > 0 && stats.energy_clamped_low > 0, "E not clamped at both ends");
  dky::check_counters(bench);
}

// TIME CLAMPS
// OF_TIME_MIN is 0, so S_A = 512 is the smallest divisor with a valid time. Sets 2 and 3 have
// large b so that random samples drive tau to both clamps.
DKY_TEST(of_time_clamp) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4] = {edge_set(2047), edge_set(2047), edge_set(2047), edge_set(2047)};
  sets[2].b[0] = 0;
  sets[2].b[4] = 32767;
  sets[3].b[0] = 0;
  sets[3].b[4] = -32768;
  sets[1].b[0] = -64;
  sets[1].b[4] = 64;
  std::vector<int> set_of;
  for (int c = 0; c < params.channels; c++) set_of.push_back(c % 4 == 3 ? 1 + c / 4 % 3 : 0);
  start(run, setup, sets, &set_of, 0, OF_ENABLE, window_value(5, 2, true));
  bench.run_crossings(30);

  std::vector<EdgeCase> cases;
  for (int64_t f : {0, 1, -1, 2, 3, -3, 4094, 4095, 4096, 8000, -4094, -4095, -4096, -4097, -8000})
    cases.push_back({0, 512, f});
  for (int64_t f : {8189, 8190, -8193, -8194, 4, -6, 7000, -7000}) cases.push_back({0, 1024, f});
  for (int64_t f : {1, 7999, -7999}) cases.push_back({0, 513, f});
  for (int64_t f : {1, 8000, -8000}) cases.push_back({0, 16000000, f});
  for (int64_t a : {512, 600, 100000, 10000000})
    for (int s = 1; s <= 3; s++) cases.push_back({s, a, 0});
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 12; i++) {
      const int64_t a = bench.random.chance(0.5) ? bench.random.range(512, 20000) : bench.random.range(512, 16000000);
      cases.push_back({0, a, bench.random.range(-8000, 8000)});
    }
    edge_events(run, sets, cases, set_of);
    cases.clear();
  }
  finish(run, setup.latency);
  const Stats stats = run.check("of_time_clamp");
  expect_stat(bench, stats.tau_high > 0 && stats.tau_low > 0, "tau not clamped at both ends");
  expect_stat(bench, stats.smallest_divisor >= 10, "too few valid times with S_A = 512");
  dky::check_counters(bench);
}

// REFUSED WRITES
// Each kind of direct write while ENABLE is active, and again with ENABLE committed to 0 and an
// event with OF held outstanding by the link, then at the edges of STATUS[9]
namespace {

struct Probe {
  uint32_t address;
  std::string name;
};

std::vector<Probe> probes() {
  return {{coef_address(2, false, 3), "OF_COEF a_3 of set 2"},
          {coef_address(1, true, 7), "OF_COEF b_7 of set 1"},
          {OF_SET + 4, "OF_SET_1"},
          {OF_SET, "OF_SET_0"},
          {OF_TIME_MIN, "OF_TIME_MIN"}};
}

uint32_t other_value(const OfRun& run, uint32_t address, uint32_t salt) {
  const uint32_t now = run.expected(address);
  if (address == OF_TIME_MIN) return (now + 1 + salt) & 0x1FFFF;
  if (address >= OF_SET) return ~now & 0x5555AAAA;
  return (now + 0x0111 + salt) & 0xFFFF;
}

void refused_round(OfRun& run, const std::string& when) {
  Bench& bench = run.bench();
  if (!(run.status() & STATUS_OF_BUSY)) bench.error(when + ": STATUS[9] reads 0");
  for (const Probe& probe : probes()) {
    if (probe.address == OF_SET + 4 && bench.params.channels <= 16) continue;
    const uint32_t before = run.expected(probe.address);
    run.direct(probe.address, other_value(run, probe.address, 0), true);
    review::expect_register(bench, probe.address, before, when + ": " + probe.name + " after a refused write");
  }
  if (!(run.status() & STATUS_OF_BUSY)) bench.error(when + ": STATUS[9] reads 0 after the writes");
}

// A direct write that ends in the given cycle, refused or taken, and its read-back
void edge_write(OfRun& run, uint64_t last, const Probe& probe, bool refused, const std::string& when) {
  Bench& bench = run.bench();
  const uint32_t before = run.expected(probe.address);
  const uint32_t value = other_value(run, probe.address, uint32_t(last & 0xF));
  const dky::ApbResult result = review::access_in_cycle(bench, last, probe.address, true, value, before);
  if (result.error != refused)
    bench.error(when + ": write of " + probe.name + " ending in cycle " + text(int64_t(last)) + (refused ? " taken" : " refused"));
  // The probes wrote the value held, so only this write can change it
  run.seen(result.error);
  if (!result.error) run.taken(probe.address, value);
  review::expect_register(bench, probe.address, result.error ? before : value, when + ": " + probe.name + " read back");
}

}  // namespace

DKY_TEST(of_refused_writes) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params);
  bench.adc.seed_probability = 0.003;
  start(run, setup, sets, &set_of, 100, OF_ENABLE, window_value(5, 2, false));
  bench.run_crossings(30);

  // ENABLE active, nothing outstanding
  review::drain(bench);
  refused_round(run, "ENABLE active");

  // ENABLE committed to 0 behind an event with OF whose last word the link holds until cycle
  // x: a write ending in x + 1 is refused, one ending in x + 2 taken. The first time, every kind
  // of write is refused while the event waits.
  const std::vector<Probe> list = probes();
  const uint32_t window = window_value(5, 2, false);
  uint64_t release = UINT64_MAX;
  bench.cycle_hooks.push_back([&release](Bench& b) {
    b.top->link_ready = !(b.top->link_valid && b.top->link_last) || b.cycle >= release;
  });
  for (int after : {1, 2}) {
    const std::string when = "ENABLE 0 with an event with OF outstanding, write " + text(after) + " cycles after its last word";
    if (after == 2) {
      run.commit(OF_ENABLE, window);
      review::wait_commit(bench);
    }
    release = UINT64_MAX;
    const int64_t t = run.next_trigger();
    run.pulse(t, after, 500);
    review::l1a_at(bench, t);
    review::run_to(bench, t + 2);
    run.commit(0, window);
    review::wait_commit(bench);
    bench.run_crossings(5);
    if (after == 1) refused_round(run, when);
    for (int i = 0; i < 400 && !(bench.top->link_valid && bench.top->link_last); i++) bench.step();
    if (!(bench.top->link_valid && bench.top->link_last)) throw dky::Failure("stimulus: the last word is not waiting on the link");
    const size_t frames = bench.frames.size();
    release = bench.cycle + review::PLACE_AHEAD + 20;
    edge_write(run, release + uint64_t(after), list[size_t(after - 1)], after == 1, when);
    if (bench.frames.size() != frames + 1 || bench.frames.back().done_cycle != release)
      bench.error(when + ": the last word was not taken in cycle " + text(int64_t(release)));
    if (run.status() & STATUS_OF_BUSY) bench.error(when + ": STATUS[9] reads 1 after the drain");
  }
  release = 0;

  // Writes of every kind taken with an event without OF outstanding
  const int64_t u = run.next_trigger();
  review::l1a_at(bench, u);
  review::run_to(bench, u + 1);
  for (const Probe& probe : list) {
    if (probe.address == OF_SET + 4 && params.channels <= 16) continue;
    run.direct(probe.address, other_value(run, probe.address, 5));
    review::expect_register(bench, probe.address, run.expected(probe.address), "taken write of " + probe.name);
  }
  review::drain(bench);
  bench.cycle_hooks.clear();

  // STATUS[9] follows a commit of ENABLE from phase 1 of P(B), so a write whose cycle before its
  // last is phase 0 still sees the old value and one whose cycle before its last is phase 1 the
  // new one, and so does a read of STATUS
  const uint64_t phase_0 = 2, phase_1 = 3;  // last cycle of the access after the capture of B
  int64_t b = run.commit(OF_ENABLE, window, 16);
  edge_write(run, bench.capture_cycle(b) + phase_0, list[1], false, "phase 0 of P(B), ENABLE rising");
  run.commit(0, window);
  review::wait_commit(bench);
  b = run.commit(OF_ENABLE, window, 16);
  edge_write(run, bench.capture_cycle(b) + phase_1, list[2], true, "phase 1 of P(B), ENABLE rising");
  review::wait_commit(bench);
  b = run.commit(0, window, 16);
  edge_write(run, bench.capture_cycle(b) + phase_0, list[4], true, "phase 0 of P(B), ENABLE falling");
  review::wait_commit(bench);
  run.commit(OF_ENABLE, window);
  review::wait_commit(bench);
  b = run.commit(0, window, 16);
  edge_write(run, bench.capture_cycle(b) + phase_1, list[3], false, "phase 1 of P(B), ENABLE falling");
  review::wait_commit(bench);

  const std::pair<uint32_t, uint64_t> reads[] = {{OF_ENABLE, phase_0}, {0, phase_0}, {OF_ENABLE, phase_1}, {0, phase_1}};
  for (const auto& [control, offset] : reads) {
    b = run.commit(control, window, 16);
    const uint64_t last = bench.capture_cycle(b) + offset;
    const dky::ApbResult read = review::access_in_cycle(bench, last, reg::STATUS, false);
    run.status_read(last, read.data);
    const bool busy = read.data & STATUS_OF_BUSY, want = control == OF_ENABLE ? offset == phase_1 : offset == phase_0;
    if (busy != want)
      bench.error("STATUS read sampling phase " + text(int64_t(offset - phase_0)) + " of P(B) with ENABLE " +
                  (control ? "rising" : "falling") + " gives STATUS[9] = " + text(busy));
    review::wait_commit(bench);
  }

  // Events with the new values
  run.commit(OF_ENABLE, window_value(5, 2, false));
  review::wait_commit(bench);
  for (int e = 0; e < 4; e++) {
    const int64_t v = run.next_trigger() + 10 * e;
    for (int c = 0; c < 4; c++) run.pulse(v, c + 2 * e, 300 + 200 * c);
    review::l1a_at(bench, v);
  }
  bench.run_crossings(100);
  finish(run, setup.latency);
  run.check("of_refused_writes");
  dky::check_counters(bench);
  review::expect_register(bench, review::TMR_CORRECTED, 0, "TMR_CORRECTED after refused writes");
}

// SCRUB OF A COEFFICIENT, AN INDEX AND OF_TIME_MIN
// Needs the build with public access to the triplicated copies. The copies of a direct register
// are found by the bits that a write to it changes, with OF off. Each upset lands just after a
// frame with OF starts, so that records are formed while the copies disagree.
namespace {

struct Located {
  review::Signal copy[3];
  std::vector<int> bits;  // that the write changed
  std::string name;
};

std::vector<std::pair<review::Instance, std::vector<uint32_t>>> snapshot() {
  std::vector<std::pair<review::Instance, std::vector<uint32_t>>> all;
  for (const auto& instance : review::instances("dky_tmr_reg"))
    all.push_back({instance, review::get(review::signal(instance, "copy_a"))});
  return all;
}

Located locate(OfRun& run, uint32_t address, uint32_t value, const std::string& what) {
  Bench& bench = run.bench();
  const auto before = snapshot();
  run.direct(address, value);
  bench.steps(4);
  const auto after = snapshot();
  std::vector<Located> found;
  for (size_t g = 0; g < before.size(); g++) {
    Located at;
    const auto& old = before[g].second;
    const auto& now = after[g].second;
    for (size_t w = 0; w < old.size(); w++)
      for (int bit = 0; bit < 32; bit++)
        if ((old[w] ^ now[w]) >> bit & 1) at.bits.push_back(int(32 * w) + bit);
    if (at.bits.empty()) continue;
    at.name = before[g].first.name;
    at.copy[0] = review::signal(before[g].first, "copy_a");
    at.copy[1] = review::signal(before[g].first, "copy_b");
    at.copy[2] = review::signal(before[g].first, "copy_c");
    found.push_back(at);
  }
  if (found.size() != 1)
    throw dky::Failure(what + ": the write changed " + text(int64_t(found.size())) + " triplicated groups, not one");
  std::printf("%s: %zu bits from bit %d of %s\n", what.c_str(), found[0].bits.size(), found[0].bits[0], found[0].name.c_str());
  return found[0];
}

bool agree(const Located& at) {
  const auto a = review::get(at.copy[0]);
  return a == review::get(at.copy[1]) && a == review::get(at.copy[2]);
}

}  // namespace

DKY_TEST(of_scrub) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params);
  start(run, setup, sets, &set_of, 100, 0, window_value(6, 2, false));
  bench.adc.seed_probability = 0.004;
  bench.run_crossings(30);
  const Located targets[] = {locate(run, coef_address(2, false, 5), 0xA5C3, "a_5 of set 2"),
                             locate(run, OF_TIME_MIN, 60, "OF_TIME_MIN"),
                             locate(run, OF_SET + 4 * uint32_t(params.channels > 16), run.expected(OF_SET + 4 * uint32_t(params.channels > 16)) ^ 0x00000F0F, "OF_SET_1")};
  run.commit(OF_ENABLE, window_value(6, 2, false));
  review::wait_commit(bench);

  int upsets = 0;
  for (int round = 0; round < 6; round++) {
    const Located& at = targets[round % 3];
    const int64_t t = run.next_trigger();
    for (int c = 0; c < params.channels; c += 3) run.pulse(t, c, 200 + 10 * c);
    review::l1a_at(bench, t);
    review::run_to(bench, t);

    // Shortly after the frame starts, while the framer takes its items
    for (int i = 0; i < 3000 && !(bench.top->link_valid && bench.top->link_data >> 24 == 0xDC); i++) bench.step();
    if (!bench.top->link_valid) throw dky::Failure("stimulus: the frame of the upset did not start");
    bench.steps(10);
    const int copy = (round + round / 3) % 3;
    review::flip(at.copy[copy], at.bits[size_t(bench.random.range(0, int(at.bits.size()) - 1))]);
    const uint64_t flipped = bench.cycle;
    const size_t frames = bench.frames.size();
    upsets++;
    int waited = 0;
    while (!agree(at) && waited < 300) {
      bench.step();
      waited++;
    }
    if (waited > 256) bench.error("upset in " + at.name + " not repaired within 256 cycles");
    bench.run_crossings(80);
    if (bench.frames.size() > frames)
      std::printf("upset of copy %d in cycle %llu repaired after %d cycles, the frame from cycle %llu to %llu\n", copy,
                  (unsigned long long)flipped, waited, (unsigned long long)bench.model.frame_start[frames],
                  (unsigned long long)bench.model.frame_done[frames]);
  }
  finish(run, setup.latency);
  const Stats stats = run.check("of_scrub");
  review::expect_register(bench, review::TMR_CORRECTED, uint32_t(upsets), "TMR_CORRECTED");
  if (!(review::read(bench, reg::STICKY) >> 5 & 1)) bench.error("STICKY TMR_CORRECTED not set");
  for (const Probe& probe : probes())
    if (!(probe.address == OF_SET + 4 && params.channels <= 16))
      review::expect_register(bench, probe.address, run.expected(probe.address), probe.name + " after the scrubs");
  expect_stat(bench, stats.of_frames == upsets, "not one frame with OF per upset");
  expect_stat(bench, stats.valid > 0 && stats.invalid > 0, "no valid or no invalid time");
}

// TRUNCATION
// A stalled link fills the derandomizers with keep-all events at W = 8, with records and
// records-only, so that later events ship a prefix of each lane
DKY_TEST(of_truncation) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params);
  bench.adc.seed_probability = 0.003;
  start(run, setup, sets, &set_of, 100, OF_ENABLE, window_value(8, 3, true));
  bench.run_crossings(30);
  for (uint32_t control : {OF_ENABLE, OF_ENABLE | OF_RECORDS_ONLY}) {
    run.commit(control, window_value(8, 3, true));
    review::wait_commit(bench);
    review::drain(bench);
    bench.ready_pattern = dky::READY_STALLED;
    const int64_t t = run.next_trigger();
    for (int k = 0; k < 7; k++) review::l1a_at(bench, t + 2 * k);
    review::run_to(bench, t + 20);
    bench.run_crossings(20);
    bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
    review::drain(bench);
  }
  finish(run, setup.latency);
  const Stats stats = run.check("of_truncation");
  expect_stat(bench, stats.truncated >= 2, "fewer than two truncated frames with OF");
  expect_stat(bench, stats.records_only >= 7, "records-only frames missing");
  review::expect_register(bench, reg::TRUNCATED_EVENTS, uint32_t(stats.truncated), "TRUNCATED_EVENTS");
}

// RECORDS-ONLY FRAMES AND COMMITS WHILE RUNNING
// Commits of OF_CTRL with L1As on both sides of B and a slow link, so that events of both
// settings are outstanding together
DKY_TEST(of_records_only) {
  bench.budget = 2000000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params, 3);
  bench.adc.seed_probability = 0.006;
  bench.ready_pattern = dky::READY_RANDOM;
  bench.ready_probability = 0.3;
  start(run, setup, sets, &set_of, 100, OF_ENABLE | OF_RECORDS_ONLY, window_value(4, 1, false));
  bench.l1a_rate = 1.0 / 10;
  bench.run_crossings(100);
  const uint32_t sequence[] = {0, OF_ENABLE | OF_RECORDS_ONLY, OF_ENABLE, OF_ENABLE | OF_RECORDS_ONLY, OF_RECORDS_ONLY,
                               OF_ENABLE | OF_RECORDS_ONLY, 0};
  for (uint32_t control : sequence) {
    const int64_t b = run.commit(control, window_value(4, 1, false), 6);
    for (int64_t delay : {-3, -1, 0, 1, 2}) review::l1a_at(bench, b + delay);
    review::wait_commit(bench);
    bench.run_crossings(40);
  }
  bench.l1a_rate = 0;
  finish(run, setup.latency);
  const Stats stats = run.check("of_records_only");
  expect_stat(bench, stats.records_only > 10 && stats.of_frames > stats.records_only, "too few frames of each kind");
  dky::check_counters(bench);
}

// REALIGNMENT
// A realigning strobe at every phase with L1As before, at and after the cut, keep-all and OF on.
// The L1A taken with the realigning strobe has a frame with no channel and H0[8] set.
DKY_TEST(of_realign) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  setup.latency = 20;
  setup.min_spacing = 3;
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params);
  bench.adc.seed_probability = 0.01;
  bench.adc.share = 0.3;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  start(run, setup, sets, &set_of, 100, OF_ENABLE, window_value(5, 2, true));
  bench.run_crossings(setup.latency + 20);
  const int lanes = params.lanes();
  for (int phase = 0; phase <= 9; phase++) {
    const int64_t n = bench.captured() + 3;
    for (int64_t t : {n - 2, n + 1, n + 2, n + 1 + setup.latency, n + 4 + setup.latency}) review::l1a_at(bench, t);
    for (int c = 0; c < params.channels; c += lanes)
      for (int64_t t = n - 1; t <= n + 5; t++) dky::realign::spike(bench, c, t, t == n - 1 ? 600 : t == n + 4 ? 100 : 0);
    dky::realign::cut(bench, phase);
    bench.run_crossings(setup.latency + 20);
  }
  finish(run, setup.latency);
  const Stats stats = run.check("of_realign");
  dky::check_counters(bench);
  review::expect_register(bench, review::PHASE_REALIGNS, 10, "PHASE_REALIGNS");
  int partial = 0;
  for (const dky::Event& event : bench.model.events) partial += event.partial;
  std::printf("%d partial frames\n", partial);
  expect_stat(bench, stats.empty >= 10, "fewer than 10 frames with OF and no channel");
  expect_stat(bench, partial > 0, "no partial frame");
}

// RESET IN MID-FRAME
// Resets inside the payload and inside the OF section of frames with OF, each frame up to the
// reset checked against the model and the words of the abandoned one against the prefix of its
// prediction. After each reset the OF registers read their reset values, with a read of
// OF_TIME_MIN and then a write of a coefficient in the first cycle after reset.
namespace {

struct LinkWatch {
  std::vector<uint32_t> words;  // of the frame in progress
};

void check_reset_values(OfRun& run, const std::string& when) {
  Bench& bench = run.bench();
  review::expect_register(bench, OF_CTRL, 0, when + ": OF_CTRL");
  review::expect_register(bench, OF_TIME_MIN, TIME_MIN_RESET, when + ": OF_TIME_MIN");
  for (int s = 0; s < 4; s++)
    for (int i = 0; i < 8; i++)
      for (bool time : {false, true}) review::expect_register(bench, coef_address(s, time, i), 0, when + ": OF_COEF");
  for (int k = 0; k < (bench.params.channels + 15) / 16; k++) review::expect_register(bench, OF_SET + 4 * uint32_t(k), 0, when + ": OF_SET");
  review::expect_register(bench, reg::STATUS, 0, when + ": STATUS");
}

// Runs until the frame in progress has sent the given word of its OF section or payload, then
// checks the frames so far and the words sent of this one
void reset_inside(OfRun& run, LinkWatch& watch, bool in_section, const std::string& when) {
  Bench& bench = run.bench();
  const dky::Params& params = bench.params;
  for (int i = 0; i < 20000; i++) {
    if (!watch.words.empty()) {
      const uint32_t h0 = watch.words[0];
      const int n = int(h0 & 0xFF), w = int(h0 >> 16 & 0xF);
      const bool records_only = h0 >> 9 & 1;
      const size_t payload = 3 + size_t(params.bitmap_words()) + size_t((2 * n + 31) / 32);
      const size_t section = payload + (records_only ? 0 : size_t((14 * n * w + 31) / 32));
      const size_t target = in_section ? section + size_t(n / 2) : payload + 2;
      if ((h0 >> 8 & 1) && n >= 4 && watch.words.size() == target) break;
    }
    bench.step();
  }
  if (watch.words.empty()) throw dky::Failure(when + ": no frame in progress");
  const std::vector<uint32_t> sent = watch.words;
  const size_t done = bench.frames.size();
  if (!(run.status() & STATUS_OF_BUSY)) bench.error(when + ": STATUS[9] reads 0 before the reset");
  run.check_records(when, bench.frames, false);
  if (done >= bench.model.events.size()) {
    bench.error(when + ": no event predicted for the frame in progress");
  } else {
    const std::vector<uint32_t> want = dky::encode_frame(params, bench.model.events[done]);
    if (sent.size() >= want.size() || !std::equal(sent.begin(), sent.end(), want.begin()))
      bench.error(when + ": the " + text(int64_t(sent.size())) + " words sent of the frame in progress differ from its prediction");
    std::printf("%s: %zu frames whole, reset after word %zu of %zu\n", when.c_str(), done, sent.size(), want.size());
  }
}

}  // namespace

DKY_TEST(of_reset_midframe) {
  bench.budget = 1500000;
  const dky::Params& params = bench.params;
  OfRun run(bench);
  RunSetup setup = of_setup();
  CoefSet sets[4];
  fixed_sets(bench, sets);
  const std::vector<int> set_of = rotating_sets(params);
  LinkWatch watch;
  bench.cycle_hooks.push_back([&watch](Bench& b) {
    if (!b.top->rst_n) {
      watch.words.clear();
      return;
    }
    b.top->eval();
    if (!(b.top->link_valid && b.top->link_ready)) return;
    watch.words.push_back(b.top->link_data);
    if (b.top->link_last) watch.words.clear();
  });
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  bench.adc.seed_probability = 0.003;

  // Records after the payload, reset inside the payload and then inside the OF section
  for (bool in_section : {false, true}) {
    const std::string when = std::string("reset inside the ") + (in_section ? "OF section" : "payload");
    start(run, setup, sets, &set_of, 100, OF_ENABLE, window_value(8, 3, true));
    bench.run_crossings(30);
    for (int e = 0; e < 3; e++) review::l1a_at(bench, run.next_trigger() + 3 * e);
    review::run_to(bench, run.next_trigger());
    review::drain(bench);
    const int64_t t = run.next_trigger();
    review::l1a_at(bench, t);
    review::l1a_at(bench, t + 2);
    review::run_to(bench, t + 1);
    reset_inside(run, watch, in_section, when);
    bench.reset();
    run.restart();
    const dky::ApbResult first = bench.read(OF_TIME_MIN);
    if (first.error || first.data != TIME_MIN_RESET)
      bench.error(when + ": OF_TIME_MIN in the first cycle after reset reads " + review::hex(first.data));
    check_reset_values(run, when);
  }

  // Records-only, reset inside the OF section
  start(run, setup, sets, &set_of, 100, OF_ENABLE | OF_RECORDS_ONLY, window_value(8, 3, true));
  bench.run_crossings(30);
  const int64_t t = run.next_trigger();
  for (int e = 0; e < 3; e++) review::l1a_at(bench, t + 3 * e);
  review::run_to(bench, t + 1);
  reset_inside(run, watch, true, "reset inside the OF section of a records-only frame");

  // A coefficient written in the first cycle after reset, then frames with it
  bench.reset();
  run.restart();
  run.direct(coef_address(0, false, 0), 0x1234);
  review::expect_register(bench, coef_address(0, false, 0), 0x1234, "OF_COEF written in the first cycle after reset");
  review::expect_register(bench, reg::STATUS, 0, "STATUS after reset");
  CoefSet changed[4] = {sets[0], sets[1], sets[2], sets[3]};
  for (int s = 1; s < 4; s++) run.write_set(s, changed[s]);
  run.write_indices(set_of);
  run.stage(OF_ENABLE, window_value(6, 2, true));
  run.staged_before_lock();
  RunSetup locked = setup;
  locked.window = int(window_value(6, 2, true));
  review::lock(bench, locked);
  bench.run_crossings(30);
  for (int e = 0; e < 3; e++) review::l1a_at(bench, run.next_trigger() + 20 * e);
  bench.run_crossings(100);
  finish(run, setup.latency);
  bench.cycle_hooks.clear();
  const Stats stats = run.check("of_reset_midframe");
  expect_stat(bench, stats.of_frames == 3, "not three frames with OF after the last reset");
  dky::check_counters(bench);
}
