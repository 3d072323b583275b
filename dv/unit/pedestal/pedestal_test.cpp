#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdky_pedestal_tracker.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 11;
constexpr int kReadOffset = 5;  // read and update cycle after the slot's filter input
constexpr int kGateDelay = 7;
constexpr int64_t kAccMax = (int64_t{1} << 24) - 1;
constexpr int64_t kNoiseMax = 65535;
constexpr int kSampleMax = 16383;
constexpr int kAcquireUpdates = 64;
constexpr int kStuckLimit = 16;
constexpr int kFastK = 4;

int64_t floor_div(int64_t value, int64_t unit) {
  return value >= 0 ? value / unit : -((-value + unit - 1) / unit);
}

// Stimulus of one run, per crossing and slot
struct Scenario {
  int crossings = 0;
  std::vector<bool> active;                   // run mode not OFF
  std::vector<int> k;                         // PEDESTAL.K of the crossing
  int noise_default = 1000;
  int64_t threshold = 4 << 10;                // over threshold of D, units 2^-10
  std::array<std::vector<int64_t>, kSlots> y;  // U14.8
  std::array<std::vector<double>, kSlots> truth;  // true baseline in counts
  std::array<std::vector<bool>, kSlots> masked;
  std::array<std::vector<bool>, kSlots> saturated;
  std::array<std::vector<bool>, kSlots> skip;     // calibration window or decimation
  std::array<std::vector<bool>, kSlots> stretch;  // neighbour hits around the crossing

  void resize(int count) {
    crossings = count;
    active.assign(count, true);
    k.assign(count, 8);
    for (int s = 0; s < kSlots; ++s) {
      y[s].assign(count, 0);
      truth[s].assign(count, 0.0);
      masked[s].assign(count, false);
      saturated[s].assign(count, false);
      skip[s].assign(count, false);
      stretch[s].assign(count, false);
    }
  }
};

enum class Action { kSkip, kUpdate, kLoad };

// Pedestal and noise of one slot as the specification states them
struct SlotModel {
  struct Acquisition {
    int start;
    int prime = -1;
    int count = 0;
    int run = 0;
    bool reload = false;
    bool ended = false;
  };

  int64_t acc = 0;
  int64_t acc_rem = 0;
  int64_t noise = 0;
  int64_t noise_rem = 0;
  double ped_double = 0.0;  // exponential average in double precision, counts
  std::vector<Acquisition> acquisitions;

  Acquisition* owner(int crossing) {
    for (auto it = acquisitions.rbegin(); it != acquisitions.rend(); ++it) {
      if (it->start <= crossing) return &*it;
    }
    return nullptr;
  }

  bool acquiring(int crossing) {
    const Acquisition* acquisition = owner(crossing);
    return acquisition && !acquisition->ended;
  }

  void load(int64_t y_scaled, int64_t noise_default) {
    acc = y_scaled;
    acc_rem = 8;
    noise = noise_default;
    noise_rem = 8;
    ped_double = y_scaled / 1024.0;
  }

  void average(int64_t y_scaled, int k) {
    const int64_t unit = int64_t{1} << k;
    const int64_t error = y_scaled - acc;
    const int64_t u = error + acc_rem;
    acc = std::min(acc + floor_div(u, unit), kAccMax);
    acc_rem = u - floor_div(u, unit) * unit;
    const int64_t deviation = std::min<int64_t>(std::llabs(error), 65535);
    const int64_t un = (deviation - noise) + noise_rem;
    noise = std::min(noise + floor_div(un, unit), kNoiseMax);
    noise_rem = un - floor_div(un, unit) * unit;
    ped_double += (y_scaled / 1024.0 - ped_double) / unit;
  }

  Action update(int crossing, int64_t y, bool gate, bool over, bool saturated, bool masked,
                bool skip, int k, int64_t noise_default) {
    const int64_t y_scaled = y * 4;
    const bool clean = !masked && !saturated;
    Acquisition* acquisition = owner(crossing);
    if (acquisition && !acquisition->ended) {
      if (acquisition->prime < 0) {
        if (!clean) return Action::kSkip;
        acquisition->prime = crossing;
        load(y_scaled, noise_default);
        return Action::kLoad;
      }
      if (acquisition->reload) {
        if (!clean) return Action::kSkip;
        acquisition->reload = false;
        acquisition->count = 0;
        acquisition->run = 0;
        load(y_scaled, noise_default);
        return Action::kLoad;
      }
      if (!clean) {
        acquisition->run = 0;
        return Action::kSkip;
      }
      if (over) {
        if (++acquisition->run == kStuckLimit) {
          acquisition->reload = true;
          acquisition->run = 0;
        }
        return Action::kSkip;
      }
      acquisition->run = 0;
      average(y_scaled, kFastK);
      if (++acquisition->count == kAcquireUpdates) acquisition->ended = true;
      return Action::kUpdate;
    }
    if (gate || !clean || skip) return Action::kSkip;
    average(y_scaled, std::clamp(k, 4, 12));
    return Action::kUpdate;
  }
};

struct Read {
  int slot;
  int crossing;
  int64_t acc;
  int64_t noise;
  bool acquiring;
};

int passed = 0;
int failed = 0;

void report(bool ok, const char* name, const char* detail) {
  std::printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name, detail);
  (ok ? passed : failed)++;
}

class Bench {
 public:
  Bench(int argc, char** argv) : context_(std::make_unique<VerilatedContext>()) {
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vdky_pedestal_tracker>(context_.get());
  }

  ~Bench() { dut_->final(); }

  // Runs a scenario from reset; reads holds what the hardware returned.
  void run(const Scenario& scenario) {
    const int crossings = scenario.crossings;
    models_ = {};
    reads.clear();
    actions.clear();
    mismatches = 0;
    for (int s = 0; s < kSlots; ++s) {
      over_[s].assign(crossings, false);
      prime_[s].assign(crossings, false);
      filter_pending_[s] = false;
    }
    reset();

    const int64_t last_cycle = int64_t{11} * (crossings + kGateDelay + 1) + kReadOffset;
    for (int64_t cycle = 0; cycle < last_cycle; ++cycle) {
      clear_inputs();

      // ACQUISITION START AND FILTER PRIME
      const int start_slot = cycle % kSlots;
      const int start_crossing = static_cast<int>(cycle / kSlots);
      if (start_crossing < crossings && scenario.active[start_crossing]) {
        const int t = start_crossing;
        const int s = start_slot;
        const bool previous_off = t == 0 || !scenario.active[t - 1];
        const bool unmask = !scenario.masked[s][t] && t > 0 && scenario.masked[s][t - 1];
        if (previous_off || unmask) {
          dut_->pt_start_valid = 1;
          dut_->pt_start_slot = s;
          models_[s].acquisitions.push_back({t});
          filter_pending_[s] = true;
        }
        if (filter_pending_[s] && !scenario.masked[s][t] && !scenario.saturated[s][t]) {
          prime_[s][t] = true;
          filter_pending_[s] = false;
        }
      }

      // READ AND UPDATE
      bool reading = false;
      Read expected{};
      if (cycle >= kReadOffset) {
        const int s = (cycle - kReadOffset) % kSlots;
        const int t = static_cast<int>((cycle - kReadOffset) / kSlots);
        SlotModel& model = models_[s];
        if (t < crossings && scenario.active[t]) {
          reading = true;
          expected = {s, t, model.acc, model.noise, model.acquiring(t)};
          dut_->pt_rd_valid = 1;
          dut_->pt_rd_slot = s;
          dut_->pt_rb_slot = s;
          const int64_t diff = scenario.y[s][t] * 4 - model.acc;
          over_[s][t] = !scenario.masked[s][t] && diff > scenario.threshold;
          read_doubles.push_back(model.ped_double);
        }
        const int u = t - kGateDelay;
        if (u >= 0 && u < crossings && scenario.active[u]) {
          bool gate = scenario.stretch[s][u];
          for (int w = std::max(0, u - 2); w <= std::min(crossings - 1, u + 2); ++w) {
            gate = gate || over_[s][w];
          }
          dut_->pt_upd_valid = 1;
          dut_->pt_upd_slot = s;
          dut_->pt_upd_select = 1u << s;
          dut_->pt_upd_y = scenario.y[s][u];
          dut_->pt_upd_prime = prime_[s][u];
          dut_->pt_upd_gate = gate;
          dut_->pt_upd_over = over_[s][u];
          dut_->pt_upd_saturated = scenario.saturated[s][u];
          dut_->pt_upd_masked = scenario.masked[s][u];
          dut_->pt_upd_skip = scenario.skip[s][u];
          dut_->pt_upd_k = scenario.k[u];
          dut_->pt_upd_noise_default = scenario.noise_default;
          actions.push_back(model.update(u, scenario.y[s][u], gate, over_[s][u],
                                         scenario.saturated[s][u], scenario.masked[s][u],
                                         scenario.skip[s][u], scenario.k[u],
                                         scenario.noise_default));
        }
      }

      // READBACK BEFORE THE EDGE
      dut_->eval();
      if (reading) {
        compare("readback", expected, dut_->pt_rb_acc, dut_->pt_rb_noise,
                dut_->pt_rb_acquiring);
      }

      tick();

      // READ PORT AFTER THE EDGE
      if (reading) {
        compare("read", expected, dut_->pt_rd_acc, dut_->pt_rd_noise, dut_->pt_rd_acquiring);
        reads.push_back(expected);
      }
    }
  }

  std::vector<Read> reads;
  std::vector<double> read_doubles;
  std::vector<Action> actions;
  int mismatches = 0;

 private:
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

  void reset() {
    clear_inputs();
    dut_->clk = 0;
    dut_->test_mode = 0;
    dut_->rst_n = 0;
    dut_->eval();
    tick();
    dut_->rst_n = 1;
    dut_->eval();
    read_doubles.clear();
  }

  void clear_inputs() {
    dut_->pt_start_valid = 0;
    dut_->pt_rd_valid = 0;
    dut_->pt_upd_valid = 0;
    dut_->pt_upd_prime = 0;
    dut_->pt_load_cut = 0;
  }

  void compare(const char* port, const Read& expected, uint64_t acc, uint64_t noise,
               bool acquiring) {
    if (acc == static_cast<uint64_t>(expected.acc) &&
        noise == static_cast<uint64_t>(expected.noise) && acquiring == expected.acquiring) {
      return;
    }
    if (++mismatches <= 10) {
      std::printf("%s slot %d crossing %d: A %llu N %llu acquiring %d, expected %lld %lld %d\n",
                  port, expected.slot, expected.crossing, static_cast<unsigned long long>(acc),
                  static_cast<unsigned long long>(noise), acquiring,
                  static_cast<long long>(expected.acc), static_cast<long long>(expected.noise),
                  expected.acquiring);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdky_pedestal_tracker> dut_;
  std::array<SlotModel, kSlots> models_{};
  std::array<std::vector<bool>, kSlots> over_;
  std::array<std::vector<bool>, kSlots> prime_;
  std::array<bool, kSlots> filter_pending_{};
};

int64_t to_y(double counts) {
  const int64_t sample = std::clamp<int64_t>(std::llround(counts), 0, kSampleMax);
  return sample << 8;
}

// Baseline with Gaussian noise and drift, gated stretches that carry pulses
// Fast drift: a 1.5-count swing over 40000 crossings (1 ms) and a 2e-5 count per crossing ramp.
// Slow drift: a ramp of 2.5e-6 counts per crossing (1 count in 10 ms) and a 1.5-count swing
// over 4e6 crossings.
Scenario accuracy_scenario(int k, int crossings, unsigned seed, bool slow = false) {
  std::mt19937 rng(seed);
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  Scenario scenario;
  scenario.resize(crossings);
  scenario.k.assign(crossings, k);
  for (int s = 0; s < kSlots; ++s) {
    const double base = 200.0 + 45.0 * s;
    const double phase = 6.28318 * uniform(rng);
    int stretch_left = 0;
    double pulse = 0.0;
    for (int t = 0; t < crossings; ++t) {
      const double truth = slow ? base + 1.5 * std::sin(phase + 6.28318 * t / 4.0e6) + 2.5e-6 * t
                                : base + 1.5 * std::sin(phase + 6.28318 * t / 40000.0) + 2.0e-5 * t;
      double value = truth + 1.2 * gauss(rng);
      if (stretch_left == 0 && uniform(rng) < 0.003) {
        stretch_left = 5 + static_cast<int>(uniform(rng) * 25);
        pulse = 20.0 + 3000.0 * uniform(rng);
      }
      if (stretch_left > 0) {
        scenario.stretch[s][t] = true;
        value += pulse;
        pulse *= 0.7;
        --stretch_left;
      }
      scenario.truth[s][t] = truth;
      scenario.y[s][t] = to_y(value);
      scenario.saturated[s][t] = value >= kSampleMax;
    }
  }
  return scenario;
}

struct Accuracy {
  double bias = 0.0;
  double rms = 0.0;
  double bias_double = 0.0;
  double rms_double = 0.0;
  double within_lsb = 0.0;
  double noise_rms = 0.0;
  long samples = 0;
};

Accuracy measure(const Bench& bench, const Scenario& scenario, int warmup) {
  Accuracy result;
  double sum = 0.0, sum_sq = 0.0, sum_double = 0.0, sum_sq_double = 0.0, noise = 0.0;
  long within = 0;
  for (size_t i = 0; i < bench.reads.size(); ++i) {
    const Read& read = bench.reads[i];
    if (read.crossing < warmup || read.acquiring) continue;
    const double truth = scenario.truth[read.slot][read.crossing];
    const double error = read.acc / 1024.0 - truth;
    const double error_double = bench.read_doubles[i] - truth;
    sum += error;
    sum_sq += error * error;
    sum_double += error_double;
    sum_sq_double += error_double * error_double;
    within += std::fabs(read.acc / 1024.0 - bench.read_doubles[i]) <= 1.0;
    noise += 1.25 * read.noise / 1024.0;
    ++result.samples;
  }
  if (result.samples == 0) return result;
  const double n = static_cast<double>(result.samples);
  result.bias = sum / n;
  result.rms = std::sqrt(sum_sq / n);
  result.bias_double = sum_double / n;
  result.rms_double = std::sqrt(sum_sq_double / n);
  result.within_lsb = within / n;
  result.noise_rms = noise / n;
  return result;
}

int last_acquiring_crossing(const Bench& bench, int slot) {
  int last = -1;
  for (const Read& read : bench.reads) {
    if (read.slot == slot && read.acquiring) last = read.crossing;
  }
  return last;
}

const Read* read_of(const Bench& bench, int slot, int crossing) {
  for (const Read& read : bench.reads) {
    if (read.slot == slot && read.crossing == crossing) return &read;
  }
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  char detail[320];

  // +part=accuracy_k12 runs the k = 12 accuracy run for its RMS target alone, which misses and
  // is listed on its own. Its fixed-point and bias checks run in the main part.
  const char* part_arg = Verilated::commandArgsPlusMatch("part=");
  const std::string part = part_arg[0] ? std::string(part_arg).substr(6) : "main";
  const bool rms_k12 = part == "accuracy_k12";
  if (!rms_k12 && part != "main") {
    std::printf("FAIL unknown part '%s'\n", part.c_str());
    return 1;
  }
  const std::vector<int> accuracy_k = rms_k12 ? std::vector<int>{12} : std::vector<int>{4, 8, 12};

  // ACCURACY FOR EACH K
  for (const int k : accuracy_k) {
    const int crossings = k == 12 ? 90000 : 40000;
    const Scenario scenario = accuracy_scenario(k, crossings, 100 + k);
    bench.run(scenario);
    const Accuracy accuracy = measure(bench, scenario, 100 + (8 << k));
    std::snprintf(detail, sizeof detail,
                  "k %d, %ld reads, bias %+.3f rms %.3f counts (double %+.3f rms %.3f), "
                  "noise estimate %.2f counts rms",
                  k, accuracy.samples, accuracy.bias, accuracy.rms, accuracy.bias_double,
                  accuracy.rms_double, accuracy.noise_rms);
    if (rms_k12) {
      report(accuracy.samples > 0 && accuracy.rms <= 0.3, "accuracy_rms", detail);
      break;
    }
    if (k == 12) {
      report(accuracy.samples > 0 && std::fabs(accuracy.bias) < 0.2, "accuracy_bias", detail);
    } else {
      report(accuracy.samples > 0 && std::fabs(accuracy.bias) < 0.2 && accuracy.rms <= 0.3,
             "accuracy_target", detail);
    }
    std::snprintf(detail, sizeof detail, "k %d, %zu reads, %d mismatches", k,
                  bench.reads.size(), bench.mismatches);
    report(bench.mismatches == 0, "accuracy_bit_exact", detail);
    std::snprintf(detail, sizeof detail,
                  "k %d, %.4f%% of reads within 1 count of the double-precision average", k,
                  100.0 * accuracy.within_lsb);
    report(accuracy.samples > 0 && accuracy.within_lsb >= 0.999, "accuracy_double", detail);
  }

  // ACCURACY UNDER SLOW DRIFT
  for (const int k : {4, 8, 12}) {
    if (rms_k12) break;
    const int crossings = k == 12 ? 90000 : 40000;
    const Scenario scenario = accuracy_scenario(k, crossings, 200 + k, true);
    bench.run(scenario);
    std::snprintf(detail, sizeof detail, "k %d, %zu reads, %d mismatches", k,
                  bench.reads.size(), bench.mismatches);
    report(bench.mismatches == 0, "slow_drift_bit_exact", detail);
    const Accuracy accuracy = measure(bench, scenario, 100 + (8 << k));
    std::snprintf(detail, sizeof detail,
                  "k %d, %ld reads, bias %+.3f rms %.3f counts (double %+.3f rms %.3f)", k,
                  accuracy.samples, accuracy.bias, accuracy.rms, accuracy.bias_double,
                  accuracy.rms_double);
    report(accuracy.samples > 0 && std::fabs(accuracy.bias) < 0.2 && accuracy.rms <= 0.3,
           "slow_drift_target", detail);
  }

  if (rms_k12) {
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
  }

  // ACQUISITION FROM ZERO
  {
    Scenario scenario;
    scenario.resize(300);
    std::mt19937 rng(3);
    std::normal_distribution<double> gauss(0.0, 1.2);
    for (int s = 0; s < kSlots; ++s) {
      for (int t = 0; t < scenario.crossings; ++t) {
        scenario.truth[s][t] = 400.0;
        scenario.y[s][t] = to_y(400.0 + gauss(rng));
      }
    }
    bench.run(scenario);
    std::snprintf(detail, sizeof detail, "%zu reads, %d mismatches", bench.reads.size(),
                  bench.mismatches);
    report(bench.mismatches == 0, "acquire_bit_exact", detail);
    int loads = 0;
    int updates = 0;
    for (const Action action : bench.actions) {
      loads += action == Action::kLoad;
      updates += action == Action::kUpdate;
    }
    bool ended = true;
    double worst = 0.0;
    int last = 0;
    for (int s = 0; s < kSlots; ++s) {
      last = std::max(last, last_acquiring_crossing(bench, s));
      const Read* final_read = read_of(bench, s, scenario.crossings - 1);
      ended = ended && final_read && !final_read->acquiring;
      if (final_read) worst = std::max(worst, std::fabs(final_read->acc / 1024.0 - 400.0));
    }
    std::snprintf(detail, sizeof detail,
                  "%d loads, last acquiring crossing %d, pedestal within %.3f counts of 400",
                  loads, last, worst);
    report(loads == kSlots && ended && last > kAcquireUpdates && last < 200 && worst < 1.0,
           "acquire_from_zero", detail);
  }

  // LOW FIRST SAMPLE
  {
    Scenario scenario;
    scenario.resize(400);
    std::mt19937 rng(5);
    std::normal_distribution<double> gauss(0.0, 1.2);
    const int unmask = 20;
    for (int s = 0; s < kSlots; ++s) {
      for (int t = 0; t < scenario.crossings; ++t) {
        scenario.truth[s][t] = 400.0;
        scenario.masked[s][t] = t < unmask;
        scenario.y[s][t] = to_y(t == unmask ? 100.0 : 400.0 + gauss(rng));
      }
    }
    bench.run(scenario);
    std::snprintf(detail, sizeof detail, "%zu reads, %d mismatches", bench.reads.size(),
                  bench.mismatches);
    report(bench.mismatches == 0, "low_first_bit_exact", detail);
    int loads = 0;
    for (const Action action : bench.actions) loads += action == Action::kLoad;
    bool reloaded = true;
    bool ended = true;
    double worst = 0.0;
    for (int s = 0; s < kSlots; ++s) {
      const Read* low = read_of(bench, s, unmask + 10);
      reloaded = reloaded && low && std::llabs(low->acc - (100 << 10)) < 1024;
      const Read* final_read = read_of(bench, s, scenario.crossings - 1);
      ended = ended && final_read && !final_read->acquiring;
      if (final_read) worst = std::max(worst, std::fabs(final_read->acc / 1024.0 - 400.0));
    }
    std::snprintf(detail, sizeof detail,
                  "%d loads for %d slots, low load seen %d, pedestal within %.3f counts of "
                  "400 at the end",
                  loads, kSlots, reloaded, worst);
    report(loads == 2 * kSlots && reloaded && ended && worst < 1.0, "low_first_sample", detail);
  }

  // SATURATED SAMPLE IN A GATED STRETCH
  {
    Scenario scenario;
    scenario.resize(600);
    std::mt19937 rng(9);
    std::normal_distribution<double> gauss(0.0, 1.2);
    for (int s = 0; s < kSlots; ++s) {
      for (int t = 0; t < scenario.crossings; ++t) {
        double value = 400.0 + gauss(rng);
        if (t >= 300 && t <= 320) scenario.stretch[s][t] = true;
        if (t == 310 || t == 450) value = kSampleMax;
        scenario.truth[s][t] = 400.0;
        scenario.y[s][t] = to_y(value);
        scenario.saturated[s][t] = value >= kSampleMax;
      }
    }
    bench.run(scenario);
    std::snprintf(detail, sizeof detail, "%zu reads, %d mismatches", bench.reads.size(),
                  bench.mismatches);
    report(bench.mismatches == 0, "saturated_bit_exact", detail);
    bool held = true;
    for (int s = 0; s < kSlots; ++s) {
      // reads of t see updates up to t - 8
      const Read* before = read_of(bench, s, 300 + 7);
      const Read* after = read_of(bench, s, 320 + 8);
      const Read* before_lone = read_of(bench, s, 450 + 7);
      const Read* after_lone = read_of(bench, s, 450 + 8);
      held = held && before && after && before_lone && after_lone && !before->acquiring &&
             before->acc == after->acc && before->noise == after->noise &&
             before_lone->acc == after_lone->acc && before_lone->noise == after_lone->noise;
    }
    report(held, "saturated_in_gate",
           held ? "no update across the stretch or on the lone saturated sample"
                : "pedestal or noise moved");
  }

  // RANDOM MASKS, MODES, FLAGS AND K
  {
    std::mt19937 rng(11);
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    std::normal_distribution<double> gauss(0.0, 1.2);
    Scenario scenario;
    scenario.resize(20000);
    scenario.noise_default = 700;
    int k = 6;
    for (int t = 0; t < scenario.crossings; ++t) {
      if (uniform(rng) < 0.002) k = static_cast<int>(uniform(rng) * 16);  // 0..15, clamped
      scenario.k[t] = k;
      scenario.active[t] = (t % 3000) < 2960;
    }
    for (int s = 0; s < kSlots; ++s) {
      bool masked = false;
      double level = 300.0 + 30.0 * s;
      for (int t = 0; t < scenario.crossings; ++t) {
        if (uniform(rng) < (masked ? 0.05 : 0.004)) masked = !masked;
        if (uniform(rng) < 0.001) level = 50.0 + 2000.0 * uniform(rng);
        double value = level + gauss(rng);
        if (uniform(rng) < 0.02) value += 30.0 * uniform(rng) * uniform(rng) * 100.0;
        if (uniform(rng) < 0.005) value = kSampleMax;
        scenario.truth[s][t] = level;
        scenario.y[s][t] = to_y(value);
        scenario.masked[s][t] = masked;
        scenario.saturated[s][t] = value >= kSampleMax;
        scenario.skip[s][t] = uniform(rng) < 0.1;
        scenario.stretch[s][t] = uniform(rng) < 0.05;
      }
    }
    bench.run(scenario);
    int loads = 0;
    for (const Action action : bench.actions) loads += action == Action::kLoad;
    std::snprintf(detail, sizeof detail, "%zu reads, %d loads, %d mismatches",
                  bench.reads.size(), loads, bench.mismatches);
    report(bench.mismatches == 0 && loads > 100, "random_bit_exact", detail);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
