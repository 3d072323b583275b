#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vdky_pz_filter.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 11;
constexpr int kLatency = 7;
constexpr int64_t kYMax = (int64_t{1} << 22) - 1;
constexpr int kSampleMax = 16383;

struct Coefs {
  uint32_t a;
  uint32_t b;
  uint32_t g;
};

constexpr Coefs kPass = {0, 0, 1024};
constexpr Coefs kShort = {57344, 32768, 4096};
constexpr Coefs kLong = {61440, 32768, 8192};

int64_t floor_shift(int64_t value, int shift) {
  const int64_t unit = int64_t{1} << shift;
  return value >= 0 ? value / unit : -((-value + unit - 1) / unit);
}

// Integer filter of the specification
struct IntFilter {
  int64_t x1 = 0;
  int64_t y1 = 0;

  int64_t step(int64_t x, bool prime, const Coefs& c) {
    int64_t y;
    if (prime) {
      y = x * 256;
    } else {
      const int64_t v = x * 65536 - int64_t{c.a} * x1;
      const int64_t v8 = floor_shift(v + 128, 8);
      const int64_t p = int64_t{c.g} * v8;
      const int64_t r = int64_t{c.b} * y1;
      const int64_t s = p * 64 + r;
      y = std::clamp<int64_t>(floor_shift(s + 32768, 16), 0, kYMax);
    }
    x1 = x;
    y1 = y;
    return y;
  }
};

// Same recursion in double precision with the quantised coefficients, in counts
struct DoubleFilter {
  double x1 = 0.0;
  double y1 = 0.0;

  double step(double x, bool prime, const Coefs& c) {
    double y;
    if (prime) {
      y = x;
    } else {
      const double a = c.a / 65536.0;
      const double b = c.b / 65536.0;
      const double g = c.g / 1024.0;
      y = std::clamp(b * y1 + g * (x - a * x1), 0.0, kYMax / 256.0);
    }
    x1 = x;
    y1 = y;
    return y;
  }
};

struct SlotStimulus {
  Coefs coefs;
  double tail = 0.9;  // shaper tail ratio per crossing
  double baseline = 300.0;
  double noise = 1.2;
  double max_amplitude = 1500.0;
  double pulse_rate = 0.01;
  std::vector<double> pending;  // pulse shape still to come
};

struct Sample {
  int slot;
  int crossing;
  bool prime;
  Coefs coefs;
  int x;
  int64_t y_int;
  double y_double;
  int64_t y_hw;
};

class Bench {
 public:
  Bench(int argc, char** argv) : context_(std::make_unique<VerilatedContext>()) {
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vdky_pz_filter>(context_.get());
  }

  ~Bench() { dut_->final(); }

  void reset() {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->pz_flush = 0;
    dut_->pz_in_valid = 0;
    dut_->eval();
    tick();
    dut_->rst_n = 1;
    dut_->eval();
    int_model_ = {};
    double_model_ = {};
    expected_.clear();
  }

  // Drive one cycle; slot < 0 leaves the input idle.
  void cycle(int slot, int crossing, int x, bool prime, const Coefs& coefs) {
    if (slot >= 0) {
      dut_->pz_in_valid = 1;
      dut_->pz_in_slot = slot;
      dut_->pz_in_sample = x;
      dut_->pz_in_prime = prime;
      dut_->pz_in_coef_a = coefs.a;
      dut_->pz_in_coef_b = coefs.b;
      dut_->pz_in_coef_g = coefs.g;
      Sample sample{slot, crossing, prime, coefs, x,
                    int_model_[slot].step(x, prime, coefs),
                    double_model_[slot].step(x, prime, coefs), 0};
      expected_.push_back({cycle_ + kLatency - 1, sample});
    } else {
      dut_->pz_in_valid = 0;
      dut_->pz_in_slot = cycle_ % kSlots;
      dut_->pz_in_sample = cycle_ & kSampleMax;
      dut_->pz_in_prime = cycle_ & 1;
    }
    tick();
    check_output();
    ++cycle_;
  }

  void flush() {
    for (int i = 0; i < kLatency + 1; ++i) cycle(-1, 0, 0, false, kPass);
  }

  std::vector<Sample> samples;
  int mismatches = 0;
  int valid_errors = 0;

 private:
  struct Due {
    uint64_t cycle;
    Sample sample;
  };

  // Inputs settle in their own time step, ahead of the edge that samples them
  void tick() {
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
  }

  void check_output() {
    const bool due = !expected_.empty() && expected_.front().cycle == cycle_;
    if (dut_->pz_out_valid != due) {
      if (++valid_errors <= 5) {
        std::printf("cycle %llu: valid %d, expected %d\n",
                    static_cast<unsigned long long>(cycle_), dut_->pz_out_valid, due);
      }
    }
    if (!due) return;
    Sample sample = expected_.front().sample;
    sample.y_hw = dut_->pz_out_y;
    expected_.pop_front();
    if (dut_->pz_out_slot != static_cast<unsigned>(sample.slot) ||
        dut_->pz_out_y != static_cast<uint64_t>(sample.y_int)) {
      if (++mismatches <= 10) {
        std::printf("slot %d crossing %d: y %u slot %u, expected %lld\n", sample.slot,
                    sample.crossing, dut_->pz_out_y, dut_->pz_out_slot,
                    static_cast<long long>(sample.y_int));
      }
    }
    samples.push_back(sample);
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdky_pz_filter> dut_;
  std::array<IntFilter, kSlots> int_model_{};
  std::array<DoubleFilter, kSlots> double_model_{};
  std::deque<Due> expected_;
  uint64_t cycle_ = 0;
};

int passed = 0;
int failed = 0;

void report(bool ok, const char* name, const char* detail) {
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name, detail);
  (ok ? passed : failed)++;
}

Coefs random_coefs(std::mt19937& rng) {
  std::uniform_real_distribution<double> zero(0.5, 0.95);
  std::uniform_real_distribution<double> pole(0.0, 0.8);
  const double a = zero(rng);
  const double b = pole(rng);
  const uint32_t a_code = static_cast<uint32_t>(std::lround(a * 65536.0));
  const uint32_t b_code = static_cast<uint32_t>(std::lround(b * 65536.0));
  const double gain = (1.0 - b_code / 65536.0) / (1.0 - a_code / 65536.0);
  return {a_code, b_code, static_cast<uint32_t>(std::lround(gain * 1024.0))};
}

// Next input sample of a slot: baseline, Gaussian noise and shaped pulses
int next_sample(SlotStimulus& slot, std::mt19937& rng) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::normal_distribution<double> gauss(0.0, 1.0);
  if (uniform(rng) < slot.pulse_rate) {
    const double amplitude = slot.max_amplitude * (0.02 + 0.98 * uniform(rng));
    std::vector<double> shape;
    shape.push_back(0.6 * amplitude);
    for (double tail = amplitude; tail > 0.01; tail *= slot.tail) shape.push_back(tail);
    if (slot.pending.size() < shape.size()) slot.pending.resize(shape.size(), 0.0);
    for (size_t i = 0; i < shape.size(); ++i) slot.pending[i] += shape[i];
  }
  double value = slot.baseline + slot.noise * gauss(rng);
  if (!slot.pending.empty()) {
    value += slot.pending.front();
    slot.pending.erase(slot.pending.begin());
  }
  return std::clamp(static_cast<int>(std::lround(value)), 0, kSampleMax);
}

// Pulse trains on eleven slots, with idle crossings, re-primes and a coefficient change
void run_trains(Bench& bench, int crossings) {
  std::mt19937 rng(7);
  std::array<SlotStimulus, kSlots> slots;
  const std::array<Coefs, 5> fixed = {kPass, kShort, kLong, kShort, kLong};
  for (int s = 0; s < kSlots; ++s) {
    slots[s].coefs = s < 5 ? fixed[s] : random_coefs(rng);
    slots[s].tail = slots[s].coefs.a ? slots[s].coefs.a / 65536.0 : 0.9;
    slots[s].baseline = 1000.0 + 50.0 * s;
    const double gain = slots[s].coefs.g / 1024.0;
    slots[s].max_amplitude = std::min(2000.0, 6000.0 / std::max(gain, 1.0));
  }
  bench.reset();
  for (int crossing = 0; crossing < crossings; ++crossing) {
    const bool idle = (crossing % 5000) >= 4990;
    if (crossing == crossings / 2) {
      slots[5].coefs = random_coefs(rng);
      slots[5].tail = slots[5].coefs.a / 65536.0;
      slots[1].coefs = kLong;  // tail no longer matched, so keep the undershoot small
      slots[1].max_amplitude = 300.0;
    }
    for (int s = 0; s < kSlots; ++s) {
      const bool prime = crossing == 0 || (s == 3 && crossing % 3000 == 1500);
      if (idle) {
        bench.cycle(-1, crossing, 0, false, kPass);
      } else {
        bench.cycle(s, crossing, next_sample(slots[s], rng), prime, slots[s].coefs);
      }
    }
  }
  bench.flush();
}

struct FullScaleSlot {
  Coefs coefs;
  double tail;
  int baseline;
  double amplitude;
};

// The last two slots carry a tail shorter than the zero cancels, so the output
// undershoots into the lower clamp.
FullScaleSlot full_scale_slot(int slot) {
  const std::array<Coefs, 3> sets = {kPass, kShort, kLong};
  if (slot >= 9) return {kLong, 0.5, 20, 40000.0 + 4000.0 * slot};
  const Coefs& coefs = sets[slot % 3];
  return {coefs, coefs.a ? coefs.a / 65536.0 : 0.9, 300, 40000.0 + 4000.0 * slot};
}

// Full-scale pulses on a quiet baseline, noise off
void run_full_scale(Bench& bench, std::vector<int>& worst_offset, int crossings) {
  const int period = 400;
  bench.reset();
  for (int crossing = 0; crossing < crossings; ++crossing) {
    for (int s = 0; s < kSlots; ++s) {
      const FullScaleSlot slot = full_scale_slot(s);
      const int start = 50 + 7 * s;
      const int age = (crossing - start) % period;
      double value = slot.baseline;
      if (crossing >= start && age <= 300) {
        // clips the ADC for a while
        value += age == 0 ? 0.6 * slot.amplitude : slot.amplitude * std::pow(slot.tail, age - 1);
      }
      const int x = std::min(static_cast<int>(std::lround(value)), kSampleMax);
      bench.cycle(s, crossing, x, crossing == 0, slot.coefs);
    }
  }
  bench.flush();
  worst_offset.assign(kSlots, 0);
  for (const Sample& sample : bench.samples) {
    const FullScaleSlot slot = full_scale_slot(sample.slot);
    const int start = 50 + 7 * sample.slot;
    if (sample.crossing < start) continue;
    const int age = (sample.crossing - start) % period;
    // input back at the baseline and 20 pole time steps after it
    const int quiet =
        static_cast<int>(std::ceil(std::log(0.5 / slot.amplitude) / std::log(slot.tail))) + 2;
    if (age < quiet + 20) continue;
    const int offset =
        static_cast<int>(std::llabs(sample.y_hw - int64_t{slot.baseline} * 256));
    worst_offset[sample.slot] = std::max(worst_offset[sample.slot], offset);
  }
}

// Falling edges faster than the zero, on a pole as slow as the zero, so that the zero term is
// negative while the output stays far above the lower clamp. Returns the count of such samples.
int run_falling(Bench& bench, int crossings) {
  const Coefs slow = {64881, 64881, 1024};
  std::mt19937 rng(11);
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::array<int, kSlots> x1{};
  std::array<IntFilter, kSlots> model{};
  int negative = 0;
  bench.reset();
  for (int crossing = 0; crossing < crossings; ++crossing) {
    for (int s = 0; s < kSlots; ++s) {
      const int age = (crossing + 5 * s) % 60;
      const double pulse = 3000.0 * std::pow(0.7, age);
      const int x = std::clamp(static_cast<int>(std::lround(1000.0 + 50.0 * s + pulse +
                                                            20.0 * gauss(rng))),
                               0, kSampleMax);
      const bool prime = crossing == 0;
      const int64_t v8 = floor_shift(int64_t{x} * 65536 - int64_t{slow.a} * x1[s] + 128, 8);
      const int64_t y = model[s].step(x, prime, slow);
      negative += !prime && v8 < 0 && y > 0;
      x1[s] = x;
      bench.cycle(s, crossing, x, prime, slow);
    }
  }
  bench.flush();
  return negative;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  char detail[256];

  // PULSE TRAINS
  const int crossings = 20000;
  run_trains(bench, crossings);
  std::snprintf(detail, sizeof detail, "%zu samples, %d mismatches, %d valid errors",
                bench.samples.size(), bench.mismatches, bench.valid_errors);
  report(bench.mismatches == 0 && bench.valid_errors == 0 &&
             bench.samples.size() == static_cast<size_t>(kSlots) * (crossings - 40),
         "trains_bit_exact", detail);

  int64_t train_clamped = 0;
  for (const Sample& sample : bench.samples) {
    train_clamped += sample.y_hw == 0 || sample.y_hw == kYMax;
  }
  std::snprintf(detail, sizeof detail, "%lld outputs at a clamp",
                static_cast<long long>(train_clamped));
  report(train_clamped == 0, "trains_unclamped", detail);

  std::array<int, kSlots> total{};
  std::array<int, kSlots> within{};
  std::array<double, kSlots> worst{};
  for (const Sample& sample : bench.samples) {
    const double error = std::fabs(sample.y_hw / 256.0 - sample.y_double);
    total[sample.slot]++;
    if (error <= 1.0) within[sample.slot]++;
    worst[sample.slot] = std::max(worst[sample.slot], error);
  }
  for (int s = 0; s < kSlots; ++s) {
    const double fraction = total[s] ? static_cast<double>(within[s]) / total[s] : 0.0;
    std::snprintf(detail, sizeof detail, "slot %d, %.4f%% within 1 count, worst %.4f", s,
                  100.0 * fraction, worst[s]);
    report(total[s] > 0 && fraction >= 0.999, "trains_double", detail);
  }

  // DUMP FOR THE LFILTER COMPARISON
  for (const Sample& sample : bench.samples) {
    std::printf("y %d %d %d %u %u %u %d %lld\n", sample.slot, sample.crossing, sample.prime,
                sample.coefs.a, sample.coefs.b, sample.coefs.g, sample.x,
                static_cast<long long>(sample.y_hw));
  }

  // FULL-SCALE RECOVERY
  bench.samples.clear();
  bench.mismatches = 0;
  bench.valid_errors = 0;
  std::vector<int> worst_offset;
  run_full_scale(bench, worst_offset, 2000);
  std::snprintf(detail, sizeof detail, "%zu samples, %d mismatches, %d valid errors",
                bench.samples.size(), bench.mismatches, bench.valid_errors);
  report(bench.mismatches == 0 && bench.valid_errors == 0 && !bench.samples.empty(),
         "full_scale_bit_exact", detail);
  int64_t clamped_high = 0;
  int64_t clamped_low = 0;
  for (const Sample& sample : bench.samples) {
    clamped_high += sample.y_hw == kYMax;
    clamped_low += sample.y_hw == 0;
  }
  std::snprintf(detail, sizeof detail, "%lld outputs at the upper clamp, %lld at zero",
                static_cast<long long>(clamped_high), static_cast<long long>(clamped_low));
  report(clamped_high > 0 && clamped_low > 0, "full_scale_reaches_clamps", detail);
  for (int s = 0; s < kSlots; ++s) {
    std::snprintf(detail, sizeof detail, "slot %d, worst offset after decay %.3f counts", s,
                  worst_offset[s] / 256.0);
    report(worst_offset[s] <= 256, "full_scale_recovery", detail);
  }

  // FALLING EDGES
  bench.samples.clear();
  bench.mismatches = 0;
  bench.valid_errors = 0;
  const int negative = run_falling(bench, 3000);
  std::snprintf(detail, sizeof detail,
                "%zu samples, %d with a negative zero term and a positive output, %d mismatches, "
                "%d valid errors",
                bench.samples.size(), negative, bench.mismatches, bench.valid_errors);
  report(bench.mismatches == 0 && bench.valid_errors == 0 && negative > 1000,
         "falling_bit_exact", detail);

  std::printf("harness: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
