// Directed tests where requests meet on one register, counter or window.

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;
using review::model_now;
using review::run_to;

constexpr uint32_t L1A_REJECTED = 1u << 8;

// PLACED ACCESSES
// A first access of the same register, five periods ahead, gives the wait states to allow for,
// so that the placed access ends in the given cycle. Later accesses of that register reuse them.
std::map<std::pair<uint32_t, bool>, int> known_waits;

void wait_to_start(Bench& bench, uint64_t cycle, int waits) {
  while (bench.cycle + 1 + uint64_t(waits) < cycle) bench.step();
}

void write_at(Bench& bench, uint64_t cycle, uint32_t address, uint32_t data, uint32_t strobe, uint32_t probe_data) {
  auto known = known_waits.find({address, true});
  if (known == known_waits.end()) {
    const uint64_t probe = cycle - 55;
    if (bench.cycle + 2 > probe) throw dky::Failure("too late to place the write of " + review::hex(address));
    while (bench.cycle + 1 < probe) bench.step();
    known = known_waits.insert({{address, true}, bench.write(address, probe_data).waits}).first;
  }
  const int waits = known->second;
  if (bench.cycle + 1 + uint64_t(waits) > cycle) throw dky::Failure("too late to place the write of " + review::hex(address));
  wait_to_start(bench, cycle, waits);
  bench.write(address, data, strobe);
  const uint64_t done = bench.model.writes.back().cycle;
  if (done != cycle)
    bench.error("write of " + review::hex(address) + " ended in cycle " + std::to_string(done) + ", placed in " +
                std::to_string(cycle));
}

struct Reading {
  uint32_t address;
  uint64_t cycle;  // last cycle of the access
  uint32_t data;
  std::string what;
};

Reading read_at(Bench& bench, uint64_t cycle, uint32_t address, const std::string& what) {
  auto known = known_waits.find({address, false});
  if (known == known_waits.end()) {
    const uint64_t probe = cycle - 30;
    if (bench.cycle + 2 > probe) throw dky::Failure("too late to place the read of " + review::hex(address));
    while (bench.cycle + 1 < probe) bench.step();
    known = known_waits.insert({{address, false}, bench.read(address).waits}).first;
  }
  const int waits = known->second;
  if (bench.cycle + 1 + uint64_t(waits) > cycle) throw dky::Failure("too late to place the read of " + review::hex(address));
  wait_to_start(bench, cycle, waits);
  const dky::ApbResult result = bench.read(address);
  if (bench.cycle - 1 != cycle)
    bench.error("read of " + review::hex(address) + " ended in cycle " + std::to_string(bench.cycle - 1) +
                ", placed in " + std::to_string(cycle));
  if (result.error) bench.error("read of " + review::hex(address) + " raised PSLVERR");
  return {address, bench.cycle - 1, result.data, what};
}

// Readings against the model run on the record so far
void check_readings(Bench& bench, const std::vector<Reading>& readings) {
  dky::Model model = bench.model;
  model.crossings.resize(size_t(bench.captured() + 1));
  model.run();
  for (const Reading& reading : readings) {
    const uint32_t want = model.read_value(reading.address, reading.cycle);
    if (reading.data != want)
      bench.error(reading.what + ": read ending in cycle " + std::to_string(reading.cycle) + " gives " +
                  review::hex(reading.data) + ", expected " + review::hex(want));
  }
}

}  // namespace

// RUN_MODE WRITE AROUND A CAPTURE
// A write that ends in the capture cycle of T already sets the mode of T, one that ends a cycle
// later sets it from T + 1. The L1A of T shows which mode it met.
DKY_TEST(meeting_run_mode) {
  bench.budget = 40000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 64;
  setup.pedestal_crossings = 80;
  bench.adc.seed_probability = 0.01;
  review::start(bench, setup, false);

  struct Case {
    int from, to, delta;
  };
  const Case cases[] = {{dky::MODE_PEDESTAL, dky::MODE_RUN, -1}, {dky::MODE_PEDESTAL, dky::MODE_RUN, 0},
                        {dky::MODE_PEDESTAL, dky::MODE_RUN, 1},  {dky::MODE_RUN, dky::MODE_PEDESTAL, -1},
                        {dky::MODE_RUN, dky::MODE_PEDESTAL, 0},  {dky::MODE_RUN, dky::MODE_PEDESTAL, 1}};
  for (const Case& c : cases) {
    dky::set_mode(bench, c.from);
    bench.run_crossings(2);
    const int64_t t = bench.captured() + 9;
    review::l1a_at(bench, t);
    write_at(bench, bench.capture_cycle(t) + uint64_t(int64_t(c.delta)), reg::RUN_MODE, uint32_t(c.to), 0xF,
             uint32_t(c.from));
    run_to(bench, t + 2);
    const int mode = c.delta <= 0 ? c.to : c.from;
    const std::string what = std::string(c.to == dky::MODE_RUN ? "RUN" : "PEDESTAL") + " written " +
                             (c.delta < 0 ? "a cycle before" : c.delta == 0 ? "in" : "a cycle after") +
                             " the capture cycle of an L1A";
    const dky::Model model = model_now(bench);
    if (model.mode[size_t(t)] != mode) bench.error(what + ": the model gives the crossing mode " + std::to_string(model.mode[size_t(t)]));
    const uint8_t want = mode == dky::MODE_RUN ? dky::L1A_ACCEPTED : dky::L1A_MODE;
    if (model.decision[size_t(t)] != want) bench.error(what + ": the model decides the L1A otherwise");
    review::expect_register(bench, reg::ACCEPTED, model.accepted, what + ", ACCEPTED");
    review::expect_register(bench, reg::REJECTED_MODE, model.rejected_mode, what + ", REJECTED_MODE");
    review::drain(bench);
  }
  dky::set_mode(bench, dky::MODE_RUN);
  review::finish(bench, setup.latency);
}

// CALIBRATION SETTINGS AROUND A COMMIT
// Samples stand still and rise by six counts, below threshold, from a few crossings before B, so
// that every update inside or outside a gate window moves the pedestals differently.
DKY_TEST(meeting_cal) {
  bench.budget = 60000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 16;
  setup.short_filter = false;
  setup.edges = false;
  setup.pedestal_crossings = 80;
  review::still_samples(bench);
  bench.reset();
  dky::configure(bench, setup);
  review::commit_value(bench, reg::CAL, 2 | 4 << 8);
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(setup.pedestal_crossings);

  auto cal_at = [&](int64_t t) {
    if (t <= bench.captured() + 1)
      throw dky::Failure("CAL at crossing " + std::to_string(t) + " placed too late, crossing " + std::to_string(bench.captured()) + " captured");
    bench.scripted[t].cal = true;
  };
  struct Expectation {
    int64_t pulse, first, last;  // pulse crossing and the window's crossings
    std::string what;
  };
  std::vector<Expectation> expected;

  // Staged CAL values: one committed at once, or one whose B is ten crossings ahead, with the
  // samples raised from a few crossings before it
  auto commit_cal = [&](uint32_t value) {
    bench.write(reg::CAL, value);
    review::commit_ahead(bench, 2);
    review::wait_commit(bench);
  };
  auto cal_ahead = [&](uint32_t value, int raised_before) {
    bench.write(reg::CAL, value);
    const int64_t b = review::commit_ahead(bench, 10);
    review::expect_undrawn(bench, b - raised_before, "raised samples");
    review::raise_samples(bench, b - raised_before, b + 16);
    return b;
  };
  auto settle = [&](int64_t b) {
    review::wait_commit(bench);
    run_to(bench, b + 20);
  };
  auto near_b = [](int k) { return "B" + std::string(k < 0 ? " - 1" : k == 0 ? "" : " + 1"); };

  // DELAY changed by a commit, CAL at B - 1, B and B + 1: only the last uses the new DELAY
  int delay = 2;
  for (int k = -1; k <= 1; k++) {
    const int next = delay == 2 ? 5 : 2;
    const int64_t b = cal_ahead(uint32_t(next | 4 << 8), 4);
    cal_at(b + k);
    const int used = k <= 0 ? delay : next;
    expected.push_back({b + k + used, b + k + used, b + k + used + 3,
                        "CAL at " + near_b(k) + " with DELAY " + std::to_string(delay) + " to " + std::to_string(next)});
    delay = next;
    settle(b);
  }

  // GATE changed by a commit, pulse at B - 1, B and B + 1: only the last takes the new GATE
  commit_cal(3 | 4 << 8);
  int gate = 4;
  for (int k = -1; k <= 1; k++) {
    const int next = gate == 4 ? 9 : 4;
    const int64_t b = cal_ahead(uint32_t(3 | next << 8), 4);
    cal_at(b + k - 3);
    const int used = k <= 0 ? gate : next;
    expected.push_back({b + k, b + k, b + k + used - 1,
                        "pulse at " + near_b(k) + " with GATE " + std::to_string(gate) + " to " + std::to_string(next)});
    gate = next;
    settle(b);
  }

  // A pulse inside an earlier window of 12 starts its own window of 2 in place of the rest
  commit_cal(0 | 12 << 8);
  const int64_t b = cal_ahead(0 | 2 << 8, 6);
  cal_at(b - 4);
  cal_at(b + 1);
  expected.push_back({b - 4, b - 4, b, "first pulse, window cut by the second"});
  expected.push_back({b + 1, b + 1, b + 2, "second pulse inside the first window"});
  settle(b);

  // The model against the rules, on channel 0 whose updates only the windows stop
  const dky::Model model = model_now(bench);
  for (const Expectation& e : expected) {
    if (!model.cal_inject[size_t(e.pulse)]) bench.error(e.what + ": the model gives no pulse at crossing " + std::to_string(e.pulse));
    for (int64_t t = e.first - 1; t <= e.last + 1; t++) {
      const bool inside = t >= e.first && t <= e.last;
      const bool window_next = std::any_of(expected.begin(), expected.end(), [&](const Expectation& other) {
        return &other != &e && t >= other.first && t <= other.last;
      });
      if (!inside && window_next) continue;
      if (bool(model.updated[size_t(t)][0]) == inside)
        bench.error(e.what + ": the model " + (inside ? "updates" : "skips") + " the pedestal at crossing " +
                    std::to_string(t));
    }
  }
  std::printf("calibration cases: %zu windows\n", expected.size());
  review::finish(bench, setup.latency);
}

// RESYNC AND ECR WITH L1A
DKY_TEST(meeting_resync) {
  bench.budget = 40000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 64;
  setup.min_spacing = 4;
  setup.pedestal_crossings = 80;
  bench.adc.seed_probability = 0.01;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 4);

  // Rejection for spacing, then RESYNC alone, then an L1A: ID 0 with dropped-before
  int64_t t = review::next_crossing(bench) + 2;
  review::l1a_at(bench, t);
  review::l1a_at(bench, t + 1);
  bench.scripted[t + 3].resync = true;
  review::l1a_at(bench, t + 8);

  // L1A with RESYNC one crossing after an accept: no spacing check, ID 0
  t += 20;
  review::l1a_at(bench, t);
  review::l1a_at(bench, t + 1);
  bench.scripted[t + 1].resync = true;

  // Rejection, then L1A with RESYNC: ID 0 and dropped-before
  t += 20;
  review::l1a_at(bench, t);
  review::l1a_at(bench, t + 2);
  review::l1a_at(bench, t + 3);
  bench.scripted[t + 3].resync = true;

  // L1A with ECR: ID 0
  t += 20;
  review::l1a_at(bench, t);
  review::l1a_at(bench, t + 5);
  bench.scripted[t + 5].ecr = true;
  run_to(bench, t + 8);
  review::finish(bench, setup.latency);

  struct Want {
    uint32_t id;
    bool dropped;
  };
  const Want want[] = {{0, false}, {0, true}, {0, false}, {0, false}, {0, false}, {0, true}, {0, false}, {0, false}};
  // IDs before the commands, from the event counter: the first accept takes the count so far
  const auto& events = bench.model.events;
  if (events.size() != 8 || bench.frames.size() != 8) {
    bench.error(std::to_string(events.size()) + " accepts in the model and " + std::to_string(bench.frames.size()) +
                " frames, expected 8");
    return;
  }
  for (size_t i = 0; i < 8; i++) {
    if (i == 0 || i == 2 || i == 4 || i == 6) continue;  // plain accepts before each case
    const dky::Event& seen = bench.frames[i].decoded;
    if (events[i].id != want[i].id || events[i].dropped_before != want[i].dropped)
      bench.error("accept " + std::to_string(i) + ": the model gives ID " + std::to_string(events[i].id) +
                  " and dropped-before " + std::to_string(events[i].dropped_before));
    if (seen.id != want[i].id || seen.dropped_before != want[i].dropped)
      bench.error("frame " + std::to_string(i) + ": ID " + std::to_string(seen.id) + " dropped-before " +
                  std::to_string(seen.dropped_before) + ", expected ID " + std::to_string(want[i].id) +
                  " dropped-before " + std::to_string(want[i].dropped));
  }
}

// BYTE STROBES AND STICKY BITS WITH THEIR COUNTERS
DKY_TEST(meeting_strobes) {
  bench.budget = 40000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 32;
  setup.min_spacing = 4;
  setup.pedestal_crossings = 80;
  bench.adc.seed_probability = 0.01;
  review::start(bench, setup, false);

  // RUN_MODE and COMMIT act only with byte 0 strobed
  bench.write(reg::RUN_MODE, dky::MODE_RUN, 0xE);
  review::expect_register(bench, reg::RUN_MODE, dky::MODE_PEDESTAL, "RUN_MODE after a write without byte 0");
  bench.write(reg::RUN_MODE, dky::MODE_RUN, 0x1);
  review::expect_register(bench, reg::RUN_MODE, dky::MODE_RUN, "RUN_MODE after a write of byte 0");
  const dky::ApbResult refused = bench.write(reg::RUN_MODE, 3, 0x1);
  if (!refused.error) bench.error("a write of 3 to RUN_MODE gave no PSLVERR");
  review::expect_register(bench, reg::RUN_MODE, dky::MODE_RUN, "RUN_MODE after a refused write");
  bench.run_crossings(setup.latency + 4);

  // KEEP_ALL alone through byte 1, committed only by a write with byte 0
  bench.write(reg::WINDOW, 0x1FF, 0x2);
  review::expect_register(bench, reg::WINDOW, 0x124, "WINDOW after a write of byte 1");
  bench.write(reg::COMMIT, 1, 0xE);
  review::expect_register(bench, reg::COMMIT, 0, "COMMIT after a write without byte 0");
  int64_t t = review::next_crossing(bench) + 1;
  review::l1a_at(bench, t);
  bench.run_crossings(40);
  const int64_t b = review::commit_ahead(bench, 2);
  review::wait_commit(bench);
  review::l1a_at(bench, review::next_crossing(bench) + 1);
  bench.run_crossings(setup.latency + 10);
  review::drain(bench);
  if (bench.frames.size() == 2) {
    if (bench.frames[0].decoded.keep_all) bench.error("keep-all set before any commit with byte 0");
    if (!bench.frames[1].decoded.keep_all) bench.error("keep-all not set after the commit at B = " + std::to_string(b));
  } else {
    bench.error(std::to_string(bench.frames.size()) + " frames, expected 2");
  }

  // COUNTER_CLEAR with no byte strobed still clears
  t = review::next_crossing(bench) + 1;
  review::l1a_at(bench, t);
  review::l1a_at(bench, t + 1);
  run_to(bench, t + 3);
  bench.write(reg::COUNTER_CLEAR, 1, 0x0);
  review::expect_register(bench, reg::ACCEPTED, 0, "ACCEPTED after a clear with no strobe");
  review::expect_register(bench, reg::REJECTED_SPACING, 0, "REJECTED_SPACING after a clear with no strobe");

  // STICKY clears per byte: bit 8 sits in byte 1
  const uint32_t sticky = review::read(bench, reg::STICKY);
  if (!(sticky & L1A_REJECTED)) bench.error("STICKY L1A_REJECTED not set by a rejection");
  bench.write(reg::STICKY, 0x1FF, 0x1);
  review::expect_register(bench, reg::STICKY, sticky & L1A_REJECTED, "STICKY after a clear of byte 0");
  bench.write(reg::STICKY, 0x1FF, 0x2);
  review::expect_register(bench, reg::STICKY, 0, "STICKY after a clear of byte 1");

  // A rejection counts at the edge that ends the second cycle after its decision cycle. A clear
  // of the counter at that edge wins over the count, but the sticky bit is set all the same, and
  // a STICKY clear at that edge loses to it.
  struct Landing {
    uint32_t address;
    int delta;  // access end relative to the counting edge
    uint32_t counter, bit;
  };
  const Landing landings[] = {{reg::COUNTER_CLEAR, 0, 0, L1A_REJECTED},
                              {reg::COUNTER_CLEAR, 1, 0, L1A_REJECTED},
                              {reg::COUNTER_CLEAR, -1, 1, L1A_REJECTED},
                              {reg::STICKY, -1, 1, L1A_REJECTED},
                              {reg::STICKY, 0, 1, L1A_REJECTED},
                              {reg::STICKY, 1, 1, 0}};
  for (const Landing& landing : landings) {
    bench.write(reg::COUNTER_CLEAR, 1);
    bench.write(reg::STICKY, L1A_REJECTED, 0x2);
    t = bench.captured() + 10;
    review::l1a_at(bench, t - 1);
    review::l1a_at(bench, t);
    const uint64_t counting = bench.capture_cycle(t) + 4;  // last cycle before the counting edge
    const bool clear = landing.address == reg::COUNTER_CLEAR;
    write_at(bench, counting + uint64_t(int64_t(landing.delta)), landing.address, clear ? 1 : L1A_REJECTED, clear ? 0xF : 0x2,
             clear ? 1 : 0);
    bench.run_crossings(3);
    const std::string what = std::string(clear ? "COUNTER_CLEAR" : "STICKY") + " ending " + std::to_string(landing.delta) +
                             " cycles from the rejection's counting edge";
    const uint32_t counted = review::read(bench, reg::REJECTED_SPACING);
    const uint32_t bit = review::read(bench, reg::STICKY) & L1A_REJECTED;
    if (counted != landing.counter || bit != landing.bit)
      bench.error(what + ": REJECTED_SPACING " + std::to_string(counted) + " STICKY bit 8 " + std::to_string(bit >> 8) +
                  ", expected " + std::to_string(landing.counter) + " and " + std::to_string(landing.bit >> 8));
    review::drain(bench);
  }
  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  dky::check_lane_values(bench);
}

// READS AROUND THE CHANGE EDGES
// A global register reads as it was in the cycle before the access ends, so the reads end
// one cycle before, on, and one and two cycles after the cycle that ends with the change.
DKY_TEST(meeting_reads) {
  bench.budget = 40000;
  RunSetup setup;
  setup.latency = 16;
  setup.orbit_length = 16;
  setup.pedestal_crossings = 80;
  bench.adc.seed_probability = 0.01;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 4);
  std::vector<Reading> readings;

  // BCID and ORBIT at an orbit wrap, EVENT_COUNT at an L1A, each around the capture edge
  for (int k = -1; k <= 2; k++) {
    int64_t n = bench.captured() + 6;
    while (n % setup.orbit_length != 0) n++;
    review::l1a_at(bench, n);
    const uint64_t edge = bench.capture_cycle(n);
    const std::string at = " around the capture of crossing " + std::to_string(n) + ", k " + std::to_string(k);
    readings.push_back(read_at(bench, edge + uint64_t(int64_t(k)), reg::BCID, "BCID" + at));
    n += setup.orbit_length;
    review::l1a_at(bench, n);
    readings.push_back(read_at(bench, bench.capture_cycle(n) + uint64_t(int64_t(k)), reg::ORBIT, "ORBIT" + at));
    n += setup.orbit_length;
    review::l1a_at(bench, n);
    readings.push_back(read_at(bench, bench.capture_cycle(n) + uint64_t(int64_t(k)), reg::EVENT_COUNT, "EVENT_COUNT" + at));
  }
  review::drain(bench);

  // The last word of each frame is held until the cycle chosen for it
  auto release = std::make_shared<uint64_t>(UINT64_MAX);
  auto holding = std::make_shared<bool>(true);
  bench.cycle_hooks.push_back([release, holding](Bench& b) {
    if (*holding && b.top->link_valid && b.top->link_last && b.cycle != *release) b.top->link_ready = 0;
  });
  auto last_word_waiting = [&] {
    for (int i = 0; i < 2000 && !(bench.top->link_valid && bench.top->link_last); i++) bench.step();
    if (!(bench.top->link_valid && bench.top->link_last)) throw dky::Failure("no last word waiting on the link");
  };

  // OUTSTANDING and STATUS go up at the edge that ends the decision cycle, phase 1 of P(T)
  for (int k = -1; k <= 2; k++) {
    const int64_t t = bench.captured() + 8;
    review::l1a_at(bench, t);
    const uint64_t decision = bench.capture_cycle(t) + 2;
    const uint32_t address = k % 2 ? reg::STATUS : reg::OUTSTANDING;
    readings.push_back(read_at(bench, decision + uint64_t(int64_t(k)), address,
                               std::string(k % 2 ? "STATUS" : "OUTSTANDING") + " around a decision cycle, k " + std::to_string(k)));
  }

  // and down at the edge that ends the cycle in which the link takes the last word
  for (int k = 0; k <= 2; k++) {
    last_word_waiting();
    *release = bench.cycle + 40;
    readings.push_back(read_at(bench, *release + uint64_t(int64_t(k)), reg::OUTSTANDING,
                               "OUTSTANDING around a last word, k " + std::to_string(k)));
    bench.steps(3);
  }

  // Both in one cycle leave the count as it was
  for (int k = 1; k <= 2; k++) {
    last_word_waiting();
    const int64_t t = bench.captured() + 8;
    review::l1a_at(bench, t);
    *release = bench.capture_cycle(t) + 2;
    readings.push_back(read_at(bench, *release + uint64_t(k), reg::OUTSTANDING,
                               "OUTSTANDING with an accept and a last word in one cycle, k " + std::to_string(k)));
    bench.steps(3);
  }
  *holding = false;
  review::drain(bench);

  // COMMIT and STATUS[1] stay set to the end of P(B + 7)
  for (uint32_t address : {reg::COMMIT, reg::STATUS}) {
    for (int k = 1; k <= 2; k++) {
      bench.write(reg::WINDOW, k == 1 ? 0x13 : 0x24);
      const int64_t b = review::commit_ahead(bench, 3);
      const uint64_t done = bench.capture_cycle(b + 8);
      readings.push_back(read_at(bench, done + uint64_t(k), address,
                                 std::string(address == reg::COMMIT ? "COMMIT" : "STATUS") +
                                     " around the end of a commit, k " + std::to_string(k)));
      bench.run_crossings(2);
    }
  }

  // STATUS[2] falls at the capture edge of the first PEDESTAL crossing with nothing outstanding
  for (int k = 1; k <= 2; k++) {
    const int64_t t = bench.captured() + 8;
    write_at(bench, bench.capture_cycle(t) - 5, reg::RUN_MODE, dky::MODE_PEDESTAL, 0xF, dky::MODE_RUN);
    readings.push_back(read_at(bench, bench.capture_cycle(t) + uint64_t(k), reg::STATUS,
                               "STATUS around the first PEDESTAL capture, k " + std::to_string(k)));
    bench.run_crossings(2);
    dky::set_mode(bench, dky::MODE_RUN);
    bench.run_crossings(2);
  }

  bench.cycle_hooks.clear();
  check_readings(bench, readings);
  std::printf("reads checked: %zu\n", readings.size());
  review::finish(bench, setup.latency);
}

// COMMIT AROUND THE FIRST STROBE
// ORBIT_LEN 16, then 24 committed with the first strobe a cycle after, in, or a cycle before
// the cycle that ends the COMMIT write. The first two are unlocked and act from crossing 1. The
// last waits for B = 16, the next BCID 0, whose period starts late enough.
DKY_TEST(meeting_commit_lock) {
  bench.budget = 60000;
  for (int delta : {1, 0, -1}) {
    const std::string what = "first strobe " + std::string(delta > 0 ? "a cycle after" : delta == 0 ? "in" : "a cycle before") +
                             " the cycle of the COMMIT write";
    bench.reset();
    bench.write(reg::ORBIT_LEN, 16);
    bench.write(reg::LATENCY, 16);
    bench.commit();
    bench.orbit_length = 16;
    bench.write(reg::ORBIT_LEN, 24);
    bench.write(reg::WINDOW, 0x13);

    // The strobe starts from a hook in the cycle in which the pins carry it, the cycle before
    // the one chosen
    const int waits = bench.write(reg::COMMIT, 0).waits;
    const uint64_t written = bench.cycle + 1 + uint64_t(waits) + 3;
    const uint64_t strobe = written + uint64_t(int64_t(delta));
    bench.cycle_hooks.push_back([strobe](Bench& b) {
      if (b.cycle + dky::STROBE_LEAD != strobe) return;
      b.start_strobes();
      b.top->adc_strobe = 1;
    });
    bench.steps(3);
    bench.write(reg::COMMIT, 1);
    if (bench.model.writes.back().cycle != written)
      bench.error(what + ": COMMIT ended in cycle " + std::to_string(bench.model.writes.back().cycle) + ", placed in " +
                  std::to_string(written));
    const uint32_t pending = review::read(bench, reg::COMMIT);
    bench.steps(uint64_t(std::max<int64_t>(0, int64_t(strobe) + 2 - int64_t(bench.cycle))));
    bench.cycle_hooks.clear();

    // BCIDs around the first orbit wrap and B, then a staged write, which waits for a locked commit
    std::vector<Reading> readings;
    for (int64_t n : {15, 16, 17, 24, 25}) {
      if (bench.cycle + 10 > bench.capture_cycle(n)) continue;
      readings.push_back(read_at(bench, bench.capture_cycle(n) + 2, reg::BCID, what + ": BCID after crossing " + std::to_string(n)));
    }
    const dky::ApbResult staged = bench.write(reg::TRIGGER, 2);
    const uint64_t staged_done = bench.model.writes.back().cycle;

    dky::set_mode(bench, dky::MODE_RUN);
    const int64_t first = std::max<int64_t>(bench.captured() + 3, 30);
    for (int64_t i = 0; i < 4; i++) review::l1a_at(bench, first + 8 * i);
    run_to(bench, first + 26);
    check_readings(bench, readings);
    dky::drain_and_stop(bench, 16);
    dky::check_against_model(bench);

    // The rules themselves, through the model
    const dky::Model& model = bench.model;
    const bool unlocked = delta >= 0;
    if (model.commits.size() < 2 || (model.commits[1].crossing < 0) != unlocked ||
        (!unlocked && model.commits[1].crossing != 16))
      bench.error(what + ": the model does not take the commit as " + (unlocked ? "unlocked" : "waiting for B = 16"));
    if (model.bcid.size() > 41 && model.bcid[20] != (unlocked ? 20u : 4u))
      bench.error(what + ": the model gives BCID " + std::to_string(model.bcid[20]) + " to crossing 20");
    if (pending != (unlocked ? 0u : 1u))
      bench.error(what + ": COMMIT reads " + std::to_string(pending) + " right after the write");
    if (unlocked && staged.waits > 2) bench.error(what + ": a staged write after the commit waited " + std::to_string(staged.waits));
    if (!unlocked && model.commits.size() >= 2 && staged_done <= model.commit_done(model.commits[1]))
      bench.error(what + ": a staged write ended in cycle " + std::to_string(staged_done) +
                  ", before the commit completed");
    int frames_w4 = 0;
    for (const auto& frame : bench.frames) frames_w4 += frame.decoded.window == 4;
    if (bench.frames.size() != 4 || frames_w4 != 4) bench.error(what + ": frames with W = 4: " + std::to_string(frames_w4) + " of " + std::to_string(bench.frames.size()));
  }
}
