// Hit counter clears by CH_HIT_COUNT writes while every channel keeps hitting.
#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

// Every physics channel gets a spike at each crossing 16k. Shadow replays start at BCID 14 of a
// 64-crossing orbit and carry their spike at sample 2, so they hit on the same crossings.
constexpr int SPIKE_PERIOD = 16;
constexpr int ORBIT = 64;
constexpr int SPIKE = 150;
constexpr int SHADOW_SAMPLE = 2;
constexpr int START_BCID = SPIKE_PERIOD - SHADOW_SAMPLE;

// Round accesses keep out of the capture cycles of t + 1 to t + 4 of a spike at t, so that only
// the edge cases meet a count
constexpr uint64_t QUIET_FROM = 11 * 4 + 1;
constexpr uint64_t QUIET_TO = 11 * (SPIKE_PERIOD + 1) - 1;
constexpr uint64_t ACCESS_CYCLES = 10;  // setup, access and up to 6 wait states

struct Access {
  uint64_t first = 0, last = 0;
  int index = 0;
  bool write = false;
  uint32_t data = 0;
  bool error = false;
  std::string when;
  bool edge = false;       // placed on a count edge
  int64_t crossing = -1;   // of that count
};

class HitCounters {
 public:
  // Spikes are placed two periods ahead of the captures
  explicit HitCounters(Bench& bench) : bench_(bench) {
    bench.cycle_hooks.push_back([this](Bench& b) {
      if (b.locked() && next_spike_ <= b.captured() + 2 * SPIKE_PERIOD) spikes_until(b.captured() + 2 * SPIKE_PERIOD);
    });
  }
  ~HitCounters() { bench_.cycle_hooks.clear(); }

  std::vector<int> indices() const {
    std::vector<int> list;
    for (int c = 0; c < bench_.params.channels; c++) list.push_back(c);
    for (int j = 0; j < 4; j++) list.push_back(128 + j);
    return list;
  }

  void spikes_until(int64_t crossing) {
    for (int64_t t = next_spike_; t <= crossing; t += SPIKE_PERIOD) {
      if (t <= bench_.captured() + 1) throw dky::Failure("spike of crossing " + std::to_string(t) + " set too late");
      for (int c = 0; c < bench_.params.channels; c++)
        bench_.adc.forced[{c, t}] = uint16_t(bench_.adc.baseline[size_t(c)] + SPIKE);
      next_spike_ = t + SPIKE_PERIOD;
    }
  }

  void wait_quiet() {
    for (;;) {
      const uint64_t offset = (bench_.cycle - bench_.capture_cycle(0)) % (11 * SPIKE_PERIOD);
      if (offset >= QUIET_FROM && offset + ACCESS_CYCLES <= QUIET_TO) return;
      bench_.step();
    }
  }

  void read(int index, const std::string& when) {
    wait_quiet();
    Access access;
    access.first = bench_.cycle;
    const dky::ApbResult result = bench_.read(reg::lane_value(index, reg::CH_HIT_COUNT));
    access.last = bench_.cycle - 1;
    access.index = index;
    access.data = result.data;
    access.error = result.error;
    access.when = when;
    accesses_.push_back(access);
  }

  void clear(int index, uint32_t data, const std::string& when) {
    wait_quiet();
    Access access;
    access.first = bench_.cycle;
    const dky::ApbResult result = bench_.write(reg::lane_value(index, reg::CH_HIT_COUNT), data);
    access.last = bench_.cycle - 1;
    access.index = index;
    access.write = true;
    access.error = result.error;
    access.when = when;
    accesses_.push_back(access);
  }

  void sweep(const std::string& when) {
    for (int index : indices()) read(index, when);
  }

  // A clear whose edge, or a read whose sampled cycle, lies delta cycles from the edge that
  // ends the count of the next spike that leaves room for the probes. Both act at c - 2.
  void on_edge(int index, bool write, int delta) {
    const dky::Params& params = bench_.params;
    const int slot = params.slot_of_index(index);
    const int phase = slot / params.lanes();
    int64_t t = bench_.captured() + 1;
    uint64_t edge = 0;
    for (;; t++) {
      if (index >= 128 ? t % ORBIT != START_BCID + SHADOW_SAMPLE : t % SPIKE_PERIOD != 0) continue;
      edge = bench_.capture_cycle(t + 1) + 11 + uint64_t(phase);
      if (edge + 2 + uint64_t(delta) >= bench_.cycle + dky::review::PLACE_AHEAD + 4) break;
    }
    const std::string when = std::string(write ? "clear" : "read") + " at count edge " +
                             (delta < 0 ? "- 1" : delta > 0 ? "+ 1" : "+ 0") + ", phase " + std::to_string(phase);
    Access access;
    const uint32_t address = reg::lane_value(index, reg::CH_HIT_COUNT);
    const dky::ApbResult result = review::access_in_cycle(bench_, edge + 2 + uint64_t(delta), address, write);
    access.last = bench_.cycle - 1;
    access.first = access.last - 1 - uint64_t(result.waits);
    access.index = index;
    access.write = write;
    access.data = result.data;
    access.error = result.error;
    access.when = when;
    access.edge = true;
    access.crossing = t;
    accesses_.push_back(access);
    if (write) read(index, when + ", read after");
  }

  // Once the model has run: each access clear of every count, then each value
  void check() {
    const dky::Model& model = bench_.model;
    const dky::Params& params = bench_.params;
    int mismatches = 0, reads = 0, clears = 0, depend = 0;
    std::map<std::string, std::pair<uint32_t, int>> rounds;  // sum read and channels at 0
    for (const Access& access : accesses_) {
      const int slot = params.slot_of_index(access.index);
      const std::string name = access.when + ": channel " + std::to_string(access.index);
      if (slot < 0) {
        if (!access.error) bench_.error(name + ": access of an absent channel gave no PSLVERR");
        continue;
      }
      if (access.error) bench_.error(name + ": PSLVERR on CH_HIT_COUNT");
      const std::vector<int64_t>& peaks = model.counted_peaks[size_t(slot)];
      if (access.edge && std::find(peaks.begin(), peaks.end(), access.crossing) == peaks.end())
        bench_.error(name + ": " + access.when + ": the model counts no peak of crossing " + std::to_string(access.crossing));
      for (int64_t t : peaks) {
        if (access.edge) break;
        const uint64_t from = model.crossings[size_t(t) + 1].capture_cycle;
        const uint64_t to = from + 33;
        if (access.last >= from && access.first <= to)
          bench_.error(name + ": access in cycles " + std::to_string(access.first) + " to " +
                       std::to_string(access.last) + " meets the count of crossing " + std::to_string(t));
      }
      if (access.write) {
        clears++;
        continue;
      }
      reads++;
      const uint64_t sampled = dky::Model::sampled_cycle(reg::lane_value(access.index, reg::CH_HIT_COUNT), access.last);
      const uint32_t want = model.hit_count_at(slot, sampled);
      if (access.edge || access.when.find("count edge") != std::string::npos) {
        std::printf("hit counters %s: channel %d reads %u, expected %u\n", access.when.c_str(), access.index,
                    access.data, want);
      } else {
        rounds[access.when].first += access.data;
        rounds[access.when].second += access.data == 0;
      }
      uint32_t uncleared = 0;
      for (int64_t t : model.counted_peaks[size_t(slot)]) uncleared += model.count_cycle(slot, t) < sampled;
      depend += std::min(uncleared, 0xFFFFu) != want;
      if (access.data != want && ++mismatches <= 10)
        bench_.error(name + ": CH_HIT_COUNT reads " + std::to_string(access.data) + ", expected " +
                     std::to_string(want));
    }
    if (mismatches > 10) bench_.error(std::to_string(mismatches) + " counter reads differ from the model");
    for (int index : indices())
      if (model.counted_peaks[size_t(params.slot_of_index(index))].empty())
        bench_.error("channel " + std::to_string(index) + " never counted a peak");
    std::printf("hit counters: %d reads and %d clears checked, %d differ, %d expected values set by a clear\n", reads,
                clears, mismatches, depend);
    for (const auto& [when, round] : rounds)
      std::printf("hit counters %s: sum %u, %d at 0\n", when.c_str(), round.first, round.second);
  }

 private:
  Bench& bench_;
  int64_t next_spike_ = SPIKE_PERIOD;
  std::vector<Access> accesses_;
};

// A physics channel of each lane, at a different slot in each
std::vector<int> one_per_lane(const dky::Params& params, int shift) {
  std::vector<int> list;
  for (int l = 0; l < params.lanes(); l++) {
    for (int k = 0; k < 11; k++) {
      const int channel = ((l + shift + k) % 11) * params.lanes() + l;
      if (channel < params.channels) {
        list.push_back(channel);
        break;
      }
    }
  }
  return list;
}

void shadow_replays(Bench& bench) {
  bench.write(reg::ST_SHAPE + 4 * SHADOW_SAMPLE, SPIKE);
  for (int j = 0; j < 4; j++)
    bench.write(reg::ST_EXPECT_0 + 4 * uint32_t(j), 1u << SHADOW_SAMPLE | 7u << (15 + SHADOW_SAMPLE));
  bench.write(reg::ST_CTRL, 1u | uint32_t(START_BCID) << 4);
}

}  // namespace

// CLEARS WITH HITS FLOWING
// The rounds clear and read in the quiet part of a spike period, and every channel is read
// before and after each round. The edge cases then land a clear one edge before, on and after
// a count, and a read on either side of it, on slots at phases 0, 1, 7 and 10.
DKY_TEST(hit_count_clear) {
  bench.budget = 60000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.orbit_length = ORBIT;
  setup.latency = 20;
  setup.edges = false;
  setup.short_filter = false;
  setup.pedestal_crossings = 90;
  HitCounters counters(bench);

  bench.reset();
  shadow_replays(bench);
  review::lock(bench, setup);
  bench.l1a_rate = 1.0 / 20;
  counters.wait_quiet();
  bench.run_crossings(2 * SPIKE_PERIOD);
  counters.sweep("before any clear");

  // First round: one channel per lane, the shadows, absent channels and COUNTER_CLEAR
  const uint32_t patterns[] = {0, 0xFFFFFFFF, 0x0000FFFF, 0x00001234};
  const std::vector<int> first = one_per_lane(params, 0);
  for (size_t i = 0; i < first.size(); i++) counters.clear(first[i], patterns[i % 4], "first round");
  for (int j = 0; j < 4; j++) counters.clear(128 + j, patterns[j], "first round");
  for (int absent : {params.channels, 127}) {
    if (params.slot_of_index(absent) >= 0) continue;
    counters.clear(absent, 0xFFFFFFFF, "absent channel");
    counters.read(absent, "absent channel");
  }
  counters.wait_quiet();
  bench.write(reg::COUNTER_CLEAR, 1);
  counters.sweep("after the first round");

  // Second round, other slots, a channel cleared twice in a row and one cleared again later
  bench.run_crossings(2 * SPIKE_PERIOD);
  const std::vector<int> second = one_per_lane(params, 5);
  for (size_t i = 0; i < second.size(); i++) counters.clear(second[i], patterns[(i + 1) % 4], "second round");
  counters.clear(second[0], 0, "second round, twice");
  counters.clear(129, 0, "second round");
  counters.sweep("after the second round");
  bench.run_crossings(SPIKE_PERIOD);
  counters.sweep("a spike period later");

  // Count edges, phase 10 on the shadow slots
  int lane = 0;
  for (int phase : {0, 1, 7, 10}) {
    for (const auto& [write, delta] : {std::pair{true, -1}, {true, 0}, {true, 1}, {false, 0}, {false, 1}}) {
      const int index = phase == 10 ? 128 + lane % 4 : phase * params.lanes() + lane % params.lanes();
      lane++;
      if (params.slot_of_index(index) < 0)
        throw dky::Failure("no channel " + std::to_string(index) + " for phase " + std::to_string(phase));
      counters.on_edge(index, write, delta);
    }
  }
  counters.sweep("after the edge cases");

  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  counters.check();
  dky::check_lane_values(bench);
}

// SATURATION
// Every channel alternates between its baseline and a spike, so that each spike is a peak and
// 65,535 counts take 131,070 crossings. Reads and clears come after the spikes stop.
DKY_TEST(hit_count_saturation) {
  const dky::Params& params = bench.params;
  constexpr int64_t SATURATING = 2 * 0xFFFF + 40;
  bench.budget = uint64_t(11 * (SATURATING + 600));
  RunSetup setup;
  setup.edges = false;
  setup.short_filter = false;
  setup.pedestal_crossings = 90;

  bool spiking = false;
  int64_t next = 0;
  bench.cycle_hooks.push_back([&](Bench& b) {
    if (!spiking) return;
    for (next = std::max(next, b.captured() + 2); next <= b.captured() + 4; next += 2) {
      for (int c = 0; c < params.channels; c++) {
        b.adc.forced[{c, next}] = uint16_t(b.adc.baseline[size_t(c)] + SPIKE);
        b.adc.forced.erase({c, next - 10});
      }
    }
  });
  std::vector<Access> reads;
  auto snapshot = [&](const std::string& when) {
    bench.run_crossings(6);
    std::vector<int> list;
    for (int c = 0; c < params.channels; c++) list.push_back(c);
    for (int j = 0; j < 4; j++) list.push_back(128 + j);
    for (int index : list) {
      Access access;
      access.index = index;
      access.first = bench.cycle;
      const dky::ApbResult result = bench.read(reg::lane_value(index, reg::CH_HIT_COUNT));
      access.last = bench.cycle - 1;
      access.data = result.data;
      access.error = result.error;
      access.when = when;
      reads.push_back(access);
    }
  };

  review::start(bench, setup, false);
  spiking = true;
  bench.run_crossings(SATURATING);
  spiking = false;
  snapshot("after the spikes");
  for (int c = 0; c < params.channels; c += 2) bench.write(reg::lane_value(c, reg::CH_HIT_COUNT), 0);
  spiking = true;
  bench.run_crossings(10);
  spiking = false;
  snapshot("after a clear of the even channels");
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(12);
  bench.cycle_hooks.clear();

  dky::check_against_model(bench);
  int mismatches = 0, saturated = 0;
  for (const Access& access : reads) {
    const int slot = params.slot_of_index(access.index);
    const uint64_t sampled = dky::Model::sampled_cycle(reg::lane_value(access.index, reg::CH_HIT_COUNT), access.last);
    const uint32_t want = bench.model.hit_count_at(slot, sampled);
    saturated += access.when == "after the spikes" && access.index < 128 && access.data == 0xFFFF;
    if ((access.error || access.data != want) && ++mismatches <= 10)
      bench.error(access.when + ": channel " + std::to_string(access.index) + ": CH_HIT_COUNT reads " +
                  std::to_string(access.data) + ", expected " + std::to_string(want));
  }
  if (saturated != params.channels)
    bench.error(std::to_string(saturated) + " of " + std::to_string(params.channels) + " physics counters read 0xFFFF");
  dky::check_lane_values(bench);
  std::printf("hit counters: %d physics counters saturated, %d reads differ\n", saturated, mismatches);
}
