// Directed tests of the boundary cycles of rules that the other tests reach only away from them.
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;
using review::model_now;
using review::run_to;

std::string offset_name(int delta) {
  return delta < 0 ? "a cycle before" : delta == 0 ? "in" : "a cycle after";
}

// The first strobe after reset, seen by the block in the given cycle, from a hook in the cycle
// in which the pins carry it
void strobe_in_cycle(Bench& bench, uint64_t strobe, bool l1a, bool cal) {
  bench.cycle_hooks.push_back([strobe, l1a, cal](Bench& b) {
    if (b.cycle + dky::STROBE_LEAD != strobe) return;
    b.start_strobes();
    b.top->adc_strobe = 1;
    b.top->fcmd_l1a = l1a;
    b.top->fcmd_cal = cal;
    b.model.crossings[0].l1a = l1a;
    b.model.crossings[0].cal = cal;
  });
}

}  // namespace

// UNLOCKED COMMIT AT THE FIRST STROBE
// ORBIT_LEN, WINDOW and CAL are committed with the first strobe a cycle after, in and a cycle
// before the cycle that ends the COMMIT write, and that strobe carries an L1A and a CAL. A
// commit a cycle before the strobe is unlocked and applies to crossing 0, so its frame has W = 4
// and borrows ORBIT_LEN 24, and its pulse comes DELAY 5 later. A commit a cycle after the strobe
// waits for B = 16 and leaves crossing 0 with the old values. A commit in the strobe cycle is
// unlocked and copies at the edge that ends the capture cycle of crossing 0, so the L1A of
// crossing 0 takes the new WINDOW and ORBIT_LEN while its CAL keeps the old DELAY 2.
DKY_TEST(edges_unlocked_commit) {
  bench.budget = 60000;
  for (int delta : {1, 0, -1}) {
    const std::string what = "first strobe " + offset_name(delta) + " the cycle of the COMMIT write";
    bench.reset();
    bench.write(reg::ORBIT_LEN, 16);
    bench.write(reg::LATENCY, 16);
    bench.write(reg::CAL, 2 | 4 << 8);
    bench.commit();
    bench.orbit_length = 16;
    bench.write(reg::RUN_MODE, dky::MODE_RUN);
    bench.write(reg::ORBIT_LEN, 24);
    bench.write(reg::WINDOW, 0x13);
    bench.write(reg::CAL, 5 | 4 << 8);

    const int waits = bench.write(reg::COMMIT, 0).waits;
    const uint64_t written = bench.cycle + 1 + uint64_t(waits) + 3;
    const uint64_t strobe = written + uint64_t(int64_t(delta));
    strobe_in_cycle(bench, strobe, true, true);
    bench.steps(3);
    bench.write(reg::COMMIT, 1);
    if (bench.model.writes.back().cycle != written)
      bench.error(what + ": COMMIT ended in cycle " + std::to_string(bench.model.writes.back().cycle) + ", placed in " +
                  std::to_string(written));
    while (bench.cycle < strobe + 2) bench.step();
    bench.cycle_hooks.clear();
    bench.run_crossings(30);
    dky::drain_and_stop(bench, 16);
    dky::check_against_model(bench);

    // The frame and the pulse against the model, and for the two clear cases against the rule
    const dky::Model& model = bench.model;
    const bool unlocked = delta >= 0;
    if (model.commits.size() < 2 || (model.commits[1].crossing < 0) != unlocked)
      bench.error(what + ": the model does not take the commit as " + (unlocked ? "unlocked" : "waiting for B"));
    if (model.events.size() != 1 || bench.frames.size() != 1) {
      bench.error(what + ": " + std::to_string(model.events.size()) + " accepts in the model and " +
                  std::to_string(bench.frames.size()) + " frames, expected 1");
      continue;
    }
    const dky::Event& want = model.events[0];
    const dky::Event& seen = bench.frames[0].decoded;
    int64_t pulse = -1, seen_pulse = -1;
    for (int64_t t = 0; t < 12; t++) {
      if (model.cal_inject[size_t(t)] && pulse < 0) pulse = t;
      if (bench.cal_seen.count(t) && bench.cal_seen[t] && seen_pulse < 0) seen_pulse = t;
    }
    std::printf("unlocked commit, %s: frame W %d BCID %u, pulse at %lld; the model gives W %d BCID %u, pulse at %lld\n",
                what.c_str(), seen.window, seen.bcid, (long long)seen_pulse, want.window, want.bcid, (long long)pulse);
    if (seen.window != want.window || seen.bcid != want.bcid || seen_pulse != pulse)
      bench.error(what + ": the frame or the pulse of crossing 0 differs from the model");
    const int window = delta >= 0 ? 4 : 5;
    const uint32_t bcid = delta >= 0 ? 24 - 16 : 16 - 16;
    const int64_t delay = delta > 0 ? 5 : 2;
    if (want.window != window || want.bcid != bcid || pulse != delay)
      bench.error(what + ": the model gives W " + std::to_string(want.window) + ", BCID " + std::to_string(want.bcid) +
                  " and a pulse at " + std::to_string(pulse) + ", the rule W " + std::to_string(window) + ", BCID " +
                  std::to_string(bcid) + " and " + std::to_string(delay));
  }
}

// CAL IN THE CAPTURE CYCLE OF AN EARLIER PULSE
// DELAY 3 and GATE 6. A second CAL comes with crossing n + 2, n + 3 and n + 4 after a first at
// n. At n + 3 it arrives in the capture cycle of the first pulse's crossing, before P(n + 3)
// starts, so it replaces the first like the one at n + 2. At n + 4 the first pulse has started,
// and the second starts a window of its own in place of the rest of the first.
DKY_TEST(edges_cal_replace) {
  bench.budget = 40000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 64;
  setup.short_filter = false;
  setup.edges = false;
  setup.pedestal_crossings = 100;
  review::still_samples(bench);
  bench.reset();
  dky::configure(bench, setup);
  review::commit_value(bench, reg::CAL, 3 | 6 << 8);
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(setup.pedestal_crossings);

  // Samples six counts up, below threshold, so that every skipped update shows in the pedestal
  struct Case {
    int64_t first, second;
    std::set<int64_t> pulses, gated;
  };
  std::vector<Case> cases;
  for (int k = -1; k <= 1; k++) {
    Case c;
    c.first = bench.captured() + 4;
    c.second = c.first + 3 + k;
    bench.scripted[c.first].cal = true;
    bench.scripted[c.second].cal = true;
    review::raise_samples(bench, c.first, c.second + 14);
    if (k == 1) c.pulses.insert(c.first + 3);
    c.pulses.insert(c.second + 3);
    for (int64_t t = k == 1 ? c.first + 3 : c.second + 3; t <= c.second + 8; t++) c.gated.insert(t);
    cases.push_back(c);
    run_to(bench, c.second + 24);
  }
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(12);
  dky::check_against_model(bench);
  dky::check_lane_values(bench);

  const dky::Model& model = bench.model;
  for (const Case& c : cases) {
    const std::string what = "CAL at " + std::to_string(c.second - c.first) + " crossings after a CAL with DELAY 3";
    for (int64_t t = c.first; t <= c.second + 12; t++) {
      const bool pulse = c.pulses.count(t) > 0;
      if (bool(model.cal_inject[size_t(t)]) != pulse)
        bench.error(what + ": the model " + (pulse ? "gives no" : "gives a") + " pulse at crossing " + std::to_string(t));
      const bool seen = bench.cal_seen.count(t) && bench.cal_seen[t];
      if (seen != pulse) bench.error(what + ": cal_inject " + (seen ? "high" : "low") + " in period " + std::to_string(t));
      const bool gated = c.gated.count(t) > 0;
      if (bool(model.updated[size_t(t)][0]) == gated)
        bench.error(what + ": the model " + (gated ? "updates" : "skips") + " the pedestal of channel 0 at crossing " +
                    std::to_string(t));
    }
    std::printf("calibration: %s, pulses %zu, gated crossings %zu\n", what.c_str(), c.pulses.size(), c.gated.size());
  }
}

// LOCK EDGE OF STATUS[0]
// The first strobe after each reset locks at the edge that ends it. A STATUS read samples the
// cycle before the strobe, the strobe cycle and the cycle after. The first reset is the one at
// power-up, the others end a locked run.
DKY_TEST(edges_lock_status) {
  bench.budget = 20000;
  for (int delta : {-1, 0, 1}) {
    bench.reset();
    const int waits = bench.read(reg::STATUS).waits;
    const uint64_t strobe = bench.cycle + 20;
    strobe_in_cycle(bench, strobe, false, false);
    const dky::ApbResult result = review::access_in_cycle(bench, strobe + uint64_t(delta + 1), reg::STATUS, false, 0, 0, waits);
    const uint64_t last = bench.cycle - 1;
    while (bench.cycle < strobe + 2) bench.step();
    bench.cycle_hooks.clear();
    bench.run_crossings(3);
    const dky::ApbResult later = bench.read(reg::STATUS);
    const uint64_t later_last = bench.cycle - 1;

    const std::string what = "STATUS sampling " + offset_name(delta) + " the first strobe cycle";
    const dky::Model model = model_now(bench);
    if ((model.register_in(reg::STATUS, strobe) & 1) || !(model.register_in(reg::STATUS, strobe + 1) & 1))
      bench.error(what + ": the model does not lock at the edge that ends the strobe cycle");
    const uint32_t want = model.read_value(reg::STATUS, last);
    const uint32_t want_later = model.read_value(reg::STATUS, later_last);
    std::printf("lock: %s reads %s, expected %s\n", what.c_str(), review::hex(result.data).c_str(),
                review::hex(want).c_str());
    if (result.error || result.data != want)
      bench.error(what + " reads " + review::hex(result.data) + ", expected " + review::hex(want));
    if ((want & 1) != uint32_t(delta > 0)) bench.error(what + ": the model gives locked " + std::to_string(want & 1));
    if (later.error || later.data != want_later)
      bench.error(what + ", three crossings later, reads " + review::hex(later.data) + ", expected " + review::hex(want_later));
  }
}

// HIT COUNTER CLEAR AT A REALIGNING STROBE
// Every channel spikes at n - 2 of a realignment at phase p of P(n). Slot p + 1 keeps its
// look-ahead and counts that peak at the edge that ends the strobe cycle. A clear of one such
// channel acts at the edge before, at that edge and after it, and a read follows once the
// realignment is over. Phases 2 and 6, a lane per placement.
DKY_TEST(edges_hit_clear_realign) {
  bench.budget = 60000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.orbit_length = 64;
  setup.latency = 20;
  setup.edges = false;
  setup.short_filter = false;
  setup.pedestal_crossings = 90;
  review::start(bench, setup, false);
  const int waits = bench.write(reg::lane_value(0, reg::CH_HIT_COUNT), 0).waits;

  struct Placed {
    int index, phase, delta;
    int64_t spike;
    uint64_t strobe, clear_last, read_last;
    uint32_t data;
  };
  std::vector<Placed> placed;
  for (int phase : {2, 6}) {
    for (int delta : {-1, 0, 1}) {
      Placed p;
      p.phase = phase;
      p.delta = delta;
      p.index = (phase + 1) * params.lanes() + (delta + 1) % params.lanes();
      if (params.slot_of_index(p.index) < 0) throw dky::Failure("no channel at slot " + std::to_string(phase + 1));
      p.spike = bench.captured() + 3;
      for (int c = 0; c < params.channels; c++)
        bench.adc.forced[{c, p.spike}] = uint16_t(bench.adc.baseline[size_t(c)] + 150);
      run_to(bench, p.spike - 1);
      const int64_t n = p.spike + 2;
      p.strobe = bench.capture_cycle(n) + 1 + uint64_t(phase);
      if (bench.realign(phase) != n + 1) throw dky::Failure("realignment placed at another crossing");
      const uint32_t address = reg::lane_value(p.index, reg::CH_HIT_COUNT);
      const dky::ApbResult clear = review::access_in_cycle(bench, p.strobe + uint64_t(delta + 2), address, true, 0, 0, waits);
      if (clear.error) bench.error("clear of channel " + std::to_string(p.index) + " raised PSLVERR");
      p.clear_last = bench.cycle - 1;
      bench.run_crossings(12);
      const dky::ApbResult read = bench.read(address);
      if (read.error) bench.error("read of channel " + std::to_string(p.index) + " raised PSLVERR");
      p.read_last = bench.cycle - 1;
      p.data = read.data;
      placed.push_back(p);
      bench.run_crossings(10);
    }
  }
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(12);
  dky::check_against_model(bench);
  dky::check_lane_values(bench);

  // A count at the clear's edge is lost, one after it counts from 0
  const dky::Model& model = bench.model;
  for (const Placed& p : placed) {
    const int slot = params.slot_of_index(p.index);
    const std::string what = "clear " + offset_name(p.delta) + " the edge that ends a realigning strobe at phase " +
                             std::to_string(p.phase) + ", channel " + std::to_string(p.index);
    const auto& peaks = model.counted_peaks[size_t(slot)];
    if (std::find(peaks.begin(), peaks.end(), p.spike) == peaks.end() || model.count_cycle(slot, p.spike) != p.strobe)
      bench.error(what + ": the model does not count the spike of crossing " + std::to_string(p.spike) +
                  " at the edge that ends the strobe cycle");
    const uint32_t want = model.hit_count_at(slot, dky::Model::sampled_cycle(reg::lane_value(p.index, reg::CH_HIT_COUNT), p.read_last));
    const uint32_t rule = p.delta < 0 ? 1 : 0;
    std::printf("hit counter: %s reads %u, expected %u\n", what.c_str(), p.data, want);
    if (p.data != want) bench.error(what + ": CH_HIT_COUNT reads " + std::to_string(p.data) + ", expected " + std::to_string(want));
    if (want != rule) bench.error(what + ": the model gives " + std::to_string(want) + ", the rule " + std::to_string(rule));
  }
}

namespace {

// TRIPLICATED GROUPS
struct Group {
  std::string name;
  review::Signal copy[3];
  std::vector<uint32_t> value(int i) const { return review::get(copy[i]); }
  bool agree() const { return value(0) == value(1) && value(0) == value(2); }
};

std::vector<Group> global_groups() {
  std::vector<Group> groups;
  for (const auto& instance : review::instances("dky_tmr_reg")) {
    if (instance.name.find(".u_global.") == std::string::npos) continue;
    Group g;
    g.name = instance.name;
    g.copy[0] = review::signal(instance, "copy_a");
    g.copy[1] = review::signal(instance, "copy_b");
    g.copy[2] = review::signal(instance, "copy_c");
    groups.push_back(g);
  }
  if (groups.empty()) throw dky::Failure("no triplicated global group found");
  return groups;
}

// The one group whose copies follow a register from one value to another
Group group_of(Bench& bench, const std::vector<Group>& groups, const std::function<void(int)>& set) {
  std::vector<std::vector<uint32_t>> before;
  set(0);
  bench.steps(4);
  for (const Group& g : groups) before.push_back(g.value(0));
  set(1);
  bench.steps(4);
  std::vector<size_t> changed;
  for (size_t i = 0; i < groups.size(); i++)
    if (groups[i].value(0) != before[i]) changed.push_back(i);
  for (size_t i : changed) std::printf("scrub: %s follows the register\n", groups[i].name.c_str());
  if (changed.size() != 1) throw dky::Failure(std::to_string(changed.size()) + " groups follow the register, expected 1");
  return groups[changed[0]];
}

// The upset clears the lowest set bit of a copy, so that a copy of RUN_MODE never holds 3
int upset_bit(const Group& g) {
  const std::vector<uint32_t> value = g.value(0);
  for (size_t word = 0; word < value.size(); word++)
    for (int bit = 0; bit < 32; bit++)
      if (value[word] >> bit & 1) return int(32 * word) + bit;
  return 0;
}

// Cycle after the edge of the next scrub rewrite of an upset copy
uint64_t repaired(Bench& bench, const Group& g) {
  review::flip(g.copy[0], upset_bit(g));
  for (int i = 0; i < 300; i++) {
    bench.step();
    if (g.agree()) return bench.cycle;
  }
  throw dky::Failure("upset in " + g.name + " not repaired within 300 cycles");
}

std::vector<review::Signal> lane_memories(const std::string& module, const std::string& part) {
  std::vector<review::Signal> found;
  for (const auto& instance : review::instances(module))
    if (instance.name.find(part) != std::string::npos) found.push_back(review::signal(instance, "mem_q"));
  if (found.empty()) throw dky::Failure("no " + module + " instance matching " + part);
  return found;
}

}  // namespace

// SCRUB AND LOAD IN ONE CYCLE
// A copy of WINDOW, then one of RUN_MODE, is upset three cycles before a scrub visit of its
// group. A RUN_MODE write, or an unlocked commit, loads the group at the edge before the visit,
// at the visit's edge and at the edge after it. A write that ends in cycle w loads RUN_MODE at
// the edge that ends w - 1, and an unlocked commit loads at the edge that ends w. When the load
// meets the visit or comes first, TMR_CORRECTED stays. When it comes after, the scrub has
// rewritten the upset and counts once. The visit is found from two repairs of the group.
DKY_TEST(edges_scrub_load) {
  bench.budget = 20000;
  if (!review::public_access()) throw dky::Failure("edges_scrub_load needs a build with public signal access");
  bench.reset();
  const std::vector<Group> groups = global_groups();
  const int mode_waits = bench.write(reg::RUN_MODE, dky::MODE_PEDESTAL).waits;
  const int commit_waits = bench.write(reg::COMMIT, 0).waits;

  struct Target {
    std::string name;
    Group group;
    int load_offset;  // cycle that ends with the load, from the end of the write
  };
  std::vector<Target> targets;
  targets.push_back({"WINDOW", group_of(bench, groups, [&](int i) {
                       bench.write(reg::WINDOW, i ? 0x13 : 0x24);
                       bench.commit();
                     }), 0});
  targets.push_back({"RUN_MODE", group_of(bench, groups, [&](int i) {
                       bench.write(reg::RUN_MODE, i ? dky::MODE_RUN : dky::MODE_PEDESTAL);
                     }), -1});

  int mode = dky::MODE_RUN, cases = 0;
  uint32_t window = 0x13;
  for (const Target& target : targets) {
    // An upset in the cycle after a rewrite stops the run in the design's checker (see
    // edges_scrub_upset), so the second upset waits two cycles
    const uint64_t first = repaired(bench, target.group);
    bench.steps(2);
    const uint64_t period = repaired(bench, target.group) - first;
    if (period < 6) throw dky::Failure("scrub visits of " + target.name + " only " + std::to_string(period) + " cycles apart");
    std::printf("scrub: %s in %s, visits %llu cycles apart\n", target.name.c_str(), target.group.name.c_str(),
                (unsigned long long)period);
    for (int delta : {-1, 0, 1}) {
      const std::string what = target.name + " loaded " + offset_name(delta) + " the scrub's edge";
      if (target.name == "WINDOW") {
        window = window == 0x13 ? 0x24 : 0x13;
        bench.write(reg::WINDOW, window);
      }
      const uint32_t counted = review::read(bench, review::TMR_CORRECTED);
      const std::vector<uint32_t> old_value = target.group.value(0);

      // The visit ends cycle visit - 1, and the load the cycle after the write ends plus the offset
      uint64_t visit = first;
      while (visit < bench.cycle + 60) visit += period;
      const uint64_t load_edge = visit - 1 + uint64_t(int64_t(delta));
      const Group group = target.group;
      const int bit = upset_bit(group);
      bench.cycle_hooks.push_back([group, visit, bit](Bench& b) {
        if (b.cycle == visit - 3) review::flip(group.copy[0], bit);
      });
      if (target.name == "RUN_MODE") {
        mode = mode == dky::MODE_RUN ? dky::MODE_PEDESTAL : dky::MODE_RUN;
        review::access_in_cycle(bench, load_edge + 1, reg::RUN_MODE, true, uint32_t(mode), 0, mode_waits);
      } else {
        review::access_in_cycle(bench, load_edge, reg::COMMIT, true, 1, 0, commit_waits);
      }
      bench.steps(4);
      bench.cycle_hooks.clear();

      const bool loaded = target.group.agree() && target.group.value(0) != old_value;
      const uint32_t now = review::read(bench, review::TMR_CORRECTED);
      const uint32_t want = delta > 0 ? 1 : 0;
      std::printf("scrub: %s, copies %s, TMR_CORRECTED up by %u, expected %u\n", what.c_str(),
                  loaded ? "agree on the new value" : "do not hold the new value", now - counted, want);
      if (!loaded) bench.error(what + ": the three copies do not hold the new value");
      if (now - counted != want)
        bench.error(what + ": TMR_CORRECTED up by " + std::to_string(now - counted) + ", expected " + std::to_string(want));
      if (target.name == "RUN_MODE") review::expect_register(bench, reg::RUN_MODE, uint32_t(mode), what + ", RUN_MODE");
      cases++;
    }
  }
  std::printf("scrub: %d loads placed on scrub visits\n", cases);
}

// UPSETS NEXT TO A SCRUB VISIT
// An upset of a WINDOW copy in the cycle before a visit is rewritten at that visit, and one in
// the cycle right after a rewrite waits for the next visit. The vote holds throughout, and
// each rewrite counts once.
DKY_TEST(edges_scrub_upset) {
  bench.budget = 20000;
  if (!review::public_access()) throw dky::Failure("edges_scrub_upset needs a build with public signal access");
  bench.reset();
  const std::vector<Group> groups = global_groups();
  const Group window = group_of(bench, groups, [&](int i) {
    bench.write(reg::WINDOW, i ? 0x13 : 0x24);
    bench.commit();
  });
  const uint64_t first = repaired(bench, window);
  bench.steps(2);
  const uint64_t period = repaired(bench, window) - first;
  const uint32_t counted = review::read(bench, review::TMR_CORRECTED);
  const std::vector<uint32_t> voted = window.value(0);
  uint64_t visit = first;
  while (visit < bench.cycle + 10) visit += period;
  while (bench.cycle + 1 < visit) bench.step();

  std::printf("scrub: upset in cycle %llu, before the visit that ends it\n", (unsigned long long)bench.cycle);
  review::flip(window.copy[0], upset_bit(window));
  bench.step();
  const bool rewritten = window.agree();
  std::printf("scrub: upset in cycle %llu, right after the rewrite, rewritten before: %d\n",
              (unsigned long long)bench.cycle, int(rewritten));
  review::flip(window.copy[0], upset_bit(window));
  bench.step();
  const bool waiting = !window.agree();
  while (bench.cycle < visit + period) bench.step();
  const bool rewritten_again = window.agree() && window.value(0) == voted;
  std::printf("scrub: upsets in cycles %llu and %llu, visits %llu cycles apart\n", (unsigned long long)(visit - 1),
              (unsigned long long)visit, (unsigned long long)period);
  if (!rewritten) bench.error("upset in the cycle before a visit not rewritten at the visit");
  if (!waiting) bench.error("upset right after a rewrite gone before the next visit");
  if (!rewritten_again) bench.error("upset right after a rewrite not rewritten at the next visit");
  review::expect_register(bench, review::TMR_CORRECTED, counted + 2, "TMR_CORRECTED after the two upsets");
}

// ALARM FROM UNCORRECTABLE MEMORY ERRORS
// Every latency-buffer word of lane 0 gets a double error before an event with a pulse on
// channel 0, then every derandomizer item of lane 0 while the next such event waits on a
// stalled link. Each sticky bit is set by the cycle after the link takes the last word of the
// frame that reports it. The alarm then holds through STICKY writes that clear every other bit
// and bit 2 alone, and falls at the edge that ends a write that clears bit 3. The alarm output
// is compared with STATUS[3] of the model in the cycles around each write, and STATUS is read
// before and after.
DKY_TEST(edges_alarm_memory) {
  bench.budget = 300000;
  if (!review::public_access()) throw dky::Failure("edges_alarm_memory needs a build with public signal access");
  RunSetup setup;
  setup.latency = 40;
  setup.orbit_length = 64;
  bench.adc.seed_probability = 0.003;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 30);
  const auto buffer = lane_memories("fakeram7_2048x39", "u_latency_buffer.g_lane[0].");

  std::map<uint64_t, bool> alarm_seen;
  bench.cycle_hooks.push_back([&alarm_seen](Bench& b) { alarm_seen[b.cycle] = b.top->alarm; });
  struct Read {
    uint64_t last;
    uint32_t data;
    std::string what;
  };
  std::vector<Read> reads;
  auto read_status = [&](const std::string& what) {
    const uint32_t data = review::read(bench, reg::STATUS);
    reads.push_back({bench.cycle - 1, data, what});
  };
  read_status("before the error");

  auto double_errors = [](const std::vector<review::Signal>& memories) {
    for (const auto& memory : memories)
      for (int address = 0; address < memory.width; address++)
        for (int bit : {1, 2}) review::flip(memory, bit, address);
  };
  std::vector<size_t> skipped;
  auto event = [&](const std::vector<review::Signal>& memories, bool stalled, int bit) {
    const int64_t pulse = review::next_crossing(bench) + 1;
    bench.adc.add_pulse(0, pulse, 300);
    const int64_t trigger = pulse + 1 + setup.latency;
    while (review::next_crossing(bench) < trigger - 1) bench.run_crossings(1);
    if (!stalled) double_errors(memories);
    bench.ready_pattern = stalled ? dky::READY_STALLED : dky::READY_ALWAYS;
    review::l1a_at(bench, trigger);
    bench.run_crossings(15);
    if (stalled) double_errors(memories);
    bench.ready_pattern = dky::READY_ALWAYS;
    review::drain(bench);
    bench.run_crossings(5);
    if (bench.frames.empty()) throw dky::Failure("no frame");
    const size_t frame = bench.frames.size() - 1;
    const auto& words = bench.frames[frame].words;
    if (!(words[words.size() - 2] & 0x08))
      bench.error("frame after the double errors in " + memories[0].name + " has no ECC-uncorrectable status");
    bench.model.memory_errors.push_back({bench.frames[frame].done_cycle + 1, bit});
    skipped.push_back(frame);
  };
  event(buffer, false, 2);
  read_status("after the buffer error");
  bench.run_crossings(setup.latency + 20);
  event(lane_memories("fakeram7_256x32", "u_derandomizer.g_lane[0]."), true, 3);
  read_status("after the derandomizer error");

  std::vector<uint64_t> clears;
  for (uint32_t data : {0x1F3u, 0x004u, 0x008u}) {
    bench.write(reg::STICKY, data);
    clears.push_back(bench.model.writes.back().cycle);
    bench.steps(4);
    read_status("after a STICKY write of " + review::hex(data));
  }
  bench.cycle_hooks.clear();

  dky::drain_and_stop(bench, setup.latency);
  review::compare_data(bench, skipped);
  const dky::Model& model = bench.model;
  for (const Read& read : reads) {
    const uint32_t want = model.read_value(reg::STATUS, read.last);
    std::printf("alarm: STATUS %s reads %s, expected %s\n", read.what.c_str(), review::hex(read.data).c_str(),
                review::hex(want).c_str());
    if (read.data != want) bench.error("STATUS " + read.what + " reads " + review::hex(read.data) + ", expected " + review::hex(want));
  }
  const uint32_t raised = model.read_value(reg::STATUS, reads[1].last) & model.read_value(reg::STATUS, reads[4].last);
  if (!(raised & 0x8) || (model.read_value(reg::STATUS, reads.back().last) & 0x8))
    bench.error("the model does not hold STATUS[3] for the errors until bits 2 and 3 are both cleared");
  for (uint64_t clear : clears) {
    for (uint64_t cycle = clear - 2; cycle <= clear + 3; cycle++) {
      const bool want = model.register_in(reg::STATUS, cycle) >> 3 & 1;
      if (!alarm_seen.count(cycle) || alarm_seen[cycle] != want)
        bench.error("alarm in cycle " + std::to_string(cycle) + ", STICKY write ending in " + std::to_string(clear) +
                    ", is " + std::to_string(alarm_seen[cycle]) + ", expected " + std::to_string(want));
    }
  }
}

// HIGH-WATER MARK AT THE BOUNDS AFTER A CLEAR
// Two keep-all events at W = 8 wait on a stalled link, so the occupancy stands still at the
// items of the fullest lane less the 8 of its prefetch queue. Reads after each clear sample the
// first cycle that the wait states allow and cycles c + 7, c + 8 and c + 9. The last two must
// give the standing occupancy, the first two anything up to it. After the link drains, a clear
// in empty lanes reads 0 at once.
DKY_TEST(edges_high_water) {
  bench.budget = 100000;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.window = 7 | 2 << 4 | 1 << 8;
  setup.edges = false;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 20);
  const int waits = bench.read(reg::DR_HIGH_WATER).waits;
  const int clear_waits = bench.write(reg::COUNTER_CLEAR, 1).waits;

  bench.ready_pattern = dky::READY_STALLED;
  const int64_t first = review::next_crossing(bench) + 1;
  review::l1a_at(bench, first);
  review::l1a_at(bench, first + 3);
  bench.run_crossings(60);
  const dky::Model stalled = model_now(bench);
  int standing = 0;
  for (int items : stalled.lane_items()) standing = std::max(standing, items - std::min(items, 8));
  if (standing == 0) throw dky::Failure("the events give no standing occupancy");

  struct Read {
    uint64_t clear, last;
    uint32_t data;
    int occupancy;  // standing from clear - 4 to the read
  };
  std::vector<Read> reads;
  auto clear_and_read = [&](int after, int occupancy) {
    const uint64_t clear = bench.cycle + uint64_t(clear_waits) + 40;
    review::access_in_cycle(bench, clear, reg::COUNTER_CLEAR, true, 1, 1, clear_waits);
    const uint64_t last = after < 0 ? bench.cycle + 1 + uint64_t(waits) : clear + uint64_t(after) + 1;
    const dky::ApbResult result = review::access_in_cycle(bench, last, reg::DR_HIGH_WATER, false, 0, 0, waits);
    reads.push_back({clear, last, result.data & 0x1FF, occupancy});
  };
  for (int after : {-1, 7, 8, 9}) clear_and_read(after, standing);

  bench.ready_pattern = dky::READY_ALWAYS;
  review::drain(bench);
  bench.run_crossings(5);
  for (int after : {-1, 8}) clear_and_read(after, 0);

  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  for (const Read& read : reads) {
    const uint64_t sampled = read.last - 1;
    const auto [low, high] = dky::Model::high_water_bounds(read.clear, sampled, [&](uint64_t) { return read.occupancy; });
    std::printf("high water: read sampling clear + %llu gives %u, bounds %d to %d\n",
                (unsigned long long)(sampled - read.clear), read.data, low, high);
    if (int(read.data) < low || int(read.data) > high)
      bench.error("DR_HIGH_WATER sampling " + std::to_string(sampled - read.clear) + " cycles after a clear reads " +
                  std::to_string(read.data) + ", expected " + std::to_string(low) + " to " + std::to_string(high));
    if (sampled - read.clear >= 8 && low != read.occupancy)
      bench.error("the model's lower bound " + std::to_string(low) + " misses the standing occupancy");
  }
}
