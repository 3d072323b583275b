// Directed tests of the edge outputs and of lane gating across run-mode changes.

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

constexpr int PEAK_COUNTS = 300;

struct EdgeWant {
  int64_t crossing;
  uint8_t left, right;
  std::string what;
};

class ModeEdges {
 public:
  ModeEdges(Bench& bench, const std::vector<int>& channels) : bench_(bench), channels_(channels) {}

  // One sample well above baseline, which the hit finder takes as a peak
  void peak(int index, int64_t crossing) {
    if (crossing <= bench_.captured() + 2)
      throw dky::Failure("peak at crossing " + std::to_string(crossing) + " placed too late");
    const int channel = channels_[size_t(index)];
    const long base = std::lround(bench_.adc.baseline[size_t(channel)]);
    bench_.adc.forced[{channel, crossing}] = uint16_t(base + PEAK_COUNTS);
  }

  // RUN_MODE write that ends in the given cycle
  void mode_at(uint64_t cycle, int mode, int current) {
    const dky::ApbResult result =
        review::access_in_cycle(bench_, cycle, reg::RUN_MODE, true, uint32_t(mode), uint32_t(current), waits_);
    waits_ = result.waits;
  }

  // Left entry i and right entry 2 - i select channel i of the three
  uint8_t bits(bool left, uint8_t hits) const {
    if (left) return hits;
    return uint8_t((hits & 1) << 2 | (hits & 2) | (hits & 4) >> 2);
  }

  void want(int64_t crossing, uint8_t hits, const std::string& what) {
    wants_.push_back({crossing, bits(true, hits), bits(false, hits), what});
  }

  void want_mode(int64_t crossing, int mode, const std::string& what) { modes_.push_back({crossing, mode, what}); }

  // The rules through the model, then the outputs seen against the same values
  void check() {
    dky::Model model = bench_.model;
    model.crossings.resize(size_t(bench_.captured() + 1));
    model.run();
    for (const ModeWant& m : modes_) {
      if (model.mode[size_t(m.crossing)] != m.mode)
        bench_.error(m.what + ": crossing " + std::to_string(m.crossing) + " has run mode " +
                     std::to_string(model.mode[size_t(m.crossing)]) + ", aimed at " + std::to_string(m.mode));
    }
    for (const EdgeWant& w : wants_) {
      const size_t t = size_t(w.crossing);
      const std::string at = w.what + ", crossing " + std::to_string(w.crossing);
      if (model.edge_left_out[t] != w.left || model.edge_right_out[t] != w.right)
        bench_.error(at + ": the model gives left " + std::to_string(model.edge_left_out[t]) + " right " +
                     std::to_string(model.edge_right_out[t]) + ", expected " + std::to_string(w.left) + " and " +
                     std::to_string(w.right));
      const auto left = bench_.edge_left_seen.find(w.crossing), right = bench_.edge_right_seen.find(w.crossing);
      if (left == bench_.edge_left_seen.end() || right == bench_.edge_right_seen.end()) {
        bench_.error(at + ": no edge outputs seen");
        continue;
      }
      if (left->second != model.edge_left_out[t] || right->second != model.edge_right_out[t])
        bench_.error(at + ": edge outputs left " + std::to_string(left->second) + " right " +
                     std::to_string(right->second) + ", the model gives " + std::to_string(model.edge_left_out[t]) +
                     " and " + std::to_string(model.edge_right_out[t]));
    }
    std::printf("edge outputs checked in %zu periods, run modes at %zu crossings\n", wants_.size(), modes_.size());
  }

 private:
  struct ModeWant {
    int64_t crossing;
    int mode;
    std::string what;
  };
  Bench& bench_;
  std::vector<int> channels_;
  std::vector<EdgeWant> wants_;
  std::vector<ModeWant> modes_;
  int waits_ = -1;
};

uint32_t select_word(const std::vector<int>& channels) {
  uint32_t word = 0;
  for (size_t i = 0; i < channels.size(); i++) word |= uint32_t(0x80 | channels[i]) << (8 * i);
  return word;
}

// Values of a gated lane, which hold still, and the status of a neighbouring lane in acquisition
void expect_gated_values(Bench& bench, int lane, int neighbour) {
  const dky::Params& params = bench.params;
  const dky::Model model = review::model_now(bench);
  const dky::Config last = model.config_at(int64_t(model.crossings.size()) - 1);
  auto status = [&](int slot) {
    return uint32_t(model.acquiring_now[size_t(slot)]) | uint32_t(last.of_slot(params, slot).mask) << 1;
  };
  for (int c : review::lane_slots(params, lane)) {
    const int slot = params.slot_of_index(c);
    const std::string what = "gated lane " + std::to_string(lane) + ", channel " + std::to_string(c);
    review::expect_register(bench, reg::lane_value(c, reg::CH_PEDESTAL),
                            uint32_t(model.pedestal[size_t(slot)].accumulator) & 0xFFFFFF, what + " CH_PEDESTAL");
    review::expect_register(bench, reg::lane_value(c, reg::CH_NOISE),
                            uint32_t(model.pedestal[size_t(slot)].noise) & 0xFFFF, what + " CH_NOISE");
    review::expect_register(bench, reg::lane_value(c, reg::CH_STATUS), status(slot), what + " CH_STATUS");
  }
  for (int c : review::lane_slots(params, neighbour))
    review::expect_register(bench, reg::lane_value(c, reg::CH_STATUS), status(params.slot_of_index(c)),
                            "lane " + std::to_string(neighbour) + ", channel " + std::to_string(c) + " CH_STATUS");
}

}  // namespace

// RUN MODE CHANGES UNDER THE EDGE OUTPUTS
// The edge outputs of crossing t follow the run mode of t, not that of t + 3. Peaks on the
// three selected channels at m - 3, m - 2 and m - 1 around a first OFF crossing m, and at m'
// and m' + 2 around a return to RUN at m', show which crossing's mode was used. A slot that
// leaves OFF acquires, so H(m') and the bits after it are zero by rule. No peak falls on m'
// itself, whose sample primes the filter.
DKY_TEST(edge_mode_change) {
  bench.budget = 60000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 64;
  setup.edges = false;
  review::start(bench, setup);

  const std::vector<int> channels = {1, 2, 3};
  bench.write(reg::EDGE_LEFT_0, select_word(channels));
  bench.write(reg::EDGE_LEFT_0 + 4, 0);
  bench.write(reg::EDGE_RIGHT_0, select_word({channels[2], channels[1], channels[0]}));
  bench.write(reg::EDGE_RIGHT_0 + 4, 0);
  bench.commit();
  bench.run_crossings(4);
  ModeEdges edges(bench, channels);

  // RUN to OFF ending in the capture cycle of m, or a cycle later, which makes it m + 1
  for (int delta : {0, 1}) {
    const std::string what = std::string("OFF written ") + (delta ? "a cycle after" : "in") + " the capture cycle of m";
    const int64_t m = bench.captured() + 14;
    edges.peak(0, m - 3);
    edges.peak(1, m - 2);
    edges.peak(2, m - 1);
    edges.mode_at(bench.capture_cycle(m) + uint64_t(delta), dky::MODE_OFF, dky::MODE_RUN);
    const int64_t off = m + delta;
    edges.want_mode(off - 1, dky::MODE_RUN, what);
    edges.want_mode(off, dky::MODE_OFF, what);
    if (delta == 0) {
      edges.want(m - 3, 1, what + ", H(m - 3) in P(m)");
      edges.want(m - 2, 2, what + ", H(m - 2) in P(m + 1)");
      edges.want(m - 1, 0, what + ", zeros in P(m + 2)");
    } else {
      edges.want(m - 3, 1, what + ", both modes RUN");
      edges.want(m - 2, 2, what + ", H(m - 2) in P(m + 1)");
      edges.want(m - 1, 4, what + ", H(m - 1) in P(m + 2)");
      edges.want(m, 0, what + ", zeros in P(m + 3)");
    }
    edges.want(off + 1, 0, what + ", OFF crossing");

    // Back to RUN ending in the capture cycle of m'
    const int64_t back = bench.captured() + 14;
    edges.peak(0, back - 2);
    edges.peak(1, back + 1);
    edges.peak(2, back + 2);
    edges.mode_at(bench.capture_cycle(back), dky::MODE_RUN, dky::MODE_OFF);
    const std::string again = what + ", RUN again at m'";
    edges.want_mode(back - 1, dky::MODE_OFF, again);
    edges.want_mode(back, dky::MODE_RUN, again);
    edges.want(back - 2, 0, again + ", OFF crossing");
    edges.want(back - 1, 0, again + ", zeros in P(m' + 2)");
    edges.want(back, 0, again + ", H(m') acquiring in P(m' + 3)");
    edges.want(back + 1, 0, again + ", acquiring");
    edges.want(back + 2, 0, again + ", acquiring");
    bench.run_crossings(150);
  }

  // One OFF crossing m between RUN crossings
  {
    const std::string what = "one OFF crossing";
    const int64_t m = bench.captured() + 14;
    edges.peak(0, m - 3);
    edges.peak(1, m - 2);
    edges.peak(2, m - 1);
    edges.mode_at(bench.capture_cycle(m), dky::MODE_OFF, dky::MODE_RUN);
    edges.mode_at(bench.capture_cycle(m + 1), dky::MODE_RUN, dky::MODE_OFF);
    edges.want_mode(m - 1, dky::MODE_RUN, what);
    edges.want_mode(m, dky::MODE_OFF, what);
    edges.want_mode(m + 1, dky::MODE_RUN, what);
    edges.want(m - 3, 1, what + ", H(m - 3) in P(m)");
    edges.want(m - 2, 2, what + ", H(m - 2) in P(m + 1)");
    edges.want(m - 1, 0, what + ", zeros in P(m + 2)");
    edges.want(m, 0, what + ", OFF crossing");
    edges.want(m + 1, 0, what + ", acquiring");
    bench.run_crossings(150);
  }

  // RUN to PEDESTAL at n and back to RUN at n', peaks on both sides of each change
  for (int to : {dky::MODE_PEDESTAL, dky::MODE_RUN}) {
    const int from = to == dky::MODE_RUN ? dky::MODE_PEDESTAL : dky::MODE_RUN;
    const std::string what = to == dky::MODE_RUN ? "PEDESTAL to RUN" : "RUN to PEDESTAL";
    const int64_t n = bench.captured() + 14;
    edges.peak(0, n - 3);
    edges.peak(1, n - 1);
    edges.peak(2, n);
    edges.peak(0, n + 2);
    edges.mode_at(bench.capture_cycle(n), to, from);
    edges.want_mode(n - 1, from, what);
    edges.want_mode(n, to, what);
    edges.want(n - 3, 1, what + ", H(n - 3) in P(n)");
    edges.want(n - 2, 0, what + ", no peak");
    edges.want(n - 1, 2, what + ", H(n - 1) in P(n + 2)");
    edges.want(n, 4, what + ", H(n) in P(n + 3)");
    edges.want(n + 2, 1, what + ", H(n + 2) in P(n + 5)");
    bench.run_crossings(24);
  }

  edges.check();
  review::finish(bench, setup.latency);
}

// LANE MASKED FROM THE FIRST RUN CROSSING
// After at least nine OFF crossings, one commit at B masks every used slot of a lane whose slots
// were all unmasked, and RUN is written in the capture cycle of B. B starts the acquisition of
// every other lane, while this lane is gated from B on. Some tens of crossings of RUN with
// traffic and L1As follow, then a second commit unmasks the lane. Lane 0 goes first, straight
// from lock, and the last lane after a pause in OFF.
DKY_TEST(lane_mask_at_run) {
  constexpr int OFF_CROSSINGS = 9;
  bench.budget = 60000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  bench.reset();
  dky::configure(bench, setup);
  bench.start_strobes();

  struct Round {
    int lane;
    int64_t last_on, masked_at, unmasked_at;
  };
  std::vector<Round> rounds;
  int waits = -1;
  for (int lane : {0, params.lanes() - 1}) {
    bench.adc.seed_probability = 0;
    const int64_t last_on = bench.captured();
    for (int c : review::lane_slots(params, lane)) bench.write(reg::channel(c, reg::CH_CTRL), 1);
    const int64_t b = review::commit_ahead(bench, 14);
    if (b - 1 - last_on < OFF_CROSSINGS)
      throw dky::Failure("only " + std::to_string(b - 1 - last_on) + " OFF crossings before B");

    // RUN from B on, with traffic
    const dky::ApbResult result = review::access_in_cycle(bench, bench.capture_cycle(b), reg::RUN_MODE, true,
                                                          dky::MODE_RUN, dky::MODE_OFF, waits);
    waits = result.waits;
    bench.adc.seed_probability = 0.01;
    for (int64_t t = b + 3; t < b + 60; t += 4) review::l1a_at(bench, t);
    review::wait_commit(bench);
    review::run_to(bench, b + 40);
    expect_gated_values(bench, lane, lane == 0 ? 1 : lane - 1);

    for (int c : review::lane_slots(params, lane)) bench.write(reg::channel(c, reg::CH_CTRL), 0);
    const int64_t unmasked_at = review::commit_ahead(bench, 2);
    for (int64_t t = unmasked_at + 2; t < unmasked_at + 40; t += 4) review::l1a_at(bench, t);
    review::wait_commit(bench);
    review::run_to(bench, unmasked_at + 60);
    rounds.push_back({lane, last_on, b, unmasked_at});

    bench.adc.seed_probability = 0;
    review::drain(bench);
    dky::set_mode(bench, dky::MODE_OFF);
  }
  review::finish(bench, setup.latency);
  dky::check_readback(bench);

  // The record against the case
  const dky::Model& model = bench.model;
  const std::vector<int64_t> commits = model.commit_crossings();
  for (const Round& round : rounds) {
    const std::string what = "lane " + std::to_string(round.lane);
    for (int64_t b : {round.masked_at, round.unmasked_at})
      if (std::find(commits.begin(), commits.end(), b) == commits.end())
        bench.error(what + ": the model has no commit at crossing " + std::to_string(b));
    for (int64_t t = round.masked_at - OFF_CROSSINGS; t < round.masked_at; t++)
      if (model.mode[size_t(t)] != dky::MODE_OFF) bench.error(what + ": crossing " + std::to_string(t) + " not OFF");
    if (model.mode[size_t(round.masked_at)] != dky::MODE_RUN)
      bench.error(what + ": B = " + std::to_string(round.masked_at) + " not RUN");
    const dky::Config before = model.config_at(round.masked_at - 1), at = model.config_at(round.masked_at);
    for (int c : review::lane_slots(params, round.lane)) {
      const int slot = params.slot_of_index(c);
      if (before.of_slot(params, slot).mask || !at.of_slot(params, slot).mask)
        bench.error(what + ": channel " + std::to_string(c) + " not masked from B alone");
    }
    std::printf("%s masked at crossing %lld after %lld OFF crossings, unmasked at %lld\n", what.c_str(),
                (long long)round.masked_at, (long long)(round.masked_at - 1 - round.last_on),
                (long long)round.unmasked_at);
  }
}
