// Measurements of the pedestal, retention, volume and throughput targets.

#include <algorithm>
#include <cmath>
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

// REPORTING
void target(Bench& bench, const std::string& name, double value, double limit, bool at_most) {
  const bool met = at_most ? value <= limit : value >= limit;
  std::printf("TARGET %s %.4f %s%.4f %s\n", name.c_str(), value, at_most ? "<=" : ">=", limit, met ? "PASS" : "FAIL");
  std::fflush(stdout);
  if (!met) bench.error("target " + name + " missed");
}

// Error of every channel's pedestal against the true baseline, one sweep of reads
std::vector<double> pedestal_errors(Bench& bench) {
  std::vector<double> errors;
  for (int c = 0; c < bench.params.channels; c++) {
    const double counts = review::pedestal_counts(bench, c);
    errors.push_back(counts - bench.adc.true_baseline(c, bench.captured()));
  }
  return errors;
}

// Seed probability that gives the wanted kept fraction, from one trial rate and the kept
// fraction it gave: hits of neighbours make the footprint of a seed larger than its map
double calibrated(double trial, double measured, double wanted) {
  if (measured <= 0 || measured >= 1) throw dky::Failure("occupancy calibration measured " + std::to_string(measured));
  const double footprint = std::log(1 - measured) / std::log(1 - trial);
  std::printf("calibration: kept fraction %.3f at seed probability %.5f, footprint %.1f\n", measured, trial, footprint);
  return 1 - std::pow(1 - wanted, 1 / footprint);
}

struct Cluster {
  int64_t crossing;
  int seed;
  double amplitude;
};

void throughput_run(Bench& bench, int64_t crossings, size_t triggers, bool of = false);

}  // namespace

// PEDESTAL ACCURACY
// The fast drift is measured at k = 4, 8 and 12 in turn, from one start, and the RMS error at
// each k is returned. ped_accuracy judges k = 4 and 8 and goes on to the bias at 20% occupancy
// on the same timeline. The k = 12 target, which misses, is judged apart by
// ped_accuracy_k12_fast on the same stimulus.
namespace {
std::vector<double> fast_drift_errors(Bench& bench) {
  RunSetup setup;
  setup.short_filter = false;
  setup.peak_only = false;
  setup.orbit_length = 64;
  setup.pedestal_crossings = 200;
  review::start(bench, setup, false);

  // Noise and drift alone, pass coefficients
  std::vector<double> rms;
  for (int k : {4, 8, 12}) {
    review::commit_value(bench, reg::PEDESTAL, uint32_t(k));
    bench.run_crossings(2 << k);
    double sum = 0;
    int count = 0;
    for (int sweep = 0; sweep < 8; sweep++) {
      for (double error : pedestal_errors(bench)) {
        sum += error * error;
        count++;
      }
      bench.run_crossings(20);
    }
    rms.push_back(std::sqrt(sum / count));
  }
  return rms;
}

void figure(const std::string& name, double value) {
  std::printf("FIGURE %s %.4f counts RMS, not judged here\n", name.c_str(), value);
  std::fflush(stdout);
}
}  // namespace

DKY_TEST(ped_accuracy) {
  bench.budget = 3000000;
  const std::vector<double> rms = fast_drift_errors(bench);
  target(bench, "ped_rms_k4", rms[0], 0.3, true);
  target(bench, "ped_rms_k8", rms[1], 0.3, true);
  figure("ped_rms_k12", rms[2]);

  // Bias at 20% occupancy, k = 8, with the tail-cancelling filter of the pulse shape. This
  // part runs in RUN, because PEDESTAL mode bypasses the filter whose tails it cancels.
  dky::set_mode(bench, dky::MODE_RUN);
  review::commit_value(bench, reg::PEDESTAL, 8);
  for (int c = 0; c < bench.params.channels; c++) {
    bench.write(reg::channel(c, reg::CH_COEF_A), 57344);
    bench.write(reg::channel(c, reg::CH_COEF_B), 32768);
    bench.write(reg::channel(c, reg::CH_COEF_G), 4096);
  }
  bench.commit();
  bench.adc.seed_probability = review::seed_probability(bench.params, 0.20);
  bench.run_crossings(1000);
  double sum = 0;
  int count = 0;
  for (int sweep = 0; sweep < 12; sweep++) {
    for (double error : pedestal_errors(bench)) {
      sum += error;
      count++;
    }
    bench.run_crossings(30);
  }
  target(bench, "ped_bias_20pct", std::fabs(sum / count), 0.2, true);
  review::stop_and_check(bench);
}

DKY_TEST(ped_accuracy_k12_fast) {
  bench.budget = 3000000;
  const std::vector<double> rms = fast_drift_errors(bench);
  figure("ped_rms_k4", rms[0]);
  figure("ped_rms_k8", rms[1]);
  target(bench, "ped_rms_k12", rms[2], 0.3, true);
}

// PEDESTAL-RUN ACCURACY
// The pedestal-run configuration (PEDESTAL mode, DECIM = 3, no L1A) with the filter of the pulse
// shape, which the physics slots bypass. The drift is the slow one of the requirements: a ramp
// of 2.5e-6 counts per crossing and a 1.5-count swing over 4e6 crossings.
namespace {
constexpr int PEDESTAL_RUN_DECIM = 3;

uint32_t pedestal_value(int k, int decim) { return uint32_t(k) | uint32_t(decim) << 4; }

// Mean noise estimate of the physics channels, in counts RMS
double noise_counts(Bench& bench) {
  double sum = 0;
  for (int c = 0; c < bench.params.channels; c++)
    sum += 1.25 * double(review::read(bench, reg::lane_value(c, reg::CH_NOISE)) & 0xFFFF) / 1024.0;
  return sum / bench.params.channels;
}

// Sweeps of every channel's pedestal error, half a time constant apart
std::vector<double> error_sweeps(Bench& bench, int sweeps, int64_t spacing) {
  std::vector<double> errors;
  for (int sweep = 0; sweep < sweeps; sweep++) {
    if (sweep > 0) bench.run_crossings(spacing);
    for (double error : pedestal_errors(bench)) errors.push_back(error);
  }
  return errors;
}
}  // namespace

DKY_TEST(ped_run_accuracy) {
  bench.budget = 3000000;
  bench.adc.drift_period = 4e6;
  bench.adc.drift_slope = 2.5e-6;
  RunSetup setup;
  setup.orbit_length = 64;
  setup.peak_only = false;

  // Acquisition of 64 fast updates, then three time constants at k = 4
  const int decim = PEDESTAL_RUN_DECIM;
  setup.pedestal_crossings = int((72 << decim) + (3 << (4 + decim)));
  bench.reset();
  bench.write(reg::PEDESTAL, pedestal_value(4, decim));
  review::lock(bench, setup, false);

  for (int k : {4, 8}) {
    const int64_t constant = int64_t(1) << (k + decim);
    if (k != 4) {
      review::commit_value(bench, reg::PEDESTAL, pedestal_value(k, decim));
      bench.run_crossings(3 * constant);
    }
    const std::vector<double> errors = error_sweeps(bench, 4, constant / 2);
    double sum = 0, square = 0;
    for (double error : errors) {
      sum += error;
      square += error * error;
    }
    const double count = double(errors.size());
    std::printf("k = %d, DECIM = %d: %zu reads, bias %+.4f counts, noise estimate %.3f counts RMS\n", k, decim,
                errors.size(), sum / count, noise_counts(bench));
    target(bench, "ped_run_rms_k" + std::to_string(k), std::sqrt(square / count), 0.3, true);
  }
  review::stop_and_check(bench);
}

// PEDESTAL-RUN LAG
// Lag of the tracked pedestal behind a baseline that rises by 2e-5 counts per crossing (the ramp
// of the fast drift of the pedestal unit test), at k = 12 in PEDESTAL mode with DECIM = 0 and
// then DECIM = 3. Each is measured after five of its time constants, as the mean error over
// every channel and sweep divided by the ramp, in crossings. It is a figure, not a target.
DKY_TEST(ped_run_lag) {
  bench.budget = 3000000;
  const double ramp = 2e-5;
  bench.adc.drift_amplitude = 0;
  bench.adc.drift_slope = ramp;
  RunSetup setup;
  setup.orbit_length = 64;
  setup.peak_only = false;
  const int k = 12;
  setup.pedestal_crossings = 72 + (5 << k);
  bench.reset();
  bench.write(reg::PEDESTAL, pedestal_value(k, 0));
  review::lock(bench, setup, false);

  for (int decim : {0, PEDESTAL_RUN_DECIM}) {
    const int64_t constant = int64_t(1) << (k + decim);
    if (decim != 0) {
      review::commit_value(bench, reg::PEDESTAL, pedestal_value(k, decim));
      bench.run_crossings(5 * constant);
    }
    const std::vector<double> errors = error_sweeps(bench, 8, constant / 8);
    double sum = 0;
    for (double error : errors) sum += error;
    const double mean = sum / double(errors.size());
    std::printf("FIGURE ped_run_lag k = %d, DECIM = %d: %.0f crossings behind the baseline (mean error %+.4f counts "
                "over %zu reads, ramp %.1e counts per crossing; the time constant is %lld crossings)\n",
                k, decim, -mean / ramp, mean, errors.size(), ramp, (long long)constant);
  }
  review::stop_and_check(bench);
}

// CLUSTER RETENTION AND OUTPUT VOLUME
DKY_TEST(retention_volume) {
  bench.budget = 2000000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 64;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 20);

  // Clusters laid over the tower map, one crossing ahead of the samples
  const double share = 0.1, low = 40, high = 200;
  std::vector<Cluster> clusters;
  auto lay = [&](double probability, int crossings) {
    for (int n = 0; n < crossings; n++) {
      const int64_t crossing = review::next_crossing(bench) + 1;
      for (int c = 0; c < params.channels; c++) {
        if (!bench.random.chance(probability)) continue;
        const double amplitude = low + (high - low) * bench.random.uniform();
        bench.adc.add_pulse(c, crossing, amplitude);
        for (int neighbour : bench.map.physics_neighbors[size_t(c)])
          bench.adc.add_pulse(neighbour, crossing, share * amplitude);
        clusters.push_back({crossing, c, amplitude});
      }
      bench.run_crossings(1);
    }
  };
  bench.l1a_rate = 1.0 / 10;
  const double trial = review::seed_probability(params, 0.20);
  lay(trial, 600);
  bench.l1a_rate = 0;
  lay(0, setup.latency + 20);
  const double probability = calibrated(trial, review::kept_fraction(bench, 0), 0.20);
  lay(0, 20);
  const size_t first_frame = bench.frames.size();
  bench.l1a_rate = 1.0 / 40;
  lay(probability, 3000);
  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  std::printf("kept fraction in the measured frames: %.3f\n", review::kept_fraction(bench, first_frame));

  // Charge of clusters whose seed hit, and the share of it shipped
  const dky::Model& model = bench.model;
  double injected = 0, retained = 0, words = 0, keep_all_words = 0;
  const size_t frames = std::min(bench.frames.size(), model.events.size());
  for (size_t i = first_frame; i < frames; i++) {
    const dky::Event& seen = bench.frames[i].decoded;
    const dky::Event& want = model.events[i];
    words += double(bench.frames[i].words.size());
    dky::Event full = seen;
    full.shipped.clear();
    for (int c = 0; c < params.channels; c++) full.shipped.push_back({c, false, false, std::vector<uint16_t>(size_t(seen.window), 0)});
    keep_all_words += double(dky::encode_frame(params, full).size());

    std::vector<bool> shipped(size_t(params.channels), false);
    for (const auto& ch : seen.shipped) shipped[size_t(ch.channel)] = true;
    // Clusters of the triggered crossing, within the one-crossing keep span
    for (const Cluster& cluster : clusters) {
      const int64_t peak = cluster.crossing + 1;
      if (peak < want.t0 - 1 || peak > want.t0 + 1) continue;
      bool seed_hit = false;
      for (int64_t t = cluster.crossing; t <= cluster.crossing + 2 && size_t(t) < model.hit.size(); t++)
        seed_hit = seed_hit || model.hit[size_t(t)][size_t(cluster.seed)];
      if (!seed_hit) continue;
      injected += cluster.amplitude;
      retained += shipped[size_t(cluster.seed)] ? cluster.amplitude : 0;
      for (int neighbour : bench.map.physics_neighbors[size_t(cluster.seed)]) {
        injected += share * cluster.amplitude;
        retained += shipped[size_t(neighbour)] ? share * cluster.amplitude : 0;
      }
    }
  }
  std::printf("%zu frames, %zu clusters, %.0f counts of seeded charge in windows\n", frames, clusters.size(), injected);
  if (injected <= 0 || keep_all_words <= 0) throw dky::Failure("no triggered cluster to measure");
  target(bench, "retention", retained / injected, 0.995, false);
  target(bench, "volume_vs_keep_all", words / keep_all_words, 0.35, true);
}

// THROUGHPUT AT 1 MHZ
namespace {
// Poisson triggers at 1 MHz on 30% kept occupancy with the link ready on 8 of 11 cycles, for
// a number of crossings or until a number of L1As has been sent in the measured part. With of,
// every event also carries its OF records after the samples, from coefficients of the pulse.
void throughput_run(Bench& bench, int64_t crossings, size_t triggers, bool of) {
  RunSetup setup;
  setup.latency = 64;
  const double trial = review::seed_probability(bench.params, 0.30);
  bench.adc.seed_probability = trial;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  bench.reset();
  if (of) bench.of_program(dky::of_bench_table(bench.adc, 5, 2), true, false);  // unlocked, so at once
  review::lock(bench, setup);
  bench.run_crossings(setup.latency + 20);

  // Occupancy set from a trial run with sparse triggers
  bench.l1a_rate = 1.0 / 12;
  bench.run_crossings(500);
  bench.l1a_rate = 0;
  bench.run_crossings(setup.latency + 20);
  bench.adc.seed_probability = calibrated(trial, review::kept_fraction(bench, 0), 0.30);
  review::drain(bench);
  bench.write(reg::COUNTER_CLEAR, 1);
  const size_t first = bench.frames.size();
  const size_t sent = bench.l1a_crossings.size();
  bench.run_crossings(20);
  bench.l1a_rate = 1.0 / 40;
  bench.run_crossings(crossings);
  while (bench.l1a_crossings.size() - sent < triggers) bench.run_crossings(100);
  const size_t measured = bench.l1a_crossings.size() - sent;

  // Counters were cleared, so the counter readback of the model is left out
  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  dky::check_lane_values(bench);
  std::printf("kept fraction in the measured frames: %.3f\n", review::kept_fraction(bench, first));

  int truncated = 0;
  for (size_t i = first; i < bench.frames.size(); i++) truncated += bench.frames[i].decoded.truncated;
  const uint32_t counted = review::read(bench, reg::TRUNCATED_EVENTS);
  std::printf("%d truncated frames before the counters were cleared\n", [&] {
    int before = 0;
    for (size_t i = 0; i < first; i++) before += bench.frames[i].decoded.truncated;
    return before;
  }());
  const uint32_t high_water = review::read(bench, reg::DR_HIGH_WATER) & 0x1FF;
  std::printf("%zu L1As sent in the measured part, %zu frames in it\n", measured, bench.frames.size() - first);
  std::printf("%zu frames, peak derandomizer fill %u items (DR_HIGH_WATER)\n", bench.frames.size(), high_water);
  if (of) {
    size_t with_of = 0;
    for (size_t i = first; i < bench.frames.size(); i++) with_of += bench.frames[i].words[0] >> 8 & 1;
    std::printf("%zu of the measured frames with OF records\n", with_of);
    if (with_of != bench.frames.size() - first) bench.error("a measured frame without OF records");
  }
  if (int(counted) != truncated) bench.error("TRUNCATED_EVENTS differs from the truncated frames");

  // Decisions of the measured L1As by the model, against the counters cleared before them
  const dky::Model& model = bench.model;
  uint32_t decided[5] = {};
  for (size_t i = sent; i < bench.l1a_crossings.size(); i++) {
    const int64_t t = bench.l1a_crossings[i];
    if (t < int64_t(model.decision.size())) decided[model.decision[size_t(t)]]++;
  }
  const int spacing = model.config_at(bench.captured()).min_spacing;
  std::printf("measured L1As: %u accepted, %u rejected with 16 outstanding, %u for the minimum spacing of %d, "
              "%u for the run mode\n",
              decided[dky::L1A_ACCEPTED], decided[dky::L1A_FULL], decided[dky::L1A_SPACING], spacing,
              decided[dky::L1A_MODE]);
  if (decided[dky::L1A_NONE] != 0) bench.error(std::to_string(decided[dky::L1A_NONE]) + " measured L1As not in the model");
  const std::pair<uint32_t, dky::Decision> counters[] = {{reg::ACCEPTED, dky::L1A_ACCEPTED},
                                                          {reg::REJECTED_FULL, dky::L1A_FULL},
                                                          {reg::REJECTED_SPACING, dky::L1A_SPACING},
                                                          {reg::REJECTED_MODE, dky::L1A_MODE}};
  for (const auto& [address, outcome] : counters)
    review::expect_register(bench, address, decided[outcome], "counter of the measured L1As at " + review::hex(address));
  if (decided[dky::L1A_FULL] != 0) bench.error("measured L1As rejected with 16 outstanding");
  target(bench, "truncated_events", truncated, 0, true);
}

}  // namespace

DKY_TEST(throughput) {
  bench.budget = 2000000;
  throughput_run(bench, 5000, 0);
}

// The same with OF records after the samples of every event
DKY_TEST(of_throughput) {
  bench.budget = 2000000;
  throughput_run(bench, 5000, 0, true);
}

// At least 1,000 L1As; about 42,000 crossings, run outside CI
DKY_TEST(throughput_long) {
  bench.budget = 8000000;
  throughput_run(bench, 40000, 1000);
}
