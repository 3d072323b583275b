// Directed tests of decimated pedestal runs and the return to RUN, against the model.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;
using review::run_to;

constexpr int DECIM = 3;
constexpr int STEP = 1 << DECIM;
constexpr int K = 4;
constexpr int ORBIT = 64;
constexpr int LATENCY = 20;
constexpr int PILEUP = 40 | 4 << 16;  // STEP 40, WINDOW 4

// CHANNELS AND SAMPLES
int at(const Bench& bench, int row, int column) { return row * bench.map.columns + column; }

// Rows whose last column holds a channel (the partial build's last row is short)
int full_rows(const Bench& bench) {
  int rows = 0;
  while (rows < bench.map.rows && at(bench, rows, bench.map.columns - 1) < bench.params.channels) rows++;
  return rows;
}

long base(const Bench& bench, int channel) { return std::lround(bench.adc.baseline[size_t(channel)]); }

void force(Bench& bench, int channel, int64_t crossing, int counts) {
  review::expect_undrawn(bench, crossing, "sample of channel " + std::to_string(channel));
  bench.adc.forced[{channel, crossing}] = uint16_t(std::clamp<long>(base(bench, channel) + counts, 0, 16383));
}

void saturate(Bench& bench, int channel, int64_t from, int64_t to) {
  for (int64_t t = from; t <= to; t++) {
    review::expect_undrawn(bench, t, "saturated sample");
    bench.adc.forced[{channel, t}] = 16383;
  }
}

std::string name(const Bench& bench, int channel) {
  const int slot = bench.params.slot_of_index(channel);
  return "channel " + std::to_string(channel) + " (slot " + std::to_string(slot / bench.params.lanes()) +
         " of lane " + std::to_string(slot % bench.params.lanes()) + ")";
}

// BCIDS AND SKIPPED CROSSINGS
// BCID of crossings 0 to last from the BCR and RESYNC commands scripted so far, with no
// commit of ORBIT_LEN or BCID_PRESET while locked
std::vector<uint32_t> schedule(const Bench& bench, int preset, int64_t last) {
  std::vector<uint32_t> bcid(size_t(last + 1), 0);
  for (int64_t n = 1; n <= last; n++) {
    const auto found = bench.scripted.find(n);
    const bool set = found != bench.scripted.end() && (found->second.bcr || found->second.resync);
    const uint32_t natural = bcid[size_t(n - 1)] + 1 >= uint32_t(bench.orbit_length) ? 0 : bcid[size_t(n - 1)] + 1;
    bcid[size_t(n)] = set ? uint32_t(preset) : natural;
  }
  return bcid;
}

// First crossing after the one given whose BCID is a multiple of 2^DECIM
int64_t next_processed(const Bench& bench, int64_t after, int preset = 0) {
  const std::vector<uint32_t> bcid = schedule(bench, preset, after + 4 * bench.orbit_length);
  for (int64_t t = after + 1; t < int64_t(bcid.size()); t++)
    if (bcid[size_t(t)] % STEP == 0) return t;
  throw dky::Failure("no processed crossing after " + std::to_string(after));
}

// The rule of Skipped crossings on the model's run modes, BCIDs and the DECIM in place at
// each capture, which is the value active for the crossing before
bool skipped(const dky::Model& model, int64_t t) {
  if (t < 0 || size_t(t) >= model.mode.size() || model.mode[size_t(t)] != dky::MODE_PEDESTAL) return false;
  const int decim = model.config_at(t - 1).ped_decim;
  return (model.bcid[size_t(t)] & ((1u << decim) - 1)) != 0;
}

// The model's results for the physics slots against the rules of skipped crossings: no hit,
// S, update or counted peak in a skipped crossing, no hit bit in one whose next crossing is
// skipped, and zero edge outputs for both
int check_skip_rules(Bench& bench, const dky::Model& model, int64_t from, int64_t to, const std::string& what) {
  const dky::Params& params = bench.params;
  const int64_t last = std::min<int64_t>(to, int64_t(model.mode.size()) - 2);
  int skips = 0, violations = 0;
  auto report = [&](int64_t t, const std::string& message) {
    if (++violations <= 6) bench.error(what + ", crossing " + std::to_string(t) + ": the model " + message);
  };
  std::vector<std::set<int64_t>> peaks(size_t(params.slots()));
  for (int q = 0; q < params.slots(); q++)
    peaks[size_t(q)].insert(model.counted_peaks[size_t(q)].begin(), model.counted_peaks[size_t(q)].end());
  for (int64_t t = from; t <= last; t++) {
    const bool skip = skipped(model, t), next_skip = skipped(model, t + 1);
    skips += skip;
    if (!skip && !next_skip) continue;
    if (model.edge_left_out[size_t(t)] || model.edge_right_out[size_t(t)])
      report(t, std::string("drives edge bits for a crossing ") + (skip ? "that is skipped" : "whose next is skipped"));
    for (int q = 0; q < params.channels; q++) {
      const int slot = params.slot_of_index(q);
      if (model.hit[size_t(t)][size_t(slot)]) report(t, "gives " + name(bench, q) + " a hit bit");
      if (peaks[size_t(slot)].count(t)) report(t, "counts a peak of " + name(bench, q));
      if (!skip) continue;
      if (model.spatial[size_t(t)][size_t(slot)]) report(t, "gives " + name(bench, q) + " an S bit");
      if (model.updated[size_t(t)][size_t(slot)]) report(t, "updates the pedestal of " + name(bench, q));
    }
  }
  if (violations > 6) bench.error(what + ": " + std::to_string(violations) + " results of the model break the rules");
  std::printf("%s: crossings %lld to %lld, %d skipped, %d results against the rules\n", what.c_str(), (long long)from,
              (long long)last, skips, violations);
  return skips;
}

// LANE VALUES WHILE THE SLOTS STAND STILL
// Lane-resident values have no change edge of their own, so they are read while the slots make
// no update: from one period after the update of crossing from - 1 is prepared until the update
// of to + 1 is prepared. The values come from the model run on the record up to the update of
// from - 1. At the end of the test the full model must make no update of those slots in from to
// to, and only then are the values read compared, so that the model's errors come first.
struct StillRead {
  int channel;
  int64_t from, to;
  std::string what;
  uint32_t seen[3], want[3];
};

class StillReads {
 public:
  dky::Model read(Bench& bench, const std::vector<int>& channels, int64_t from, int64_t to, const std::string& what) {
    run_to(bench, from + 8);
    bench.steps(2);
    const uint64_t closes = bench.capture_cycle(to + 8) + 6;
    dky::Model model = bench.model;
    model.crossings.resize(size_t(from + 5));
    model.run();
    const dky::Config last = model.config_at(from + 4);
    for (int channel : channels) {
      const int slot = bench.params.slot_of_index(channel);
      const dky::PedestalState& want = model.pedestal[size_t(slot)];
      StillRead r{channel, from, to, what, {}, {}};
      r.want[0] = uint32_t(want.accumulator) & 0xFFFFFF;
      r.want[1] = uint32_t(want.noise) & 0xFFFF;
      r.want[2] = uint32_t(model.acquiring_now[size_t(slot)]) | uint32_t(last.of_slot(bench.params, slot).mask) << 1;
      r.seen[0] = review::read(bench, reg::lane_value(channel, reg::CH_PEDESTAL));
      r.seen[1] = review::read(bench, reg::lane_value(channel, reg::CH_NOISE));
      r.seen[2] = review::read(bench, reg::lane_value(channel, reg::CH_STATUS));
      if (bench.cycle - 3 >= closes)
        throw dky::Failure(what + ": the reads of " + name(bench, channel) + " ran past crossing " +
                           std::to_string(to + 8) + ", phase 5");
      reads_.push_back(r);
    }
    return model;
  }

  void check(Bench& bench) const {
    const dky::Model& model = bench.model;
    for (const StillRead& r : reads_) {
      const int slot = bench.params.slot_of_index(r.channel);
      for (int64_t t = r.from; t <= r.to; t++)
        if (model.updated[size_t(t)][size_t(slot)])
          bench.error(r.what + ": the model updates " + name(bench, r.channel) + " at crossing " + std::to_string(t) +
                      ", inside the window read as still");
    }
    int differ = 0;
    for (const StillRead& r : reads_) {
      const char* names[3] = {"CH_PEDESTAL", "CH_NOISE", "CH_STATUS"};
      for (int i = 0; i < 3; i++) {
        if (r.seen[i] == r.want[i]) continue;
        differ++;
        bench.error(r.what + ": " + name(bench, r.channel) + " after the update of crossing " +
                    std::to_string(r.from - 1) + ": " + names[i] + " reads " + review::hex(r.seen[i]) +
                    ", the model gives " + review::hex(r.want[i]));
      }
    }
    std::printf("lane values read while still: %zu channels, %d values differ from the model\n", reads_.size(), differ);
  }

 private:
  std::vector<StillRead> reads_;
};

// RUN MODE AT A CROSSING
// A RUN_MODE write that ends in the capture cycle of the crossing, which then takes the mode
class ModeWriter {
 public:
  void probe(Bench& bench, int current) { waits_ = bench.write(reg::RUN_MODE, uint32_t(current)).waits; }

  void at(Bench& bench, int64_t crossing, int mode, int current) {
    const dky::ApbResult result = review::access_in_cycle(bench, bench.capture_cycle(crossing), reg::RUN_MODE, true,
                                                          uint32_t(mode), uint32_t(current), waits_);
    waits_ = result.waits;
    aimed_.push_back({crossing, mode});
  }

  void check(Bench& bench) const {
    for (const auto& [crossing, mode] : aimed_)
      if (bench.model.mode[size_t(crossing)] != mode)
        bench.error("crossing " + std::to_string(crossing) + " has run mode " +
                    std::to_string(bench.model.mode[size_t(crossing)]) + ", aimed at " + std::to_string(mode));
  }

 private:
  int waits_ = -1;
  std::vector<std::pair<int64_t, int>> aimed_;
};

// START
// Reset, the setup with the extra staged values, PEDESTAL.K and DECIM 0, and PEDESTAL from
// crossing 1. Once the slots have acquired, DECIM 3 is committed, which takes effect at the
// next BCID 0.
void start_decimated(Bench& bench, const RunSetup& setup, const std::vector<std::pair<uint32_t, uint32_t>>& extra,
                     int k = K) {
  bench.reset();
  dky::configure(bench, setup);
  for (const auto& [address, value] : extra) bench.write(address, value);
  bench.write(reg::PEDESTAL, uint32_t(k));
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(80);
  review::commit_value(bench, reg::PEDESTAL, uint32_t(k | DECIM << 4));
}

// END OF A RUN
// No more L1As, every frame out and the lanes OFF, then the model on the whole record. The
// rules are checked on the model before the design is compared with it, so that the first
// errors printed are those of the model.
const dky::Model& end_run(Bench& bench) {
  dky::drain_and_stop(bench, LATENCY);
  bench.model.crossings.resize(size_t(bench.captured() + 1));
  bench.model.run();
  return bench.model;
}

void lane_readback(Bench& bench);

void compare(Bench& bench, bool realigned = false) {
  dky::check_against_model(bench);
  dky::check_counters(bench);
  if (realigned) lane_readback(bench);
  else dky::check_readback(bench);
}

// Lane-resident values of every channel, shadow channels included, with the run mode OFF
void lane_readback(Bench& bench) {
  const dky::Model& model = bench.model;
  const dky::Params& params = bench.params;
  const dky::Config last = model.config_at(int64_t(model.crossings.size()) - 1);
  std::vector<int> indices;
  for (int c = 0; c < params.channels; c++) indices.push_back(c);
  for (int j = 0; j < 4; j++) indices.push_back(128 + j);
  int mismatches = 0;
  for (int index : indices) {
    const int slot = params.slot_of_index(index);
    const uint32_t want[4] = {
        uint32_t(model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF,
        uint32_t(model.pedestal[size_t(slot)].noise) & 0xFFFF,
        model.hit_count[size_t(slot)],
        uint32_t(model.acquiring_now[size_t(slot)]) | uint32_t(last.of_slot(params, slot).mask) << 1,
    };
    const uint32_t offsets[4] = {reg::CH_PEDESTAL, reg::CH_NOISE, reg::CH_HIT_COUNT, reg::CH_STATUS};
    const char* names[4] = {"CH_PEDESTAL", "CH_NOISE", "CH_HIT_COUNT", "CH_STATUS"};
    for (int i = 0; i < 4; i++) {
      const uint32_t seen = review::read(bench, reg::lane_value(index, offsets[i]));
      if (seen != want[i] && ++mismatches <= 8)
        bench.error(name(bench, index) + ": " + names[i] + " reads " + review::hex(seen) + ", expected " +
                    review::hex(want[i]));
    }
  }
  if (mismatches > 8) bench.error(std::to_string(mismatches) + " lane-resident values differ from the model");
}

}  // namespace

// FULL-SCALE AND CALIBRATION PULSES IN A DECIMATED RUN
// The lanes leave OFF into a pedestal run at DECIM 3 with the short filter, so the slots start
// to acquire at the first processed crossing and count only processed crossings. A full-scale
// pulse then peaks on a processed crossing in two channels and between two processed crossings
// in two others, and a CAL opens a gate window over a processed crossing, with a 300-count
// pulse on two more channels. Filtered on processed crossings alone, such tails leave the
// pedestal far below the baseline. Bypassed, the pedestal stays on the baseline, which the
// model's values before the return must show. The run then returns to RUN with L1As and seeds.
DKY_TEST(pedrun_pulses) {
  bench.budget = 80000;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = ORBIT;
  setup.pileup = PILEUP;
  setup.window = 2;  // W 3 from t0 on
  bench.adc.drift_amplitude = 0;
  bench.reset();
  dky::configure(bench, setup);
  bench.write(reg::PEDESTAL, K | DECIM << 4);
  bench.write(reg::CAL, 12 | 4 << 8);

  // Shadow slots with the short filter and a small replay every orbit, so that a bypass of
  // theirs would show in their pedestal and noise
  for (int j = 0; j < 4; j++) {
    bench.write(reg::channel(128 + j, reg::CH_COEF_A), 57344);
    bench.write(reg::channel(128 + j, reg::CH_COEF_B), 32768);
    bench.write(reg::channel(128 + j, reg::CH_COEF_G), 4096);
  }
  const int shape[5] = {4, 4, 3, 2, 1};
  for (int i = 0; i < 5; i++) bench.write(reg::ST_SHAPE + 4 * uint32_t(i), uint32_t(shape[i]));
  bench.write(reg::ST_CTRL, 1 | 5 << 4);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);

  // Acquisition from crossing 1, a skipped crossing, over 64 processed crossings
  run_to(bench, 1 + STEP * 64 + 3 * STEP);
  StillReads still;
  const std::vector<int> on_processed = {at(bench, 1, 1), at(bench, 3, 2)};
  const std::vector<int> between = {at(bench, 1, 2), at(bench, 3, 3)};
  const std::vector<int> calibrated = {at(bench, 2, 1), at(bench, 2, 2)};
  const int quiet = at(bench, 0, 3);
  const int64_t acquired = next_processed(bench, bench.captured());
  still.read(bench, {on_processed[0], between[0], quiet}, acquired + 1, acquired + STEP - 1, "after acquisition");

  // Full-scale pulses, and the CAL whose window covers processed crossing window + 1
  const int64_t peak = next_processed(bench, bench.captured() + 3);
  for (int c : on_processed) bench.adc.add_pulse(c, peak - 1, 20000);
  for (int c : between) bench.adc.add_pulse(c, peak + 2, 20000);
  const int64_t window = next_processed(bench, peak + 3 * STEP) - 1;
  bench.scripted[window - 12].cal = true;
  for (int c : calibrated) bench.adc.add_pulse(c, window, 300);
  still.read(bench, {on_processed[0], between[0]}, peak + 1, peak + STEP - 1,
             "full-scale peak on a processed crossing");
  still.read(bench, {between[1], on_processed[1]}, peak + STEP + 1, peak + 2 * STEP - 1,
             "full-scale tail on a processed crossing");
  still.read(bench, {calibrated[0], quiet}, window + 2, window + STEP, "calibration window");

  // Long after the tails, the return to RUN seven crossings after a processed one, with seeds
  // and an L1A every five crossings from the crossing before. A channel rises on that processed
  // crossing and again at the return, which is pile-up because the count since the first rise
  // counts processed crossings only. The L1A of t0 at the return ships it.
  run_to(bench, peak + 240);
  ModeWriter mode;
  mode.probe(bench, dky::MODE_PEDESTAL);
  const int pileup_channel = at(bench, 0, 1);
  const int64_t back = next_processed(bench, bench.captured() + 12) + STEP - 1;
  const int64_t last_processed = back - (STEP - 1);
  force(bench, pileup_channel, last_processed, 200);
  force(bench, pileup_channel, back, 300);
  for (int64_t t = back - 1; t < back + 160; t += 5) review::l1a_at(bench, t);
  review::l1a_at(bench, back + LATENCY);
  bench.adc.seed_probability = 0.004;
  mode.at(bench, back, dky::MODE_RUN, dky::MODE_PEDESTAL);

  // The pedestal stands on the baseline before the return
  const dky::Model before = still.read(bench, {on_processed[0], between[0], calibrated[0]}, last_processed + 1,
                                       back - 1, "before the return");
  for (int c : {on_processed[0], on_processed[1], between[0], between[1], calibrated[0], calibrated[1]}) {
    const double pedestal = double(before.pedestal[size_t(bench.params.slot_of_index(c))].accumulator) / 1024.0;
    if (std::fabs(pedestal - bench.adc.baseline[size_t(c)]) > 2.0)
      bench.error(name(bench, c) + ": the model's pedestal " + std::to_string(pedestal) +
                  " before the return is off the baseline " + std::to_string(bench.adc.baseline[size_t(c)]));
  }

  run_to(bench, back + 170);
  bench.adc.seed_probability = 0;

  // The model against the rules: skips, gated updates of the processed crossing in the window,
  // and pulse channels not kept on every RUN crossing, as a pedestal far below the baseline would
  const dky::Model& model = end_run(bench);
  mode.check(bench);
  check_skip_rules(bench, model, 0, back - 1, "pedestal run");
  for (int c = 0; c < bench.params.channels; c++)
    if (model.updated[size_t(window + 1)][size_t(bench.params.slot_of_index(c))])
      bench.error("the model updates " + name(bench, c) + " at crossing " + std::to_string(window + 1) +
                  ", inside the calibration window");
  for (int c : on_processed) {
    int kept = 0;
    const size_t q = size_t(bench.params.slot_of_index(c));
    for (int64_t t = back + 20; t < back + 160; t++) kept += model.keep[size_t(t)][q];
    if (kept > 70) bench.error(name(bench, c) + " kept in " + std::to_string(kept) + " of 140 RUN crossings");
  }
  bool shipped = false;
  for (const dky::Event& event : model.events)
    for (const dky::ShippedChannel& ch : event.shipped)
      shipped = shipped || (event.t0 == back && ch.channel == pileup_channel && ch.pileup);
  if (!model.pileups[size_t(back)][size_t(bench.params.slot_of_index(pileup_channel))] || !shipped)
    bench.error("the model does not flag or ship the pile-up of " + name(bench, pileup_channel) + " at the return");
  if (model.selftest.replays.empty()) bench.error("stimulus: no shadow replay in the pedestal run");
  still.check(bench);
  compare(bench);
}

// ISOLATED PULSES IN A DECIMATED RUN
// DECIM 3 with a minimum time over threshold of 2 and hits on any over-threshold sample. A pulse
// over threshold on one processed crossing only gates the channel's own update there and gives
// no hit. A neighbour's pulse on a processed crossing gates nothing around it, because no hit
// bit forms. A pulse over threshold on skipped crossings alone is not seen at all. A BCR and a
// RESYNC after a processed crossing make two processed crossings follow each other: a pulse over
// threshold on the first of them, and on the processed crossing before it or on the second,
// then makes a hit whose S bit gates the neighbours on both.
DKY_TEST(pedrun_isolated) {
  bench.budget = 60000;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = ORBIT;
  setup.peak_only = false;
  start_decimated(bench, setup, {{reg::HIT_OPTIONS, 2 << 4}});
  StillReads still;

  // One processed crossing over threshold
  const int lone = at(bench, 1, 2);
  int64_t p = next_processed(bench, bench.captured() + 3);
  for (int64_t t = p - 1; t <= p + 1; t++) force(bench, lone, t, 150);
  still.read(bench, {lone}, p + 1, p + STEP - 1, "over on one processed crossing");
  const int64_t lone_at = p;

  // A neighbour's pulse on a processed crossing, with this channel six counts up
  const int pulsed = at(bench, 2, 2), beside = at(bench, 2, 3);
  p = next_processed(bench, bench.captured() + 3);
  for (int64_t t = p - 1; t <= p + 1; t++) force(bench, pulsed, t, 150);
  force(bench, beside, p, 6);
  still.read(bench, {beside, pulsed}, p + 1, p + STEP - 1, "neighbour over on a processed crossing");
  const int64_t beside_at = p;

  // Over threshold on skipped crossings only
  const int unseen = at(bench, 1, 3);
  p = next_processed(bench, bench.captured() + 3);
  for (int64_t t = p + 1; t < p + STEP; t++) force(bench, unseen, t, 400);
  still.read(bench, {unseen}, p + STEP + 1, p + 2 * STEP - 1, "over on skipped crossings");
  const int64_t unseen_at = p;

  // BCR after a processed crossing: over on the processed crossing before the pair and on its
  // first, which hits on its time over threshold of two, counted over the skipped crossings.
  // It is no peak, because D falls from the processed crossing before.
  const int edge = at(bench, 2, 0), edge_beside = at(bench, 2, 1);
  p = next_processed(bench, bench.captured() + 3 * STEP);
  bench.scripted[p + 1].bcr = true;
  review::l1a_at(bench, p + 1);
  force(bench, edge, p - STEP, 250);
  force(bench, edge, p, 200);
  force(bench, edge_beside, p, 6);
  force(bench, edge_beside, p + 1, 6);
  const int64_t bcr_at = p;
  still.read(bench, {edge, edge_beside}, p + 2, p + STEP, "hit before a BCR");

  // RESYNC after a processed crossing: over on the pair only, a hit by its look-ahead and a peak
  const int resync_edge = at(bench, 1, 0);
  p = next_processed(bench, bench.captured() + 3);
  bench.scripted[p + 1].resync = true;
  review::l1a_at(bench, p);
  force(bench, resync_edge, p, 200);
  force(bench, resync_edge, p + 1, 100);
  const int64_t resync_at = p;
  still.read(bench, {resync_edge}, p + 2, p + STEP, "hit before a RESYNC");

  run_to(bench, bench.captured() + 2 * STEP);

  // The model against the rules
  const dky::Model& model = end_run(bench);
  const dky::Params& params = bench.params;
  auto slot = [&](int c) { return size_t(params.slot_of_index(c)); };
  check_skip_rules(bench, model, 0, bench.captured(), "isolated pulses");
  if (model.updated[size_t(lone_at)][slot(lone)] || !model.gated[size_t(lone_at)][slot(lone)])
    bench.error("the model does not gate the update of " + name(bench, lone) + " on its own over bit");
  if (!model.updated[size_t(beside_at)][slot(beside)] || model.updated[size_t(beside_at)][slot(pulsed)])
    bench.error("the model gates " + name(bench, beside) + " on a neighbour without a hit, or updates the pulsed one");
  for (int64_t t = unseen_at; t <= unseen_at + 2 * STEP; t += STEP)
    if (!model.updated[size_t(t)][slot(unseen)])
      bench.error("the model gates " + name(bench, unseen) + " at processed crossing " + std::to_string(t));
  for (int64_t t : {bcr_at, resync_at}) {
    const int c = t == bcr_at ? edge : resync_edge;
    if (skipped(model, t) || skipped(model, t + 1))
      bench.error("crossings " + std::to_string(t) + " and " + std::to_string(t + 1) + " are not both processed");
    if (!model.hit[size_t(t)][slot(c)])
      bench.error("the model gives " + name(bench, c) + " no hit at " + std::to_string(t));
    if (model.hit[size_t(t + 1)][slot(c)])
      bench.error("the model gives " + name(bench, c) + " a hit at " + std::to_string(t + 1) +
                  ", before a skipped crossing");
    const int row = c / bench.map.columns;
    if (!(model.edge_left_out[size_t(t)] >> row & 1))
      bench.error("the model sends no left edge bit for the hit at " + std::to_string(t));
  }
  for (int64_t t : {bcr_at, bcr_at + 1})
    if (model.updated[size_t(t)][slot(edge_beside)])
      bench.error("the model updates " + name(bench, edge_beside) + " at " + std::to_string(t) + " beside a hit");
  if (model.hit_count[slot(edge)] != 0 || model.hit_count[slot(resync_edge)] != 1)
    bench.error("the model counts " + std::to_string(model.hit_count[slot(edge)]) + " and " +
                std::to_string(model.hit_count[slot(resync_edge)]) + " peaks on the pairs, not 0 and 1");
  still.check(bench);
  compare(bench);
}

// EDGE BITS OF DECIMATED CHIPS
// First both adjacent chips run decimated like this chip, so they send bits only for a crossing
// they process whose next crossing they also process. BCRs after processed crossings make such
// pairs, and spikes on this chip's edge channels fall on lone processed crossings, whose hit
// bits and edge outputs are zero, and on the first crossing of a pair, which goes out. Then the
// adjacent chips run in RUN with bits on every crossing while this chip stays decimated: its
// edge outputs stay zero and its updates are gated by the adjacent bits of processed crossings
// only. The pair returns to RUN at the end with L1As.
DKY_TEST(pedrun_edges) {
  bench.budget = 80000;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = ORBIT;
  start_decimated(bench, setup, {});
  const dky::Params& params = bench.params;
  const int rows = full_rows(bench), columns = bench.map.columns;

  // Both chips decimated, with pairs from BCRs every three orbits' worth of processed crossings
  const int64_t first = bench.captured() + 4;
  std::set<int64_t> pairs;
  for (int i = 0; i < 6; i++) {
    const int64_t p = next_processed(bench, first + 20 * i);
    bench.scripted[p + 1].bcr = true;
    pairs.insert(p);
  }
  const std::vector<uint32_t> bcid = schedule(bench, 0, first + 200);
  const int64_t both_end = *pairs.rbegin() + 3 * STEP;
  auto processed = [&bcid](int64_t t) { return size_t(t) < bcid.size() && bcid[size_t(t)] % STEP == 0; };
  bench.adjacent_quiet = [&, both_end](int64_t t) { return t >= both_end || !(processed(t) && processed(t + 1)); };
  bench.edge_probability = 0.5;
  for (int64_t p : pairs) {
    const int row = int(p / STEP) % rows;
    force(bench, at(bench, row, 0), p, 300);
    force(bench, at(bench, row, columns - 1), p, 300);
    const int64_t lone = next_processed(bench, p + 1);
    force(bench, at(bench, (row + 1) % rows, 0), lone, 300);
    force(bench, at(bench, (row + 1) % rows, columns - 1), lone, 300);
  }
  run_to(bench, both_end);

  // Adjacent chips in RUN, this chip still decimated, spikes on its edge channels
  bench.adjacent_quiet = nullptr;
  bench.edge_probability = 0.25;
  const int64_t mixed = bench.captured() + 4;
  for (int i = 0; i < 8; i++) {
    const int64_t p = next_processed(bench, mixed + STEP * i);
    force(bench, at(bench, i % rows, 0), p, 300);
    force(bench, at(bench, (i + 2) % rows, columns - 1), p, 300);
  }
  const int64_t mixed_end = mixed + 12 * STEP;
  StillReads still;
  const int64_t read_after = next_processed(bench, mixed + 9 * STEP);
  still.read(bench, {at(bench, 0, 0), at(bench, 1, columns - 1)}, read_after + 1, read_after + STEP - 1, "mixed pair");
  run_to(bench, mixed_end);

  // Both in RUN with L1As
  dky::set_mode(bench, dky::MODE_RUN);
  const int64_t back = bench.captured() + 1;
  for (int64_t t = back + 2; t < back + 80; t += 4) review::l1a_at(bench, t);
  run_to(bench, back + 90);
  bench.edge_probability = 0;

  // The model against the rules
  const dky::Model& model = end_run(bench);
  check_skip_rules(bench, model, first, mixed_end, "edge bits");
  int sent = 0;
  for (int64_t p : pairs) {
    if (skipped(model, p) || skipped(model, p + 1))
      bench.error("crossing " + std::to_string(p) + " is not the first of a processed pair");
    sent += model.edge_left_out[size_t(p)] != 0 && model.edge_right_out[size_t(p)] != 0;
  }
  if (sent != int(pairs.size()))
    bench.error("the model sends edge bits for " + std::to_string(sent) + " of " + std::to_string(pairs.size()) +
                " processed pairs");

  // Gating of the edge channels in the mixed part by the adjacent bits of processed crossings
  int edge_gated = 0, spared = 0, wrong = 0;
  for (int64_t t = mixed + 2; t < mixed_end - 2; t++) {
    if (skipped(model, t)) continue;
    for (int c = 0; c < params.channels; c++) {
      const int column = c % columns;
      if (column != 0 && column != columns - 1) continue;
      const int q = params.slot_of_index(c);
      bool want = false, nearby = false;
      for (int64_t u = t - 2; u <= t + 2; u++) {
        const dky::CrossingInput& in = model.crossings[size_t(u)];
        bool bit = false;
        for (int e = 0; e < params.neighbors; e++) {
          const int entry = bench.map.entries[size_t(c)][size_t(e)];
          if (entry >= 0xE0 && entry <= 0xE7) bit = bit || (in.edge_left >> (entry - 0xE0) & 1);
          if (entry >= 0xE8 && entry <= 0xEF) bit = bit || (in.edge_right >> (entry - 0xE8) & 1);
        }
        if (skipped(model, u)) nearby = nearby || bit;
        else want = want || bit || model.hit[size_t(u)][size_t(q)];
      }
      const bool own = model.hit[size_t(t)][size_t(q)] || model.samples[size_t(t)][size_t(q)] > base(bench, c) + 20;
      if (own) continue;
      if (bool(model.gated[size_t(t)][size_t(q)]) != want && ++wrong <= 6)
        bench.error("crossing " + std::to_string(t) + ": the model " + (want ? "does not gate " : "gates ") +
                    name(bench, c) + " against the adjacent bits of processed crossings");
      edge_gated += want;
      spared += !want && nearby;
    }
  }
  std::printf("mixed pair: %d updates gated by adjacent bits, %d left ungated beside bits of skipped crossings\n",
              edge_gated, spared);
  if (edge_gated == 0 || spared == 0) bench.error("the mixed part gave no case of one kind");
  still.check(bench);
  compare(bench);
}

// RUN MODE CHANGES AROUND A DECIMATED RUN
// The lanes leave OFF into a pedestal run at DECIM 3 and return to RUN while the slots still
// acquire, so the acquisition goes on at every crossing and the noise does not restart. After a
// RUN stretch the run mode goes to PEDESTAL with two events held by a stalled link and L1As on
// the crossings around the change, and back to RUN for 25 crossings while they are held, with
// an L1A whose window lies in the pedestal stretch. The baselines then rise by 8 counts, which
// the pedestal partly follows, and a filter that did not restart at the return would step far
// from it. The next return keeps DECIM 3, which in RUN lets only every eighth crossing update,
// so CH_NOISE stands still between those updates to be read after the third of them. One
// channel saturates at the return, whose update sets NOISE_DEFAULT all the same. After a short
// pedestal stretch the last return falls on crossing B of a commit of DECIM 0, and channels
// saturated for six crossings at its start, after 19 updates and past the 64 updates of the
// noise restart give CH_NOISE a still window. A last return is followed ten crossings later by
// a pass through OFF, whose acquisition ends the noise restart.
DKY_TEST(pedrun_modes) {
  constexpr uint32_t NOISE_DEFAULT = 6000;
  constexpr int RUN_K = 6;
  bench.budget = 90000;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = ORBIT;
  setup.pileup = PILEUP;
  bench.adc.drift_amplitude = 0;
  bench.reset();
  dky::configure(bench, setup);
  bench.write(reg::PEDESTAL, RUN_K | DECIM << 4);
  bench.write(reg::NOISE_DEFAULT, NOISE_DEFAULT);
  bench.commit();
  bench.start_strobes();
  ModeWriter mode;
  mode.probe(bench, dky::MODE_OFF);
  StillReads still;
  std::vector<int64_t> returns;

  // Return while acquiring, with a channel saturated at the return
  const int first_held = at(bench, 1, 1);
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  const int64_t r1 = 201;
  saturate(bench, first_held, r1, r1 + 5);
  for (int64_t t : {r1 - 1, r1, r1 + 1}) review::l1a_at(bench, t);
  mode.at(bench, r1, dky::MODE_RUN, dky::MODE_PEDESTAL);
  returns.push_back(r1);
  const dky::Model acquiring = still.read(bench, {first_held}, r1 + 1, r1 + 5, "return while acquiring");

  // RUN, then PEDESTAL with two events held. The back end stays active, but the lanes write
  // the processed crossings only, so after RUN comes back the window of an L1A that reaches
  // into the pedestal stretch is not covered.
  bench.adc.seed_probability = 0.004;
  run_to(bench, r1 + 90);
  bench.ready_pattern = dky::READY_STALLED;
  const int64_t p1 = bench.captured() + 14;
  for (int64_t t : {p1 - 3, p1 - 1, p1, p1 + 1}) review::l1a_at(bench, t);
  mode.at(bench, p1, dky::MODE_PEDESTAL, dky::MODE_RUN);
  bench.adc.seed_probability = 0;
  const int64_t held_run = p1 + 20, reaching = held_run + 15;
  review::l1a_at(bench, reaching);
  mode.at(bench, held_run, dky::MODE_RUN, dky::MODE_PEDESTAL);
  returns.push_back(held_run);
  const int64_t p1b = held_run + 25;
  mode.at(bench, p1b, dky::MODE_PEDESTAL, dky::MODE_RUN);
  run_to(bench, p1b + 10);
  if (review::read(bench, reg::OUTSTANDING) < 3) bench.error("the three held events were not outstanding");
  bench.ready_pattern = dky::READY_ALWAYS;
  for (int c = 0; c < bench.params.channels; c++) bench.adc.baseline[size_t(c)] += 8;

  // Second return at DECIM 3
  const int saturated_return = at(bench, 1, 2), decimated_read = at(bench, 3, 0);
  const int64_t r2 = p1b + 180;
  saturate(bench, saturated_return, r2, r2 + 5);
  for (int64_t t : {r2 - 1, r2, r2 + 1, r2 + 4}) review::l1a_at(bench, t);
  for (int64_t t = r2 + 8; t < r2 + 90; t += 6) review::l1a_at(bench, t);
  mode.at(bench, r2, dky::MODE_RUN, dky::MODE_PEDESTAL);
  returns.push_back(r2);
  bench.adc.seed_probability = 0.004;
  const dky::Model at_return = still.read(bench, {saturated_return}, r2 + 1, r2 + 5, "saturated return");
  int64_t third_update = r2;
  for (int i = 0; i < 3; i++) third_update = next_processed(bench, third_update);
  const dky::Model decimated =
      still.read(bench, {decimated_read}, third_update + 1, third_update + STEP - 1,
                 "third update of the restart at DECIM 3");
  run_to(bench, r2 + 92);

  // Short pedestal stretch, and a third return at crossing B of a commit of DECIM 0
  const int64_t p2 = bench.captured() + 14;
  mode.at(bench, p2, dky::MODE_PEDESTAL, dky::MODE_RUN);
  bench.write(reg::PEDESTAL, RUN_K);
  const int64_t r3 = review::commit_ahead(bench, 4);
  const int third_held = at(bench, 2, 2);
  const std::vector<int> late = {at(bench, 3, 3), at(bench, 1, 2)};
  saturate(bench, third_held, r3 + 1, r3 + 6);
  saturate(bench, late[0], r3 + 20, r3 + 25);
  saturate(bench, late[1], r3 + 70, r3 + 75);
  for (int64_t t : {r3 - 1, r3, r3 + 2}) review::l1a_at(bench, t);
  for (int64_t t = r3 + 8; t < r3 + 80; t += 7) review::l1a_at(bench, t);
  mode.at(bench, r3, dky::MODE_RUN, dky::MODE_PEDESTAL);
  returns.push_back(r3);
  const dky::Model third = still.read(bench, {third_held}, r3 + 1, r3 + 6, "third return");
  still.read(bench, {late[0]}, r3 + 20, r3 + 25, "19 updates into the restart");
  still.read(bench, {late[1]}, r3 + 70, r3 + 75, "past the restart");
  run_to(bench, r3 + 80);

  // A last return, and an acquisition from OFF ten crossings into its restart, which ends it
  const int64_t p3 = bench.captured() + 14;
  mode.at(bench, p3, dky::MODE_PEDESTAL, dky::MODE_RUN);
  const int64_t r4 = p3 + 10;
  mode.at(bench, r4, dky::MODE_RUN, dky::MODE_PEDESTAL);
  returns.push_back(r4);
  const int64_t off = r4 + 10;
  mode.at(bench, off, dky::MODE_OFF, dky::MODE_RUN);
  mode.at(bench, off + 2, dky::MODE_RUN, dky::MODE_OFF);
  run_to(bench, off + 2 + 64 + 30);
  bench.adc.seed_probability = 0;

  // The model against the rules: skips in the pedestal stretches, no noise restart at a return
  // inside an acquisition, N = NOISE_DEFAULT after the update of a return whatever its gating,
  // updates in RUN at DECIM 3 on every eighth crossing only, and no acquisition from a return
  const dky::Model& model = end_run(bench);
  const dky::Params& params = bench.params;
  auto slot = [&](int c) { return size_t(params.slot_of_index(c)); };
  mode.check(bench);
  check_skip_rules(bench, model, 0, r1 - 1, "first pedestal stretch");
  check_skip_rules(bench, model, p1, r2 - 1, "second pedestal stretch");
  check_skip_rules(bench, model, p2, r3 - 1, "third pedestal stretch");
  bool reached = false;
  for (const dky::Event& event : model.events)
    if (event.trigger == reaching)
      reached = event.partial && event.shipped.empty() &&
                std::count(event.lane_writing.begin(), event.lane_writing.end(), true) > 0;
  if (!reached)
    bench.error("the model ships, does not flag partial or does not write for the L1A at " + std::to_string(reaching) +
                " whose window lies in the pedestal stretch");
  if (model.commit_crossings().empty() || model.commit_crossings().back() != r3)
    bench.error("the model does not take the commit of DECIM 0 at the third return " + std::to_string(r3));
  if (!acquiring.acquiring_now[slot(first_held)] || acquiring.pedestal[slot(first_held)].noise == NOISE_DEFAULT)
    bench.error("the model restarts the noise of " + name(bench, first_held) + " at a return inside its acquisition");
  if (at_return.pedestal[slot(saturated_return)].noise != NOISE_DEFAULT)
    bench.error("the model does not set NOISE_DEFAULT at the skipped update of the return of " +
                name(bench, saturated_return));
  if (decimated.pedestal[slot(decimated_read)].noise == NOISE_DEFAULT)
    bench.error("stimulus: the model applies none of the first three restart updates of " +
                name(bench, decimated_read));
  if (third.pedestal[slot(third_held)].noise != NOISE_DEFAULT)
    bench.error("the model does not set NOISE_DEFAULT at the update of the third return of " + name(bench, third_held));
  for (int c = 0; c < params.channels; c++)
    if (model.noise_restart[size_t(r4)][slot(c)] != 64 || model.noise_restart[size_t(off + 2)][slot(c)] != 0)
      bench.error("the model's noise restart of " + name(bench, c) + " does not start at " + std::to_string(r4) +
                  " or end with the acquisition at " + std::to_string(off + 2));
  for (int64_t t = r2; t < p2; t++)
    for (int c = 0; c < params.channels; c++)
      if (model.updated[size_t(t)][slot(c)] && !model.acquiring[size_t(t)][slot(c)] &&
          model.bcid[size_t(t)] % STEP != 0)
        bench.error("the model updates " + name(bench, c) + " in RUN at BCID " + std::to_string(model.bcid[size_t(t)]));
  for (int64_t r : returns) {
    int64_t before = r - 1;
    while (before > 0 && skipped(model, before)) before--;
    for (int c = 0; c < params.channels; c++)
      if (model.acquiring[size_t(r)][slot(c)] && !model.acquiring[size_t(before)][slot(c)])
        bench.error("the model starts an acquisition of " + name(bench, c) + " at the return " + std::to_string(r));
  }
  still.check(bench);
  compare(bench);
}

// REALIGNMENT IN A DECIMATED RUN
// Realigning strobes in a pedestal run at DECIM 3: at phase 3 of the period of a processed
// crossing, at phase 7 of the period before one, whose update of n - 7 the cut leaves unmade,
// and at phase 0 between processed crossings. Then a return to RUN at the cut crossing itself,
// which the slots take at the next crossing, and two returns whose update the cut of a later
// strobe leaves unmade in some slots, so that the noise restart starts with their next update.
DKY_TEST(pedrun_realign) {
  bench.budget = 80000;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = ORBIT;
  setup.pileup = PILEUP;
  bench.edge_probability = 0.05;
  start_decimated(bench, setup, {{reg::NOISE_DEFAULT, 6000}});
  ModeWriter mode;
  mode.probe(bench, dky::MODE_PEDESTAL);
  StillReads still;
  std::vector<int> sample_channels;
  for (int s = 0; s < 11; s++) {
    const int index = bench.params.index_of_slot(s * bench.params.lanes() + s % bench.params.lanes());
    if (index >= 0 && index < bench.params.channels) sample_channels.push_back(index);
  }
  int cuts = 0;

  // Cuts in the pedestal run: n processed, n + 1 processed, neither
  for (const auto& [phase, offset] : std::vector<std::pair<int, int>>{{3, 0}, {7, 1}, {0, 4}}) {
    while ((bench.captured() + 3 + offset) % STEP != 0) bench.run_crossings(1);
    const int64_t n = bench.realign(phase) - 1;
    run_to(bench, n + 1);
    cuts++;
    const int64_t p = next_processed(bench, n + 1);
    const char* where = offset == 0 ? " of a processed crossing"
                        : offset == 1 ? " before a processed crossing"
                                      : " between processed crossings";
    const std::string what = "cut at phase " + std::to_string(phase) + where;

    // Slots 0 to 2, and for the cut at phase 3 the last three, whose update of n - 8 it leaves
    const size_t three = std::min<size_t>(3, sample_channels.size());
    std::vector<int> some(sample_channels.begin(), sample_channels.begin() + long(three));
    if (phase == 3) some.assign(sample_channels.end() - long(three), sample_channels.end());
    still.read(bench, some, p + 1, p + STEP - 1, what);
    bench.run_crossings(10);
  }

  // Return to RUN at the cut crossing
  const int64_t n = bench.realign(4) - 1;
  review::l1a_at(bench, n + 2);
  mode.at(bench, n, dky::MODE_RUN, dky::MODE_PEDESTAL);
  cuts++;
  run_to(bench, n + 40);

  // Returns whose update a later cut leaves unmade
  for (const auto& [phase, lead] : std::vector<std::pair<int, int>>{{2, 7}, {1, 8}}) {
    const int64_t p = bench.captured() + 14;
    mode.at(bench, p, dky::MODE_PEDESTAL, dky::MODE_RUN);
    run_to(bench, p + 30);
    const int64_t r = bench.captured() + 14;
    for (int64_t t = r + 2; t < r + 40; t += 5) review::l1a_at(bench, t);
    mode.at(bench, r, dky::MODE_RUN, dky::MODE_PEDESTAL);
    while (bench.captured() + 3 < r + lead) bench.step();
    if (bench.realign(phase) - 1 != r + lead) throw dky::Failure("the cut missed the crossing after the return");
    cuts++;
    run_to(bench, r + 50);
  }
  bench.edge_probability = 0;
  const dky::Model& model = end_run(bench);
  mode.check(bench);
  check_skip_rules(bench, model, 0, bench.captured(), "realignments");
  still.check(bench);
  compare(bench, true);
  review::expect_register(bench, review::PHASE_REALIGNS, uint32_t(cuts), "PHASE_REALIGNS");
}

// COMMITS IN A DECIMATED RUN
// With ORBIT_LEN 99 and BCID_PRESET 23, commits of DECIM 0 to 3 and 3 to 1 in PEDESTAL, and of
// 1 to 3 in RUN, where DECIM only gates updates. Then BCRs every 60 crossings keep the BCID from
// 0, so a commit takes B at F + 198, which the test places on a skipped crossing. The first such
// commit unmasks one channel and the whole of a gated lane, so their acquisitions start on the
// next processed crossing. The second takes DECIM back to 0 and leaves B itself skipped.
DKY_TEST(pedrun_commit) {
  constexpr int PRESET = 23;
  bench.budget = 100000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = 99;
  setup.pileup = PILEUP;
  bench.reset();
  dky::configure(bench, setup);
  bench.write(reg::BCID_PRESET, PRESET);
  bench.write(reg::PEDESTAL, K);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(80);
  std::vector<std::pair<int64_t, int>> commits;  // crossing B and DECIM from B
  auto commit_decim = [&](int decim) {
    bench.write(reg::PEDESTAL, uint32_t(K | decim << 4));
    const int64_t b = review::commit_ahead(bench, 2);
    review::wait_commit(bench);
    commits.push_back({b, decim});
  };
  commit_decim(3);
  bench.run_crossings(40);
  commit_decim(1);
  bench.run_crossings(30);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.adc.seed_probability = 0.004;
  for (int64_t t = bench.captured() + 30; t < bench.captured() + 200; t += 7) review::l1a_at(bench, t);
  commit_decim(3);
  bench.run_crossings(40);
  bench.adc.seed_probability = 0;
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  review::drain(bench);

  // Mask one channel and every used slot of lane 1, which gates the lane
  const int lone = at(bench, 2, 2);
  std::vector<int> masked = review::lane_slots(params, 1);
  masked.push_back(lone);
  for (int c : masked) bench.write(reg::channel(c, reg::CH_CTRL), 1);
  const int64_t masked_at = review::commit_ahead(bench, 2);
  review::wait_commit(bench);

  // BCRs from here on every 60 crossings
  const int64_t first_bcr = bench.captured() + 10;
  for (int64_t t = first_bcr; t < first_bcr + 1200; t += 60) bench.scripted[t].bcr = true;
  run_to(bench, first_bcr + 5);

  // Fallback commits with B on a skipped crossing
  StillReads still;
  std::vector<int64_t> fallbacks;
  auto fallback = [&](const std::string& what) {
    for (;;) {
      bench.wait_phase(2);
      const std::vector<uint32_t> bcid = schedule(bench, PRESET, bench.captured() + 2 * 99 + 20);
      const int64_t f = bench.captured() + 1;
      if (bcid[size_t(f + 198)] % STEP != 0) break;
      bench.run_crossings(1);
    }
    bench.write(reg::COMMIT, 1);
    int64_t f = 0;
    while (bench.capture_cycle(f) < bench.commit_cycle + 1) f++;
    const int64_t b = f + 198;
    const std::vector<uint32_t> bcid = schedule(bench, PRESET, b + 1);
    if (bcid[size_t(b)] % STEP == 0) bench.error(what + ": B = " + std::to_string(b) + " is not a skipped crossing");
    std::printf("%s: COMMIT in cycle %llu, B = %lld at BCID %u\n", what.c_str(), (unsigned long long)bench.commit_cycle,
                (long long)b, bcid[size_t(b)]);
    fallbacks.push_back(b);
    return b;
  };
  auto wait_fallback = [&] {
    const uint64_t longest = 11 * uint64_t(2 * 99 + 10) + 8;
    while (review::read(bench, reg::COMMIT) & 1) {
      if (bench.cycle - 2 > bench.commit_cycle + longest)
        throw dky::Failure("commit written in cycle " + std::to_string(bench.commit_cycle) + " still pending");
      bench.run_crossings(1);
    }
  };
  for (int c : masked) bench.write(reg::channel(c, reg::CH_CTRL), 0);
  const int64_t unmasked_at = fallback("unmask on a skipped crossing");
  const int64_t start = next_processed(bench, unmasked_at, PRESET);
  still.read(bench, {masked.front(), lone}, start + 1, next_processed(bench, start, PRESET) - 1,
             "first load after the unmask");
  wait_fallback();

  bench.write(reg::PEDESTAL, K);
  const int64_t decim_at = fallback("DECIM 0 from a skipped crossing");
  commits.push_back({decim_at, 0});
  wait_fallback();
  run_to(bench, decim_at + 20);

  // No BCR after the record that the model sees, because the readback still runs crossings
  for (auto& [crossing, input] : bench.scripted)
    if (crossing > bench.captured()) input.bcr = false;

  // The model against the rules
  const dky::Model& model = end_run(bench);
  const std::vector<int64_t> model_commits = model.commit_crossings();
  for (const auto& [b, decim] : commits)
    if (std::find(model_commits.begin(), model_commits.end(), b) == model_commits.end())
      bench.error("the model has no commit at crossing " + std::to_string(b));
  for (int64_t b : fallbacks)
    if (!skipped(model, b))
      bench.error("the model processes crossing B = " + std::to_string(b) + " of a fallback commit");
  if (skipped(model, decim_at + 1)) bench.error("the model skips the crossing after B of DECIM 0");
  check_skip_rules(bench, model, 0, bench.captured(), "commits");
  for (int c : {masked.front(), lone}) {
    const size_t q = size_t(params.slot_of_index(c));
    for (int64_t t = unmasked_at; t < start; t++)
      if (model.updated[size_t(t)][q])
        bench.error("the model updates " + name(bench, c) + " before its first presented crossing");
    const int64_t load = int64_t(model.samples[size_t(start)][q]) << 10;
    if (!model.updated[size_t(start)][q] || model.accumulator_history[q][size_t(start)] != load)
      bench.error("the model does not load " + name(bench, c) + " with the sample of crossing " +
                  std::to_string(start));
  }
  for (const auto& [b, decim] : commits) {
    if (model.mode[size_t(b)] != dky::MODE_RUN) continue;
    for (int64_t t = b; t < b + 30; t++) {
      const bool due = (model.bcid[size_t(t)] & ((1u << decim) - 1)) == 0;
      if (bool(model.updated[size_t(t)][0]) != due && !model.gated[size_t(t)][0] && !model.acquiring[size_t(t)][0])
        bench.error("crossing " + std::to_string(t) + " in RUN: the model's update of slot 0 does not follow DECIM " +
                    std::to_string(decim));
    }
  }
  std::printf("commits at %zu crossings, the unmask taken at %lld, masked at %lld\n", commits.size(), (long long)start,
              (long long)masked_at);
  still.check(bench);
  compare(bench);
}

// CUT CORNERS OF THE NOISE RESTART
// Two returns to RUN on a crossing whose BCID decimation gates, eight crossings before a cut at
// phases 1 and 2, so that the update of the return in slot 6, and at phase 2 in slot 7, is
// skipped but sets the noise, and the close update of n - 7 that follows it is applied. Then three
// acquisition starts on the cut crossing itself, while the noise restart of an earlier return is
// still in progress: from OFF into RUN at phase 3, by an unmask committed for it at phase 4, and
// from OFF into PEDESTAL at phase 5. The cut drops that crossing in every slot, and the start must
// still end the restart.
DKY_TEST(pedrun_cut_corners) {
  constexpr uint32_t NOISE_DEFAULT = 6000;
  bench.budget = 60000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = ORBIT;
  setup.pileup = PILEUP;
  start_decimated(bench, setup, {{reg::NOISE_DEFAULT, NOISE_DEFAULT}});
  ModeWriter mode;
  mode.probe(bench, dky::MODE_PEDESTAL);
  StillReads still;
  auto in_slot = [&](int s) {
    for (int lane = 0; lane < params.lanes(); lane++) {
      const int index = params.index_of_slot(s * params.lanes() + lane);
      if (index >= 0 && index < params.channels) return index;
    }
    throw dky::Failure("no physics channel in slot " + std::to_string(s));
  };
  auto cut_at = [&](int64_t n, int phase) {
    while (bench.captured() + 3 < n) bench.step();
    if (bench.realign(phase) - 1 != n) throw dky::Failure("the cut missed crossing " + std::to_string(n));
  };
  struct Corner {
    int64_t r, n;
    int phase;
    std::vector<int> channels;
    dky::Model seen;
  };
  std::vector<Corner> skipped_returns, starts;

  // Returns on BCID 7 mod 8 before cuts at phases 1 and 2. The saturated sample of n + 1 gates
  // the next applied update, which leaves a long still window after the update of n - 7.
  for (int phase : {1, 2}) {
    if (phase == 2) {
      mode.at(bench, bench.captured() + 14, dky::MODE_PEDESTAL, dky::MODE_RUN);
      run_to(bench, bench.captured() + 30);
    }
    const int64_t r = next_processed(bench, bench.captured() + 14) - 1, n = r + 8;
    std::vector<int> channels = {in_slot(6), in_slot(7)};
    for (int c : channels) saturate(bench, c, n + 1, n + 1);
    review::l1a_at(bench, r + 2);
    for (int64_t t = r + 11; t < r + 40; t += 5) review::l1a_at(bench, t);
    mode.at(bench, r, dky::MODE_RUN, dky::MODE_PEDESTAL);
    cut_at(n, phase);
    const dky::Model seen = still.read(bench, channels, n - 3, n + 8, "update after a skipped return, cut at phase " +
                                                                          std::to_string(phase));
    skipped_returns.push_back({r, n, phase, channels, seen});
    run_to(bench, r + 50);
  }

  // Leaving OFF into RUN on the cut crossing, during the restart of the second return. The
  // saturated samples of n + 2 to n + 7 hold the slots still after the load of n + 1.
  {
    const int64_t off = bench.captured() + 14, n = off + 10;
    const std::vector<int> channels = {in_slot(1), in_slot(6)};
    for (int c : channels) saturate(bench, c, n + 2, n + 7);
    for (int64_t t = n + 12; t < n + 60; t += 5) review::l1a_at(bench, t);
    mode.at(bench, off, dky::MODE_OFF, dky::MODE_RUN);
    cut_at(n, 3);
    mode.at(bench, n, dky::MODE_RUN, dky::MODE_OFF);
    const dky::Model seen = still.read(bench, channels, n + 2, n + 7, "start into RUN on the cut crossing");
    starts.push_back({-1, n, 3, channels, seen});
    run_to(bench, n + 120);
  }

  // An unmask committed for the cut crossing in RUN, during the restart of a third return
  {
    mode.at(bench, bench.captured() + 14, dky::MODE_PEDESTAL, dky::MODE_RUN);
    run_to(bench, bench.captured() + 30);
    const int64_t r = bench.captured() + 14;
    mode.at(bench, r, dky::MODE_RUN, dky::MODE_PEDESTAL);
    run_to(bench, r + 10);
    const std::vector<int> channels = {in_slot(0), in_slot(5)};
    for (int c : channels) bench.write(reg::channel(c, reg::CH_CTRL), 1);
    review::commit_ahead(bench, 2);
    review::wait_commit(bench);
    for (int c : channels) bench.write(reg::channel(c, reg::CH_CTRL), 0);
    const int64_t n = review::commit_ahead(bench, 4);
    for (int c : channels) saturate(bench, c, n + 2, n + 7);
    cut_at(n, 4);
    const dky::Model seen = still.read(bench, channels, n + 2, n + 7, "unmask on the cut crossing");
    starts.push_back({r, n, 4, channels, seen});
    run_to(bench, n + 120);
  }

  // A return at DECIM 3, then leaving OFF into PEDESTAL on a cut processed crossing, which
  // loads at the next processed crossing
  {
    mode.at(bench, bench.captured() + 14, dky::MODE_PEDESTAL, dky::MODE_RUN);
    run_to(bench, bench.captured() + 30);
    const int64_t r = bench.captured() + 14;
    for (int64_t t = r + 2; t < r + 30; t += 5) review::l1a_at(bench, t);
    mode.at(bench, r, dky::MODE_RUN, dky::MODE_PEDESTAL);
    run_to(bench, r + 40);
    const int64_t off = bench.captured() + 14, n = next_processed(bench, off + 8);
    const std::vector<int> channels = {in_slot(2), in_slot(7)};
    mode.at(bench, off, dky::MODE_OFF, dky::MODE_RUN);
    cut_at(n, 5);
    mode.at(bench, n, dky::MODE_PEDESTAL, dky::MODE_OFF);
    const dky::Model seen = still.read(bench, channels, n + 9, n + 15, "start into PEDESTAL on the cut crossing");
    starts.push_back({r, n, 5, channels, seen});
    run_to(bench, n + 30);
  }

  // The model against the rules: each corner reached as aimed
  const dky::Model& model = end_run(bench);
  auto slot = [&](int c) { return size_t(params.slot_of_index(c)); };
  mode.check(bench);
  check_skip_rules(bench, model, 0, bench.captured(), "cut corners");
  for (const Corner& corner : skipped_returns) {
    const size_t r = size_t(corner.r);
    if (model.realign_phase[size_t(corner.n) + 1] != corner.phase)
      bench.error("the model has no cut at phase " + std::to_string(corner.phase) + " of crossing " +
                  std::to_string(corner.n));
    for (int s = 6; s <= 5 + corner.phase; s++) {
      const int c = in_slot(s);
      const size_t q = slot(c);
      if (!model.returned[r][q] || model.updated[r][q] || model.noise_history[q][r] != int32_t(NOISE_DEFAULT) ||
          model.noise_restart[r][q] != 64)
        bench.error("stimulus: the update of the return " + std::to_string(r) + " of " + name(bench, c) +
                    " is not a skipped one that sets the noise");
      if (!model.updated[r + 1][q] || model.noise_restart[r + 1][q] != 63 ||
          model.noise_history[q][r + 1] == int32_t(NOISE_DEFAULT))
        bench.error("the model does not make the close update of " + std::to_string(r + 1) + " of " +
                    name(bench, c) + " after the skipped update of the return");
    }
  }
  for (const Corner& corner : starts) {
    const size_t n = size_t(corner.n);
    const bool leaves_off = model.mode[n - 1] == dky::MODE_OFF && model.mode[n] != dky::MODE_OFF;
    if (model.realign_phase[n + 1] != corner.phase || (corner.phase == 4) == leaves_off)
      bench.error("stimulus: crossing " + std::to_string(n) + " is not a cut crossing that leaves OFF or unmasks");
    for (int c : corner.channels) {
      const size_t q = slot(c);
      if (!leaves_off && (!model.config_at(int64_t(n) - 1).of_slot(params, int(q)).mask ||
                          model.config_at(int64_t(n)).of_slot(params, int(q)).mask))
        bench.error("stimulus: the unmask of " + name(bench, c) + " is not committed for crossing " +
                    std::to_string(n));
      const int restart = model.noise_restart[n - 1][q];
      if (restart < 1 || restart > 64)
        bench.error("stimulus: no noise restart of " + name(bench, c) + " in progress before crossing " +
                    std::to_string(n));
      if (!model.dropped[n][q] || !model.acquiring[n][q] || model.noise_restart[n][q] != 0)
        bench.error("the model does not start an acquisition of " + name(bench, c) + " that ends the restart at " +
                    "the cut crossing " + std::to_string(n));
      if (!corner.seen.acquiring_now[q] || corner.seen.pedestal[q].noise != int64_t(NOISE_DEFAULT))
        bench.error("the model does not load " + name(bench, c) + " after the start at " + std::to_string(n));
    }
  }
  still.check(bench);
  compare(bench, true);
  review::expect_register(bench, review::PHASE_REALIGNS, 5, "PHASE_REALIGNS");
}

// REALIGNMENT BESIDE A SKIPPED CROSSING AFTER A RETURN
// A return to RUN, eight crossings of RUN and one or two skipped crossings of PEDESTAL before RUN
// comes back, so the slots return once only. The return crossing is eight before the first
// skipped one. A cut at phase 9 of that skipped crossing drops slots 0 to 8 of it, and a cut at
// phase 0 of the RUN crossing after a single skipped one drops slots 2 to 10 of the skipped one.
// Neither dropped crossing was presented, so neither cut leaves a return to take, and the noise
// read after the next update must be that of the restart begun at the return.
DKY_TEST(pedrun_skipped_cut) {
  bench.budget = 60000;
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = ORBIT;
  setup.pileup = PILEUP;
  start_decimated(bench, setup, {{reg::NOISE_DEFAULT, 6000}});
  ModeWriter mode;
  mode.probe(bench, dky::MODE_PEDESTAL);
  StillReads still;
  const int lanes = bench.params.lanes();
  auto channels_of = [&](std::initializer_list<int> slots) {
    std::vector<int> found;
    for (int s : slots)
      for (int l = 0; l < lanes; l++) {
        const int index = bench.params.index_of_slot(s * lanes + (s + l) % lanes);
        if (index >= 0 && index < bench.params.channels) {
          found.push_back(index);
          break;
        }
      }
    return found;
  };
  auto residue = [&](int64_t t) { return schedule(bench, 0, t)[size_t(t)] % STEP; };
  std::vector<std::pair<int64_t, std::vector<int>>> returns;
  int cuts = 0;

  // The return falls three crossings past a processed one, so the crossings eight and nine
  // later are skipped in PEDESTAL
  for (const auto& [skips, phase] : std::vector<std::pair<int, int>>{{2, 9}, {1, 0}}) {
    int64_t r = bench.captured() + 14;
    while (residue(r) != 3) r++;
    const int64_t cut = skips == 2 ? r + 8 : r + 9;
    mode.at(bench, r, dky::MODE_RUN, dky::MODE_PEDESTAL);
    run_to(bench, cut - 3);
    if (bench.realign(phase) - 1 != cut) throw dky::Failure("the cut missed crossing " + std::to_string(cut));
    cuts++;
    mode.at(bench, r + 8, dky::MODE_PEDESTAL, dky::MODE_RUN);
    if (skips == 2) run_to(bench, cut + 1);  // capture cycles follow the cut from here
    mode.at(bench, r + 8 + skips, dky::MODE_RUN, dky::MODE_PEDESTAL);
    const std::vector<int> read = skips == 2 ? channels_of({0, 3, 6}) : channels_of({2, 5, 8});
    returns.push_back({r, read});
    still.read(bench, read, r + 14, r + 20, "cut at phase " + std::to_string(phase) + " after the return at " +
                                                std::to_string(r));
    const int64_t pedestal = bench.captured() + 14;
    mode.at(bench, pedestal, dky::MODE_PEDESTAL, dky::MODE_RUN);
    run_to(bench, pedestal + 2 * STEP);
  }

  // The model returns each slot at the return crossing and at no later crossing before the read
  const dky::Model& model = end_run(bench);
  mode.check(bench);
  check_skip_rules(bench, model, 0, bench.captured(), "cuts beside skipped crossings");
  for (const auto& [r, read] : returns)
    for (int c : read) {
      const size_t q = size_t(bench.params.slot_of_index(c));
      if (!model.returned[size_t(r)][q])
        bench.error("stimulus: the model does not return " + name(bench, c) + " at " + std::to_string(r));
      for (int64_t t = r + 1; t <= r + 20; t++)
        if (model.returned[size_t(t)][q])
          bench.error("the model returns " + name(bench, c) + " again at " + std::to_string(t));
    }
  still.check(bench);
  compare(bench, true);
  review::expect_register(bench, review::PHASE_REALIGNS, uint32_t(cuts), "PHASE_REALIGNS");
}

// REALIGNMENT OF THE FIRST CROSSING OUT OF OFF AFTER RESET
// After reset the lanes leave OFF into RUN or into PEDESTAL at DECIM 0 on a crossing that a
// realigning strobe cuts, at phase 1, 5 or 9, so that the cut drops slots of both lanes'
// channels whose history no lane has written since reset. One channel of each slot has its
// first samples masked, until a commit at an orbit start, or saturated, for forty crossings,
// so no acquisition loads or primes with the first sample. With no PEDESTAL crossing before,
// no slot returns to RUN. The lane values are read in still windows held by saturated samples:
// before the first load, after the load of the saturated ones, after the unmask and some
// updates later. Each start is a run of its own from reset, compared with the model before the
// next.
DKY_TEST(pedrun_reset_cut) {
  constexpr uint32_t NOISE_DEFAULT = 6000;
  bench.budget = 90000;
  const dky::Params& params = bench.params;
  const int lanes = params.lanes();
  for (const auto& [phase, target] : std::vector<std::pair<int, int>>{
           {1, dky::MODE_RUN}, {5, dky::MODE_PEDESTAL}, {9, dky::MODE_RUN}, {9, dky::MODE_PEDESTAL}}) {
    const std::string run = std::string(target == dky::MODE_RUN ? "RUN" : "PEDESTAL") + ", cut at phase " +
                            std::to_string(phase);
    std::printf("start into %s\n", run.c_str());

    // One channel of each slot, lanes taken in turn; the masked and saturated ones alternate
    std::vector<int> masked, saturated;
    for (int s = 0; s < 11; s++) {
      const int index = params.index_of_slot(s * lanes + s % lanes);
      if (index < 0 || index >= params.channels) continue;
      ((s + phase) % 2 == 0 ? masked : saturated).push_back(index);
    }
    std::vector<int> all = masked;
    all.insert(all.end(), saturated.begin(), saturated.end());

    RunSetup setup;
    setup.latency = LATENCY;
    setup.orbit_length = ORBIT;
    setup.pileup = PILEUP;
    bench.reset();
    dky::configure(bench, setup);
    bench.write(reg::NOISE_DEFAULT, NOISE_DEFAULT);
    bench.write(reg::PEDESTAL, uint32_t(K));
    for (int c : masked) bench.write(reg::channel(c, reg::CH_CTRL), 1);
    bench.commit();
    bench.start_strobes();
    ModeWriter mode;
    mode.probe(bench, dky::MODE_OFF);
    StillReads still;

    // The cut and the start on the same crossing n
    const int64_t n = bench.captured() + 14;
    for (int c : saturated) saturate(bench, c, n, n + 39);
    for (int c : all) saturate(bench, c, n + 42, n + 79);
    if (target == dky::MODE_RUN)
      for (int64_t t = n + 3; t < n + 300; t += 5) review::l1a_at(bench, t);
    while (bench.captured() + 3 < n) bench.step();
    if (bench.realign(phase) - 1 != n) throw dky::Failure("the cut missed crossing " + std::to_string(n));
    mode.at(bench, n, target, dky::MODE_OFF);
    still.read(bench, all, n + 2, n + 39, run + ", before the first load");
    still.read(bench, all, n + 42, n + 79, run + ", after the first load of the saturated");

    // The unmask at an orbit start u, then reads after its load and many updates later
    run_to(bench, n + 82);
    for (int c : masked) bench.write(reg::channel(c, reg::CH_CTRL), 0);
    const int64_t u = review::commit_ahead(bench, 4);
    for (int c : all) saturate(bench, c, u + 2, u + 39);
    for (int c : all) saturate(bench, c, u + 50, u + 87);
    still.read(bench, all, u + 2, u + 39, run + ", after the load at the unmask");
    still.read(bench, all, u + 50, u + 87, run + ", updates after the unmask");
    run_to(bench, u + 100);

    // The model against the stimulus: the cut and the start on n, dropped slots of both kinds
    // and no return to RUN
    const dky::Model& model = end_run(bench);
    mode.check(bench);
    if (model.realign_phase[size_t(n) + 1] != phase || model.mode[size_t(n) - 1] != dky::MODE_OFF ||
        model.mode[size_t(n)] != target)
      bench.error("stimulus: crossing " + std::to_string(n) + " is not a cut crossing that leaves OFF");
    int dropped_masked = 0, dropped_saturated = 0;
    for (int c : all) {
      const size_t q = size_t(params.slot_of_index(c));
      const bool is_masked = std::find(masked.begin(), masked.end(), c) != masked.end();
      if (model.dropped[size_t(n)][q]) (is_masked ? dropped_masked : dropped_saturated)++;
      for (int64_t t = 0; t < int64_t(model.returned.size()); t++)
        if (model.returned[size_t(t)][q])
          bench.error("the model returns " + name(bench, c) + " to RUN at crossing " + std::to_string(t) +
                      " with no PEDESTAL crossing before");
    }
    std::printf("%s: cut crossing %lld drops %d masked and %d saturated of the channels read, unmask at %lld\n",
                run.c_str(), (long long)n, dropped_masked, dropped_saturated, (long long)u);
    if (dropped_masked + dropped_saturated == 0)
      bench.error("stimulus: the cut at phase " + std::to_string(phase) + " drops none of the channels read");
    still.check(bench);
    compare(bench, true);
    review::expect_register(bench, review::PHASE_REALIGNS, 1, "PHASE_REALIGNS");
  }
}

// REALIGNMENT BESIDE A LANE GATED SINCE RESET
// Every used slot of lane 1 is masked before the strobes start, so the lane stays gated out of
// OFF into RUN and none of its history entries is written. An unmask of slot 0 alone, at the
// orbit start B, ungates the lane, and a cut at phase 3 of P(B) drops slots 5 to 10 of B - 1.
// The slots still masked have never acquired or seen a PEDESTAL crossing, so they must keep the
// noise of reset after the updates that follow.
DKY_TEST(pedrun_gated_cut) {
  constexpr uint32_t NOISE_DEFAULT = 3000;
  bench.budget = 40000;
  const dky::Params& params = bench.params;
  const int lanes = params.lanes();
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = 32;
  setup.pileup = PILEUP;
  bench.reset();
  dky::configure(bench, setup);
  bench.write(reg::NOISE_DEFAULT, NOISE_DEFAULT);
  bench.write(reg::PEDESTAL, uint32_t(K));
  const std::vector<int> gated = review::lane_slots(params, 1);
  for (int c : gated) bench.write(reg::channel(c, reg::CH_CTRL), 1);
  bench.commit();
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_RUN);
  for (int64_t t = bench.captured() + 10; t < bench.captured() + 150; t += 7) review::l1a_at(bench, t);
  bench.run_crossings(30);

  // The unmask of slot 0 at B and the cut at phase 3 of P(B)
  const int opened = params.index_of_slot(0 * lanes + 1);
  std::vector<int> held;
  for (int s : {5, 6, 7}) held.push_back(params.index_of_slot(s * lanes + 1));
  bench.write(reg::channel(opened, reg::CH_CTRL), 0);
  const int64_t b = review::commit_ahead(bench, 4);
  while (bench.captured() + 3 < b) bench.step();
  if (bench.realign(3) - 1 != b) throw dky::Failure("the cut missed crossing " + std::to_string(b));
  StillReads still;
  const dky::Model seen = still.read(bench, held, b + 3, b + 30, "masked slots after the cut");
  run_to(bench, b + 60);

  // The model against the stimulus
  const dky::Model& model = end_run(bench);
  const size_t first = size_t(params.slot_of_index(opened));
  if (model.bcid[size_t(b)] != 0 || model.realign_phase[size_t(b) + 1] != 3 || model.mode[size_t(b)] != dky::MODE_RUN)
    bench.error("stimulus: crossing " + std::to_string(b) + " is not an orbit start in RUN cut at phase 3");
  if (!model.config_at(b - 1).of_slot(params, int(first)).mask || model.config_at(b).of_slot(params, int(first)).mask ||
      !model.acquiring[size_t(b)][first])
    bench.error("stimulus: " + name(bench, opened) + " does not start to acquire at the unmask at " +
                std::to_string(b));
  for (int c : gated) {
    const size_t q = size_t(params.slot_of_index(c));
    for (int64_t t = 0; t < b; t++)
      if (model.acquiring[size_t(t)][q] || model.updated[size_t(t)][q])
        bench.error("stimulus: the model acquires or updates " + name(bench, c) + " at " + std::to_string(t) +
                    ", before the unmask");
  }
  for (int c : held) {
    const size_t q = size_t(params.slot_of_index(c));
    if (!model.config_at(b).of_slot(params, int(q)).mask || !model.dropped[size_t(b) - 1][q])
      bench.error("stimulus: " + name(bench, c) + " is not masked at B or not dropped at B - 1");
    for (int64_t t = 0; t < int64_t(model.returned.size()); t++)
      if (model.returned[size_t(t)][q] || model.acquiring[size_t(t)][q])
        bench.error("the model returns or acquires " + name(bench, c) + " at crossing " + std::to_string(t));
    if (seen.pedestal[q].noise != 0 || seen.acquiring_now[q])
      bench.error("the model leaves " + name(bench, c) + " with noise " + std::to_string(seen.pedestal[q].noise) +
                  " after the cut");
  }
  std::printf("unmask and cut at B = %lld, masked slots of lane 1 read after the update of %lld\n", (long long)b,
              (long long)b + 2);
  still.check(bench);
  compare(bench, true);
  review::expect_register(bench, review::PHASE_REALIGNS, 1, "PHASE_REALIGNS");
}

// RETURN TO RUN BESIDE A GATED LANE AND A REALIGNMENT
// A decimated pedestal run returns to RUN while every used slot of lane 1 is masked, from an
// orbit start B1 on, and an unmask of slot 0 alone at the orbit start B2 = B1 + 64 ungates the
// lane with a realigning strobe at phase p of P(B2). The cut drops slots p + 2 to 10 of
// B2 - 1, a crossing in which the gated lane processed nothing, 64 crossings after B1 - 1, the
// last crossing before the lane was gated. The slots left masked have no return at B2 or
// after it, so their noise must stay as it was.
// In a run gated after the return, the lane processes the return crossing, B1 - 1, and the
// commit at B1 that gates it also raises NOISE_DEFAULT, so a second return of a masked slot
// shows as the new default. In a run gated across the return, the lane is gated from B1 in
// PEDESTAL, so it loses the return at B1 + 11 and its masked slots keep the noise of the
// pedestal run. Each run starts from reset.
namespace {
struct GatedReturn {
  bool across;
  int phase;
};

void gated_return_runs(Bench& bench, const std::vector<GatedReturn>& runs_wanted) {
  constexpr uint32_t NOISE_DEFAULT = 3000, NOISE_DEFAULT_LATER = 5000;
  constexpr int LANE = 1;
  constexpr int64_t SPAN = 64;  // crossings from B1 to B2
  bench.budget = 40000 * runs_wanted.size();
  const dky::Params& params = bench.params;
  const std::vector<int> gated = review::lane_slots(params, LANE);
  const int opened = params.index_of_slot(0 * params.lanes() + LANE);
  std::vector<int> held;
  for (int c : gated)
    if (c != opened) held.push_back(c);

  int runs = 0, dropped_held = 0;
  for (const GatedReturn& run : runs_wanted) {
    const std::string what = std::string(run.across ? "gated across the return" : "gated after the return") +
                             ", cut at phase " + std::to_string(run.phase);
    std::printf("run: %s\n", what.c_str());
    RunSetup setup;
    setup.latency = LATENCY;
    setup.orbit_length = 32;
    setup.pileup = PILEUP;
    start_decimated(bench, setup, {{reg::NOISE_DEFAULT, NOISE_DEFAULT}});
    bench.run_crossings(4 * STEP);
    ModeWriter mode;
    mode.probe(bench, dky::MODE_PEDESTAL);
    StillReads still;

    // The lane gated at B1 and the return to RUN at B1 - 1 or B1 + 11
    for (int c : gated) bench.write(reg::channel(c, reg::CH_CTRL), 1);
    bench.write(reg::NOISE_DEFAULT, NOISE_DEFAULT_LATER);
    const int64_t b1 = review::commit_ahead(bench, 6);
    const int64_t r = run.across ? b1 + 11 : b1 - 1;
    mode.at(bench, r, dky::MODE_RUN, dky::MODE_PEDESTAL);
    for (int64_t t = r + 3; t < r + 120; t += 7) review::l1a_at(bench, t);
    review::wait_commit(bench);

    // The unmask of slot 0 at B2 and the cut at phase p of P(B2)
    run_to(bench, b1 + SPAN - 12);
    bench.write(reg::channel(opened, reg::CH_CTRL), 0);
    const int64_t b2 = review::commit_ahead(bench, 4);
    if (b2 != b1 + SPAN) throw dky::Failure("the unmask is committed for " + std::to_string(b2) + ", not B1 + 64");
    while (bench.captured() + 3 < b2) bench.step();
    if (bench.realign(run.phase) - 1 != b2) throw dky::Failure("the cut missed crossing " + std::to_string(b2));
    const dky::Model seen = still.read(bench, held, b2 + 3, b2 + 30, what + ", masked slots after the cut");
    run_to(bench, b2 + 60);

    // The model against the stimulus and the rules of Return to RUN
    const dky::Model& model = end_run(bench);
    mode.check(bench);
    const size_t first = size_t(params.slot_of_index(opened));
    if (model.bcid[size_t(b1)] != 0 || model.bcid[size_t(b2)] != 0 || model.mode[size_t(b2)] != dky::MODE_RUN ||
        model.realign_phase[size_t(b2) + 1] != run.phase)
      bench.error("stimulus: crossings " + std::to_string(b1) + " and " + std::to_string(b2) +
                  " are not orbit starts with a cut of B2 at phase " + std::to_string(run.phase));
    const bool returned_before = model.mode[size_t(b1) - 1] == dky::MODE_RUN && !model.skipped[size_t(b1) - 1];
    const bool gated_in_pedestal = model.mode[size_t(b1)] == dky::MODE_PEDESTAL && model.mode[size_t(r)] == dky::MODE_RUN;
    if (run.across ? !gated_in_pedestal : !returned_before)
      bench.error("stimulus: the return at " + std::to_string(r) + " does not fall " +
                  (run.across ? "after B1, in the gated lane" : "on B1 - 1, before the lane is gated"));
    for (int c : gated) {
      const size_t q = size_t(params.slot_of_index(c));
      if (model.config_at(b1 - 1).of_slot(params, int(q)).mask)
        bench.error("stimulus: " + name(bench, c) + " is masked before B1");
      for (int64_t t = b1; t < b2; t++)
        if (!model.config_at(t).of_slot(params, int(q)).mask)
          bench.error("stimulus: " + name(bench, c) + " is unmasked at " + std::to_string(t) + ", before B2");
    }
    if (!model.acquiring[size_t(b2)][first] || model.config_at(b2).of_slot(params, int(first)).mask)
      bench.error("stimulus: " + name(bench, opened) + " does not start to acquire at the unmask at " +
                  std::to_string(b2));
    int dropped = 0;
    for (int c : held) {
      const size_t q = size_t(params.slot_of_index(c));
      if (!model.config_at(b2).of_slot(params, int(q)).mask)
        bench.error("stimulus: " + name(bench, c) + " is not masked at B2");
      dropped += model.dropped[size_t(b2) - 1][q];
      if (c >= 128) continue;
      const bool returns = !run.across;
      if (bool(model.returned[size_t(r)][q]) != returns)
        bench.error("the model " + std::string(returns ? "does not return " : "returns ") + name(bench, c) +
                    " at crossing " + std::to_string(r));
      for (int64_t t = r + 1; t < int64_t(model.returned.size()); t++)
        if (model.returned[size_t(t)][q] || model.acquiring[size_t(t)][q])
          bench.error("the model returns or acquires " + name(bench, c) + " at crossing " + std::to_string(t));
      const int64_t before = returns ? int64_t(NOISE_DEFAULT) : model.noise_history[q][size_t(b1) - 1];
      if (seen.pedestal[q].noise != before || before == int64_t(NOISE_DEFAULT_LATER) || before == 0)
        bench.error("the model leaves " + name(bench, c) + " with noise " + std::to_string(seen.pedestal[q].noise) +
                    " after the cut, where it had " + std::to_string(before));
    }
    std::printf("%s: return at %lld, B1 = %lld, B2 = %lld, %d masked slots dropped at B2 - 1\n", what.c_str(),
                (long long)r, (long long)b1, (long long)b2, dropped);
    if (dropped == 0) bench.error("stimulus: the cut at phase " + std::to_string(run.phase) + " drops no masked slot");
    dropped_held += dropped;
    still.check(bench);
    compare(bench, true);
    review::expect_register(bench, review::PHASE_REALIGNS, 1, "PHASE_REALIGNS");
    runs++;
  }
  std::printf("%d runs, %d masked slots dropped by the cuts\n", runs, dropped_held);
}
}  // namespace

// Gated after the return, cut at phases 3 and 5
DKY_TEST(pedrun_gated_return) { gated_return_runs(bench, {{false, 3}, {false, 5}}); }

// Gated after the return, cut at phase 0, which leaves every slot of B2 unprocessed
DKY_TEST(pedrun_gated_return_phase0) { gated_return_runs(bench, {{false, 0}}); }

// Gated across the return, cut at phases 0, 3 and 5
DKY_TEST(pedrun_gated_lost_return) { gated_return_runs(bench, {{true, 0}, {true, 3}, {true, 5}}); }
