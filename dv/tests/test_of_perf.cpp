// Precision, resolution and volume of the optimal-filter records, with coefficients made for
// the bench's pulse shape.

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "of_coef.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

constexpr int LATENCY = 64;
constexpr double NS_PER_CROSSING = 25;

// Variance of one sample: the Gaussian noise and the rounding to whole counts
double sample_variance(const Bench& bench) { return bench.adc.noise_rms * bench.adc.noise_rms + 1.0 / 12; }

int sign_extend(uint32_t value, int bits) {
  const uint32_t top = 1u << (bits - 1);
  return int((value & ((1u << bits) - 1)) ^ top) - int(top);
}

struct RecordFields {
  int energy, tau;
  bool time_invalid, saturated;
};

RecordFields fields(uint32_t word) {
  return {sign_extend(word >> 14, 18), sign_extend(word >> 2, 12), bool(word >> 1 & 1), bool(word & 1)};
}

// Shipped channels and records of a frame with OF, read from its bitmap and its OF section
struct FrameRecords {
  std::vector<int> channels;
  std::vector<uint32_t> records;
};

FrameRecords frame_records(const dky::Params& params, const std::vector<uint32_t>& words) {
  FrameRecords out;
  const int n = int(words[0] & 0xFF);
  for (int w = 0; w < params.bitmap_words(); w++)
    for (int j = 0; j < 32; j++)
      if (words[size_t(3 + w)] >> j & 1) out.channels.push_back(32 * w + j);
  if (int(out.channels.size()) != n || words.size() < size_t(n) + 2) throw dky::Failure("frame bitmap disagrees with H0");
  out.records.assign(words.end() - 2 - n, words.end() - 2);
  return out;
}

// Frame length by the frame format, from its H0 alone
size_t frame_length(const dky::Params& params, uint32_t h0) {
  const size_t n = h0 & 0xFF, window = h0 >> 16 & 0xF;
  const bool of = h0 >> 8 & 1, records_only = h0 >> 9 & 1;
  size_t words = 3 + size_t(params.bitmap_words()) + (2 * n + 31) / 32 + 2;
  if (!records_only) words += (14 * n * window + 31) / 32;
  if (of) words += n;
  return words;
}

// SHAPED PULSES
// A pulse of any phase is laid through forced samples, which carry the bench's own baseline
// and noise, over the crossings of its window and its tail
constexpr int PULSE_SPAN = 130;

void lay_pulse(Bench& bench, const dky::PulseShape& shape, int channel, double start, double amplitude) {
  const int64_t first = int64_t(std::floor(start)) - 1;
  for (int64_t t = first; t <= first + PULSE_SPAN; t++) {
    const double value = bench.adc.true_baseline(channel, t) + bench.random.gaussian(bench.adc.noise_rms) +
                         amplitude * shape.value(double(t) - start);
    bench.adc.forced[{channel, t}] = uint16_t(std::clamp(std::lround(value), 0L, 16383L));
  }
}

}  // namespace

// COEFFICIENTS ALONE
// Every window and offset: the constraints of the specification on the weights before and
// after quantization, and the noise gain against the projection of the pulse on the fitted
// columns. A pulse without noise, on a baseline, then goes through the record arithmetic.
DKY_TEST(of_coefficients) {
  const dky::PulseShape shape(bench.adc);
  auto dot = [](const std::vector<double>& x, const std::vector<double>& y) {
    double sum = 0;
    for (size_t i = 0; i < x.size(); i++) sum += x[i] * y[i];
    return sum;
  };
  int checked = 0;
  for (int window = 3; window <= 8; window++) {
    for (int offset = 0; offset < window; offset++) {
      const dky::OfDesign design = dky::of_design(shape, window, offset);
      const std::vector<double> ones(size_t(window), 1);
      const std::string name = "W = " + std::to_string(window) + ", off = " + std::to_string(offset);
      const double constraints[6][2] = {{dot(design.a, design.g), 1},     {dot(design.a, design.slope), 0},
                                        {dot(design.a, ones), 0},         {dot(design.b, design.g), 0},
                                        {dot(design.b, design.slope), -1}, {dot(design.b, ones), 0}};
      for (const auto& [value, want] : constraints)
        if (std::fabs(value - want) > 1e-9) bench.error(name + ": a constraint misses by " + std::to_string(value - want));
      const double projected_a = dky::of_projected_gain(design.g, design.slope);
      const double projected_b = dky::of_projected_gain(design.slope, design.g);
      if (std::fabs(design.gain_a / projected_a - 1) > 1e-9 || std::fabs(design.gain_b / projected_b - 1) > 1e-9)
        bench.error(name + ": noise gain differs from the projection");
      if (!dky::of_fits(design)) {
        double largest = 0;
        for (double value : design.a) largest = std::max(largest, std::fabs(value));
        for (double value : design.b) largest = std::max(largest, std::fabs(value));
        std::printf("%s: no S3.12 set, largest weight %.3f (noise gain of A %.1f)\n", name.c_str(), largest,
                    design.gain_a);
        continue;
      }

      // Quantized: sums exactly 0, the other constraints within the rounding of W weights
      const dky::OfSet set = dky::of_quantize(design);
      long sum_a = 0, sum_b = 0;
      double pulse_a = 0, slope_a = 0, pulse_b = 0, slope_b = 0, bound = 0;
      for (int i = 0; i < window; i++) {
        sum_a += set.a[size_t(i)];
        sum_b += set.b[size_t(i)];
        pulse_a += set.a[size_t(i)] * design.g[size_t(i)];
        slope_a += set.a[size_t(i)] * design.slope[size_t(i)];
        pulse_b += set.b[size_t(i)] * design.g[size_t(i)];
        slope_b += set.b[size_t(i)] * design.slope[size_t(i)];
        bound += 1.5 * (std::fabs(design.g[size_t(i)]) + std::fabs(design.slope[size_t(i)]));
      }
      if (sum_a != 0 || sum_b != 0) bench.error(name + ": raw sums are not 0");
      const double errors[4] = {pulse_a - 4096, slope_a, pulse_b, slope_b + 4096};
      for (double error : errors)
        if (std::fabs(error) > bound) bench.error(name + ": a quantized constraint misses by " + std::to_string(error));
      checked++;
    }
  }

  // A pulse without noise on a baseline of 437 counts through the record rules, default window
  const dky::OfTable table = dky::of_bench_table(bench.adc, 5, 2);
  const dky::OfDesign design = dky::of_design(shape, 5, 2);
  std::printf("W = 5, off = 2: noise gains %.4f (A) and %.4f (F); sigma of A %.3f counts, of F %.3f counts x "
              "crossing at %.2f counts of sample noise\n",
              design.gain_a, design.gain_b, std::sqrt(design.gain_a * sample_variance(bench)),
              std::sqrt(design.gain_b * sample_variance(bench)), std::sqrt(sample_variance(bench)));
  // At phase 0 the record is the quantized weights on the pulse, within the rounding of the
  // samples (half a count each) and of the fields
  std::vector<uint16_t> samples;
  double pulse_a = 0, pulse_b = 0, spread_a = 0, spread_b = 0;
  for (int i = 0; i < 5; i++) {
    samples.push_back(uint16_t(std::lround(437 + 1000 * design.g[size_t(i)])));
    pulse_a += 1000 * table.a[0][i] * design.g[size_t(i)] / 4096;
    pulse_b += 1000 * table.b[0][i] * design.g[size_t(i)] / 4096;
    spread_a += 0.5 * std::abs(table.a[0][i]) / 4096;
    spread_b += 0.5 * std::abs(table.b[0][i]) / 4096;
  }
  const dky::OfRecord record = dky::of_record(samples, table.a[0], table.b[0], false, table.time_min);
  std::printf("amplitude 1000 at phase 0: E %d, tau %d\n", record.energy, record.tau);
  if (std::fabs(record.energy / 4.0 - pulse_a) > spread_a + 0.125) bench.error("pulse at phase 0: E " + std::to_string(record.energy));
  if (record.time_invalid || std::fabs(record.tau / 256.0 - pulse_b / pulse_a) > spread_b / (pulse_a - spread_a) + 1.0 / 512)
    bench.error("pulse at phase 0: tau " + std::to_string(record.tau));

  // A shift of d crossings moves F / A by d to first order and leaves A, by central differences
  const double step = 1e-4;
  double moved_a = 0, moved_f = 0;
  for (int i = 0; i < 5; i++) {
    const double age = double(i - 2 + 1);
    const double change = (shape.value(age - step) - shape.value(age + step)) / (2 * step);
    moved_a += design.a[size_t(i)] * change;
    moved_f += design.b[size_t(i)] * change;
  }
  std::printf("per crossing of shift: A moves by %.2e, F by %.6f\n", moved_a, moved_f);
  if (std::fabs(moved_a) > 1e-3 || std::fabs(moved_f - 1) > 1e-3) bench.error("shifted pulse: first-order response wrong");
  // The frame reading of these tests on the worked example of the specification (Optimal
  // filter, Frame sections), which has 128 channels
  dky::Params example;
  example.channels = 128;
  const std::vector<uint32_t> with_samples = {0xDC122102, 0x00000005, 0x06400003, 0x00000082, 0, 0, 0,
                                              0x20000000, 0x0FA04B0F, 0xFFC38400, 0x00C80200, 0xC3850003,
                                              0x000E0000, 0x22056AEE};
  const std::vector<uint32_t> records_only = {0xDC122302, 0x00000005, 0x06400003, 0x00000082, 0,          0, 0,
                                              0x20000000, 0x00C80200, 0xC3850003, 0x000C0000, 0xC09EDF9B};
  for (const auto* words : {&with_samples, &records_only}) {
    const FrameRecords found = frame_records(example, *words);
    const RecordFields one = fields(found.records.at(0)), seven = fields(found.records.at(1));
    const bool right = frame_length(example, (*words)[0]) == words->size() && found.channels == std::vector<int>{1, 7} &&
                       one.energy == 800 && one.tau == 128 && !one.time_invalid && !one.saturated &&
                       seven.energy == -61932 && seven.tau == 0 && seven.time_invalid && seven.saturated;
    if (!right) bench.error("worked example of the OF section read wrongly");
  }

  std::printf("%d windows and offsets checked\n", checked);
  if (checked < 32) bench.error("fewer S3.12 sets than expected");
}

// PRECISION OF THE RECORDS
// Clusters of random amplitude (saturating ones among them) at random crossings against
// Poisson triggers, so random phases, with four sets on random channels. Every record is
// compared with A, F and tau computed in double precision from its shipped samples.
DKY_TEST(of_precision) {
  bench.budget = 2000000;
  RunSetup setup;
  setup.latency = LATENCY;
  bench.reset();

  // Programmed before lock, where a commit completes at once
  const dky::PulseShape shape(bench.adc);
  dky::OfTable table;
  const int offsets[4] = {2, 1, 3, 0};
  for (int s = 0; s < 4; s++) dky::of_put(table, s, dky::of_quantize(dky::of_design(shape, 5, offsets[s])));
  for (int c = 0; c < bench.params.channels; c++) table.set.push_back(uint8_t(bench.random.range(0, 3)));
  table.time_min = 40;
  bench.of_program(table, true, false);
  review::lock(bench, setup);

  bench.adc.seed_probability = review::seed_probability(bench.params, 0.20);
  bench.adc.seed_low = 10;
  bench.adc.seed_high = 6000;
  bench.adc.pileup_probability = 2e-4;
  bench.l1a_rate = 1.0 / 30;
  const size_t first = bench.frames.size();
  bench.run_crossings(4000);
  bench.l1a_rate = 0;
  dky::drain_and_stop(bench, LATENCY);
  dky::check_against_model(bench);

  int records = 0, energy_checked = 0, energy_within = 0, time_checked = 0, time_within = 0, clamped = 0;
  double worst_energy = 0, worst_time = 0;
  for (size_t f = first; f < bench.frames.size(); f++) {
    const std::vector<uint32_t>& words = bench.frames[f].words;
    if (!(words[0] >> 8 & 1)) continue;
    const FrameRecords found = frame_records(bench.params, words);
    const auto& shipped = bench.frames[f].decoded.shipped;
    if (shipped.size() != found.channels.size()) throw dky::Failure("decoded frame and bitmap disagree");
    for (size_t k = 0; k < found.records.size(); k++) {
      const int c = found.channels[k];
      const int s = table.set_of(c);
      const std::vector<uint16_t>& x = shipped[k].samples;
      int64_t sum_a = 0, sum_f = 0;
      for (size_t i = 0; i < x.size(); i++) {
        sum_a += int64_t(table.a[s][i]) * x[i];
        sum_f += int64_t(table.b[s][i]) * x[i];
      }
      const double quarters = double(sum_a) / 1024;  // 4 A
      const RecordFields record = fields(found.records[k]);
      records++;
      if (quarters > -131072 && quarters < 131071) {
        energy_checked++;
        const double error = std::fabs(record.energy - quarters);
        worst_energy = std::max(worst_energy, error);
        energy_within += error <= 1;
      }
      if (record.time_invalid) continue;
      const double tau = 256 * double(sum_f) / double(sum_a);
      if (tau <= -2048 || tau >= 2047) {
        clamped++;
        continue;
      }
      time_checked++;
      const double error = std::fabs(record.tau - tau);
      worst_time = std::max(worst_time, error);
      time_within += error <= 1;
    }
  }
  const double energy_fraction = energy_checked ? double(energy_within) / energy_checked : 0;
  const double time_fraction = time_checked ? double(time_within) / time_checked : 0;
  std::printf("%d records in %zu frames\n", records, bench.frames.size() - first);
  std::printf("energy within 1 LSB (1/4 count): %d of %d, fraction %.5f, largest error %.3f LSB\n", energy_within,
              energy_checked, energy_fraction, worst_energy);
  std::printf("time within 1 LSB (1/256 crossing): %d of %d valid and unclamped, fraction %.5f, largest error %.3f "
              "LSB; %d valid times clamped\n",
              time_within, time_checked, time_fraction, worst_time, clamped);
  if (energy_checked < 1000 || time_checked < 1000) bench.error("too few records to judge the precision");
  if (energy_fraction < 0.999) bench.error("energy precision below 99.9%");
  if (time_fraction < 0.999) bench.error("time precision below 99.9%");
}

// RESOLUTION
// Keep-all records-only events with a pulse on every channel, its amplitude and phase taken
// from a grid cell by channel and event, over channel baselines of 300 to 500 counts with a
// drift of 20 counts over 4,000 crossings. The bounds follow from the white noise alone: the
// spread of A in a cell is within 0.7 to 1.4 of sigma times the root sum of squares of the
// raw a (plus a quarter count), that of tau within 1.4 of its first-order noise plus one LSB,
// and at phase 0 the mean errors are within five standard errors of what the quantized
// weights give for a noiseless pulse, plus one LSB.
static std::string name_of(double amplitude, double phase) {
  return "amplitude " + std::to_string(int(amplitude)) + ", phase " + std::to_string(phase);
}

DKY_TEST(of_resolution) {
  bench.budget = 3000000;
  bench.adc.drift_amplitude = 20;
  bench.adc.drift_period = 4000;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.window = 4 | 2 << 4 | 1 << 8;
  bench.reset();

  const int window = 5, offset = 2;
  const dky::PulseShape shape(bench.adc);
  const dky::OfDesign design = dky::of_design(shape, window, offset);
  dky::OfTable table = dky::of_bench_table(bench.adc, window, offset);
  table.time_min = 80;
  bench.of_program(table, true, true);
  review::lock(bench, setup);

  const std::vector<double> amplitudes = {50, 200, 1000, 4000};
  const std::vector<double> phases = {-0.5, -0.25, 0, 0.25, 0.5};
  const size_t cells = amplitudes.size() * phases.size();
  struct Cell {
    std::vector<double> amplitude, tau;
  };
  std::vector<Cell> seen(cells);
  struct Planned {
    int64_t t0;
    std::vector<size_t> cell;
  };
  std::vector<Planned> planned;

  const int events = 40;
  const size_t first = bench.frames.size();
  for (int e = 0; e < events; e++) {
    const int64_t t0 = review::next_crossing(bench) + 8;
    review::expect_undrawn(bench, t0 - offset - 2, "pulse window");
    Planned plan{t0, {}};
    for (int c = 0; c < bench.params.channels; c++) {
      const size_t cell = size_t(c + 7 * e) % cells;
      const double amplitude = amplitudes[cell / phases.size()], phase = phases[cell % phases.size()];
      lay_pulse(bench, shape, c, double(t0 - 1) + phase, amplitude);
      plan.cell.push_back(cell);
    }
    planned.push_back(plan);
    review::l1a_at(bench, t0 + LATENCY);
    review::run_to(bench, t0 + PULSE_SPAN);
  }
  dky::drain_and_stop(bench, LATENCY);
  dky::check_against_model(bench);

  if (bench.frames.size() - first != planned.size()) throw dky::Failure("one frame per planned event expected");
  for (size_t e = 0; e < planned.size(); e++) {
    const std::vector<uint32_t>& words = bench.frames[first + e].words;
    if ((words[0] >> 8 & 3) != 3) throw dky::Failure("records-only frame expected");
    const FrameRecords found = frame_records(bench.params, words);
    for (size_t k = 0; k < found.records.size(); k++) {
      const RecordFields record = fields(found.records[k]);
      const size_t cell = planned[e].cell[size_t(found.channels[k])];
      seen[cell].amplitude.push_back(record.energy / 4.0);
      if (!record.time_invalid) seen[cell].tau.push_back(record.tau / 256.0);
    }
  }

  // Spread from the noise, and the noiseless result of the quantized weights at phase 0
  double square_a = 0, square_b = 0, pulse_a = 0, pulse_b = 0;
  for (int i = 0; i < window; i++) {
    square_a += double(table.a[0][i]) * table.a[0][i];
    square_b += double(table.b[0][i]) * table.b[0][i];
    pulse_a += table.a[0][i] * design.g[size_t(i)];
    pulse_b += table.b[0][i] * design.g[size_t(i)];
  }
  const double sigma = std::sqrt(sample_variance(bench));
  const double sigma_a = sigma * std::sqrt(square_a) / 4096, sigma_f = sigma * std::sqrt(square_b) / 4096;

  std::printf("OF resolution, W = %d, off = %d, %.3f counts of sample noise, sigma of A %.3f counts\n", window, offset,
              sigma, sigma_a);
  std::printf("%9s %9s %5s %10s %9s %9s %6s %10s %9s %9s %9s\n", "amplitude", "phase ns", "n", "A bias", "A RMS",
              "A sd", "times", "tau bias", "tau RMS", "tau sd", "sd bound");
  for (size_t cell = 0; cell < cells; cell++) {
    const double amplitude = amplitudes[cell / phases.size()], phase = phases[cell % phases.size()];
    const Cell& c = seen[cell];
    auto moments = [](const std::vector<double>& values, double truth, double& bias, double& rms, double& sd) {
      double sum = 0, square = 0;
      for (double value : values) {
        sum += value - truth;
        square += (value - truth) * (value - truth);
      }
      const double n = double(values.size());
      bias = n > 0 ? sum / n : 0;
      rms = n > 0 ? std::sqrt(square / n) : 0;
      sd = n > 1 ? std::sqrt(std::max(0.0, (square - n * bias * bias) / (n - 1))) : 0;
    };
    double bias_a, rms_a, sd_a, bias_t = 0, rms_t = 0, sd_t = 0;
    moments(c.amplitude, amplitude, bias_a, rms_a, sd_a);
    moments(c.tau, phase, bias_t, rms_t, sd_t);
    const double sd_noise = sigma_f / amplitude;
    // To first order tau = F / A moves by (dF - tau dA) / A about the cell's mean A and tau, so
    // its spread is at most (sigma_F + |tau| sigma_A) / A. Away from phase 0 the filter's A is
    // well below the injected amplitude and tau is not 0, so the injected amplitude alone
    // understates the spread there.
    const double mean_a = amplitude + bias_a, mean_t = phase + bias_t;
    if (mean_a <= 0) bench.error(name_of(amplitude, phase) + ": mean A not positive, no bound on tau");
    const double sd_bound = (sigma_f + std::fabs(mean_t) * sigma_a) / std::max(mean_a, 1e-9);
    std::printf("%9.0f %9.2f %5zu %10.3f %9.3f %9.3f %6zu %10.3f %9.3f %9.3f %9.3f\n", amplitude,
                phase * NS_PER_CROSSING, c.amplitude.size(), bias_a, rms_a, sd_a, c.tau.size(),
                bias_t * NS_PER_CROSSING, rms_t * NS_PER_CROSSING, sd_t * NS_PER_CROSSING,
                sd_bound * NS_PER_CROSSING);

    const std::string name = name_of(amplitude, phase);
    const double n = double(c.amplitude.size());
    if (n < 100 || c.tau.size() != c.amplitude.size()) {
      bench.error(name + ": too few records or times");
      continue;
    }
    if (sd_a < 0.7 * sigma_a || sd_a > 1.4 * sigma_a + 0.25) bench.error(name + ": spread of A outside the noise bounds");
    if (sd_t > 1.4 * sd_bound + 1.0 / 256) bench.error(name + ": spread of tau outside the noise bound");
    if (phase != 0) continue;
    const double want_a = amplitude * pulse_a / 4096 - amplitude, want_t = pulse_b / pulse_a;
    if (std::fabs(bias_a - want_a) > 5 * sigma_a / std::sqrt(n) + 0.25) bench.error(name + ": bias of A");
    if (std::fabs(bias_t - want_t) > 5 * sd_noise / std::sqrt(n) + 1.0 / 256) bench.error(name + ": bias of tau");
  }
}

// OUTPUT VOLUME
// The same 20%-occupancy traffic in three parts, with OF off, OF with samples and records
// only, against the unsuppressed readout of every channel and every sample of the window.
// Every frame must have the length that the frame format gives for its H0.
DKY_TEST(of_volume) {
  bench.budget = 3000000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = 64;  // commits between the parts wait for BCID 0
  const double trial = review::seed_probability(params, 0.20);
  bench.adc.seed_probability = trial;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  review::start(bench, setup);
  bench.run_crossings(LATENCY + 20);
  bench.l1a_rate = 1.0 / 12;
  bench.run_crossings(500);
  bench.l1a_rate = 0;
  bench.run_crossings(LATENCY + 20);
  const double measured = review::kept_fraction(bench, 0);
  if (measured <= 0 || measured >= 1) throw dky::Failure("occupancy calibration measured " + std::to_string(measured));
  bench.adc.seed_probability = 1 - std::pow(1 - 0.20, std::log(1 - trial) / std::log(1 - measured));
  review::drain(bench);

  struct Part {
    const char* name;
    bool enable, records_only;
    size_t first = 0, last = 0;
  };
  std::vector<Part> parts = {{"OF off", false, false}, {"OF and samples", true, false}, {"records only", true, true}};
  const int64_t crossings = 1500;
  const dky::OfTable table = dky::of_bench_table(bench.adc, 5, 2);
  for (Part& part : parts) {
    if (part.enable && !part.records_only)
      bench.of_program(table, true, false);
    else
      bench.of_control(part.enable, part.records_only);
    part.first = bench.frames.size();
    bench.l1a_rate = 1.0 / 40;
    bench.run_crossings(crossings);
    bench.l1a_rate = 0;
    review::drain(bench);
    part.last = bench.frames.size();
  }
  dky::drain_and_stop(bench, LATENCY);
  dky::check_against_model(bench);

  const size_t window = 5;
  const size_t unsuppressed = 3 + size_t(params.bitmap_words()) + (2 * size_t(params.channels) + 31) / 32 +
                              (14 * size_t(params.channels) * window + 31) / 32 + 2;
  std::printf("OF volume, 20%% occupancy, W = 5, Poisson triggers at 1 MHz (bits per crossing at one trigger "
              "in 40 crossings)\n");
  std::printf("%-16s %7s %9s %12s %14s %10s\n", "readout", "frames", "channels", "words/event", "bits/crossing",
              "vs full");
  for (const Part& part : parts) {
    double words = 0, channels = 0;
    for (size_t f = part.first; f < part.last; f++) {
      const std::vector<uint32_t>& frame = bench.frames[f].words;
      if (frame.size() != frame_length(params, frame[0])) bench.error("frame length differs from the frame format");
      const uint32_t setting = frame[0] >> 8 & 3;
      const uint32_t want = part.enable ? (part.records_only ? 3 : 1) : 0;
      if (setting != want) bench.error(std::string(part.name) + ": frame with H0[9:8] = " + std::to_string(setting));
      words += double(frame.size());
      channels += double(frame[0] & 0xFF);
    }
    const double frames = double(part.last - part.first);
    if (frames < 10) {
      bench.error(std::string(part.name) + ": too few frames");
      continue;
    }
    std::printf("%-16s %7.0f %9.1f %12.1f %14.1f %9.1f%%\n", part.name, frames, channels / frames, words / frames,
                32 * words / frames / 40, 100 * words / frames / double(unsuppressed));
  }
  std::printf("%-16s %7s %9d %12zu %14.1f %9.1f%%\n", "unsuppressed", "-", params.channels, unsuppressed,
              32 * double(unsuppressed) / 40, 100.0);
}
