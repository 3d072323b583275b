// Traffic runs whose switching activity feeds the power estimate.

#include <cmath>
#include <cstdio>
#include <cstring>
#include <memory>
#include <string>

#include "Vdky_top.h"
#include "of_coef.h"
#include "review_util.h"
#include "verilated.h"

#ifdef DKY_POWER_TRACE
#include "verilated_saif_c.h"
#endif

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

constexpr double KEPT = 0.20;
constexpr int LATENCY = 64;
constexpr int64_t WINDOW_CROSSINGS = 2200;

// ACTIVITY FILE
// The file is named by +saif=PATH. Without it the run is a plain traffic test; with
// it, a build without the trace fails, because a run that writes no activity is no figure.
std::string saif_path() {
  const char* arg = Verilated::commandArgsPlusMatch("saif=");
  if (arg == nullptr || std::strlen(arg) <= 6) return "";
  return std::string(arg + 6);
}

class ActivityWindow {
 public:
  explicit ActivityWindow(Bench& bench) : bench_(bench), path_(saif_path()) {}

  void open() {
    if (path_.empty()) return;
#ifdef DKY_POWER_TRACE
    Verilated::threadContextp()->traceEverOn(true);
    trace_ = std::make_unique<VerilatedSaifC>();
    bench_.top->trace(trace_.get(), 99);
    trace_->open(path_.c_str());
    start_ = bench_.cycle;
    // One sample a cycle, taken before the inputs of the cycle are applied, so every
    // flop is seen once after each edge. The time unit is one clock cycle.
    bench_.cycle_hooks.push_back([this](Bench& b) {
      if (trace_) trace_->dump(b.cycle - start_);
    });
#else
    throw dky::Failure("+saif given, but this build writes no activity");
#endif
  }

  void close() {
#ifdef DKY_POWER_TRACE
    if (!trace_) return;
    trace_->dump(bench_.cycle - start_);
    trace_->close();
    trace_.reset();
    bench_.cycle_hooks.pop_back();
    std::printf("activity window: %llu cycles written to %s\n",
                (unsigned long long)(bench_.cycle - start_), path_.c_str());
#endif
  }

 private:
  Bench& bench_;
  std::string path_;
  uint64_t start_ = 0;
#ifdef DKY_POWER_TRACE
  std::unique_ptr<VerilatedSaifC> trace_;
#endif
};

// TRAFFIC
// Clusters at 20% kept occupancy, calibrated on a trial run with sparse triggers,
// with the link's ready pattern. Pedestals have settled at the end.
void settle(Bench& bench) {
  bench.budget = 3000000;
  RunSetup setup;
  setup.latency = LATENCY;
  const double trial = review::seed_probability(bench.params, KEPT);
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
  const double footprint = std::log(1 - measured) / std::log(1 - trial);
  bench.adc.seed_probability = 1 - std::pow(1 - KEPT, 1 / footprint);
  std::printf("calibration: kept fraction %.3f at seed probability %.5f, now %.5f\n", measured, trial,
              bench.adc.seed_probability);
  review::drain(bench);

  // Several time constants of the average at the reset weight, k = 8
  bench.run_crossings(1000);
}

// RUN: POISSON TRIGGERS AT 1 MHZ
void traffic_run(Bench& bench, bool trigger_primitives, bool of = false) {
  settle(bench);
  // One commit for both settings, because a commit waits for the orbit to wrap
  if (of) {
    bench.of_write_table(dky::of_bench_table(bench.adc, 5, 2));
    bench.write(reg::OF_CTRL, 1);
  }
  if (trigger_primitives) bench.write(reg::TP_CTRL, 1);
  if (of || trigger_primitives) bench.commit();
  bench.l1a_rate = 1.0 / 40;
  bench.run_crossings(LATENCY + 100);

  ActivityWindow window(bench);
  const size_t first = bench.frames.size();
  window.open();
  bench.run_crossings(WINDOW_CROSSINGS);
  window.close();
  const size_t last = bench.frames.size();

  dky::drain_and_stop(bench, LATENCY);
  dky::check_against_model(bench);
  std::printf("window: %lld crossings, %zu frames, kept fraction %.3f\n", (long long)WINDOW_CROSSINGS, last - first,
              review::kept_fraction(bench, first));
  if (last == first) bench.error("no frame left in the activity window");
  if (!trigger_primitives) return;
  bench.check_trigger_primitives();
  std::printf("trigger primitives: %llu frames checked\n", (unsigned long long)bench.tp_frames_checked());
  if (bench.tp_frames_checked() == 0) bench.error("no trigger-primitive frame was checked");
}

}  // namespace

DKY_TEST(power_run) { traffic_run(bench, false); }

// The same traffic with trigger primitives on, SHIFT 0 and the reset threshold
DKY_TEST(power_run_tp) { traffic_run(bench, true); }

// The same with OF records after the samples of every event as well
DKY_TEST(power_run_tp_of) { traffic_run(bench, true, true); }

// PEDESTAL: THE SAME TRAFFIC WITHOUT TRIGGERS
// A pedestal run, with DECIM = 3 and the reset weight k = 8
DKY_TEST(power_pedestal) {
  settle(bench);
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  review::commit_value(bench, reg::PEDESTAL, 8 | 3 << 4);
  bench.run_crossings(LATENCY + 20);
  review::drain(bench);
  if (review::read(bench, reg::OUTSTANDING) != 0) bench.error("events outstanding before the window");

  ActivityWindow window(bench);
  const size_t first = bench.frames.size();
  window.open();
  bench.run_crossings(WINDOW_CROSSINGS);
  window.close();

  std::printf("window: %lld crossings in PEDESTAL\n", (long long)WINDOW_CROSSINGS);
  if (bench.frames.size() != first) bench.error("a frame left in PEDESTAL");
  review::stop_and_check(bench);
}
