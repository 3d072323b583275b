// Commits whose search for crossing B is cut short because BCR commands keep the BCID from 0.
#include <cstdio>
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

constexpr int ORBIT = 99, PRESET = 23, LATENCY = 20;
constexpr int CHANNEL = 5;
constexpr uint32_t LOW_THRESHOLD = 20, HIGH_THRESHOLD = 400;
constexpr double AMPLITUDE = 60;  // peaks near 190 counts after the short filter
constexpr int ORBIT_WAITS = 11 * (ORBIT + 9) + 8;
constexpr int LIMIT_WAITS = 11 * (2 * ORBIT + 10) + 8;

struct Reading {
  uint32_t address, mask;
  uint64_t cycle;  // last cycle of the access
  uint32_t data, expected;
  std::string what;
};

struct Part {
  std::string name;
  int window = 0;  // W from B on
  int64_t first = 0, b = 0;
  bool limited = false;       // B taken at F + 2 * ORBIT_LEN
  bool bcr_before_b = false;  // a BCR between the COMMIT write and B
  bool hits_after = false;    // the new threshold lets the pulse after B hit
  uint64_t written = 0;
  int waits = 0;
  uint64_t staged_done = 0;
};

// BCID of crossings 0 to last from the BCR commands, with no RESYNC
std::vector<uint32_t> bcids(const std::set<int64_t>& bcrs, int64_t last) {
  std::vector<uint32_t> bcid(size_t(last + 1), 0);
  for (int64_t n = 1; n <= last; n++)
    bcid[size_t(n)] = bcrs.count(n) ? PRESET : (bcid[size_t(n - 1)] + 1 >= ORBIT ? 0 : bcid[size_t(n - 1)] + 1);
  return bcid;
}

Reading read_now(Bench& bench, uint32_t address, uint32_t mask, uint32_t expected, const std::string& what) {
  const uint32_t data = review::read(bench, address);
  return {address, mask, bench.cycle - 1, data & mask, expected, what};
}

// A window and threshold change, committed, then a staged write that waits for it. B follows
// from the rule and the BCR commands already scripted, and L1As and pulses are placed around it.
Part commit_part(Bench& bench, const std::set<int64_t>& bcrs, const std::string& name, uint32_t window,
                 uint32_t threshold, std::vector<Reading>& readings) {
  Part part;
  part.name = name;
  part.window = int(window & 0xF) + 1;
  part.hits_after = threshold == LOW_THRESHOLD;
  bench.write(reg::WINDOW, window);
  bench.write(reg::channel(CHANNEL, reg::CH_THRESHOLD), threshold);
  bench.write(reg::COMMIT, 1);
  part.written = bench.cycle - 1;

  int64_t f = 0;
  while (bench.capture_cycle(f) < part.written + 1) f++;
  const std::vector<uint32_t> bcid = bcids(bcrs, f + 2 * ORBIT);
  int64_t b = f;
  while (b < f + 2 * ORBIT && bcid[size_t(b)] != 0) b++;
  part.first = f;
  part.b = b;
  part.limited = bcid[size_t(b)] != 0;
  for (int64_t n : bcrs) part.bcr_before_b = part.bcr_before_b || (bench.capture_cycle(n) >= part.written && n <= b);
  if (b - 5 <= bench.captured() + 1) throw dky::Failure(name + ": B too close to place the pulse before it");
  for (int64_t t : {b - 1, b, b + 1}) review::l1a_at(bench, t);
  bench.adc.add_pulse(CHANNEL, b - 5, AMPLITUDE);
  bench.adc.add_pulse(CHANNEL, b + 4, AMPLITUDE);

  readings.push_back(read_now(bench, reg::COMMIT, 1, 1, name + ": COMMIT after the COMMIT write"));
  readings.push_back(read_now(bench, reg::STATUS, 2, 2, name + ": STATUS[1] after the COMMIT write"));
  const dky::ApbResult staged = bench.write(reg::TRIGGER, 1);
  part.waits = staged.waits;
  part.staged_done = bench.cycle - 1;
  readings.push_back(read_now(bench, reg::COMMIT, 1, 0, name + ": COMMIT after the staged write"));
  readings.push_back(read_now(bench, reg::STATUS, 2, 0, name + ": STATUS[1] after the staged write"));
  std::printf("%s: COMMIT written in cycle %llu, F %lld, B %lld (%s), staged write %d wait states\n", name.c_str(),
              (unsigned long long)part.written, (long long)f, (long long)b, part.limited ? "limit" : "BCID 0",
              part.waits);
  return part;
}

bool hit_between(const dky::Model& model, int slot, int64_t from, int64_t to) {
  for (int64_t n = from; n <= to; n++)
    if (model.hit[size_t(n)][size_t(slot)]) return true;
  return false;
}

}  // namespace

// COMMIT SEARCH LIMIT
// BCID_PRESET 23 and ORBIT_LEN 99 with a BCR every 60 crossings, so the BCID runs from 23 to 82
// and never reaches 0. A commit of WINDOW and of the threshold of one channel then takes B at
// F + 198, and a staged write right after the COMMIT write waits past an orbit. With the BCRs
// stopped, the next commit takes B at the next BCID 0 within an orbit. The last commit runs
// with BCRs aligned to the orbit, one of them between F and B, and B is again the next BCID 0.
// Each B is checked by the W of the frames of L1As at B - 1, B and B + 1, and by a pulse on
// the channel on either side of it, which the threshold lets hit on one side only.
DKY_TEST(commit_fallback) {
  bench.budget = 30000;
  const int slot = bench.params.slot_of_index(CHANNEL);
  RunSetup setup;
  setup.latency = LATENCY;
  setup.orbit_length = ORBIT;
  setup.pedestal_crossings = 120;
  bench.reset();
  dky::configure(bench, setup);
  bench.write(reg::BCID_PRESET, PRESET);
  review::commit_value(bench, reg::channel(CHANNEL, reg::CH_THRESHOLD), HIGH_THRESHOLD);

  // Misaligned BCRs up to crossing 300, then two aligned ones at the BCID 23 of the count
  std::set<int64_t> bcrs;
  for (int64_t n = 60; n <= 300; n += 60) bcrs.insert(n);
  const std::vector<uint32_t> plain = bcids(bcrs, 600);
  std::vector<int64_t> aligned;
  for (int64_t n = 301; n <= 600 && aligned.size() < 2; n++)
    if (plain[size_t(n)] == PRESET) aligned.push_back(n);
  bcrs.insert(aligned.begin(), aligned.end());
  for (int64_t n : bcrs) bench.scripted[n].bcr = true;

  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(setup.pedestal_crossings);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.run_crossings(8);

  std::vector<Reading> readings;
  std::vector<Part> parts;
  parts.push_back(commit_part(bench, bcrs, "misaligned BCRs", 0x13, LOW_THRESHOLD, readings));
  parts.push_back(commit_part(bench, bcrs, "BCRs stopped", 0x25, HIGH_THRESHOLD, readings));
  parts.push_back(commit_part(bench, bcrs, "aligned BCRs", 0x16, LOW_THRESHOLD, readings));
  bench.run_crossings(20);
  review::finish(bench, LATENCY);
  dky::check_readback(bench);

  // Stimulus: only the first commit finds no BCID 0, and only the second has no BCR before B
  const dky::Model& model = bench.model;
  for (size_t i = 0; i < parts.size(); i++)
    if (parts[i].limited != (i == 0) || parts[i].bcr_before_b != (i != 1))
      bench.error(parts[i].name + ": B or the BCRs before it are not as the stimulus meant");
  if (aligned.size() != 2 || aligned[0] <= parts[2].first || aligned[0] >= parts[2].b)
    bench.error("no aligned BCR between F and B of the last commit");

  int old_window = 5;
  for (const Part& part : parts) {
    const std::string& name = part.name;

    // The model's B, against the rule
    const dky::Model::Commit* commit = nullptr;
    for (const auto& c : model.commits)
      if (c.written == part.written) commit = &c;
    if (!commit || commit->crossing != part.b) {
      bench.error(name + ": the model takes B at " + std::to_string(commit ? commit->crossing : -1) + ", the rule at " +
                  std::to_string(part.b));
      old_window = part.window;
      continue;
    }
    const bool zero = model.bcid[size_t(part.b)] == 0;
    if (zero == part.limited) bench.error(name + ": BCID of B in the model is " + std::to_string(model.bcid[size_t(part.b)]));

    // W of the frames around B
    for (size_t e = 0; e < model.events.size() && e < bench.frames.size(); e++) {
      const int64_t t = model.events[e].trigger;
      if (t < part.b - 1 || t > part.b + 1) continue;
      const int want = t < part.b ? old_window : part.window;
      if (bench.frames[e].decoded.window != want)
        bench.error(name + ": frame of the L1A at crossing " + std::to_string(t) + " has W " +
                    std::to_string(bench.frames[e].decoded.window) + ", expected " + std::to_string(want));
    }
    old_window = part.window;

    // The pulse before B meets the old threshold, the one after it the new
    if (hit_between(model, slot, part.b - 7, part.b - 1) == part.hits_after ||
        hit_between(model, slot, part.b, part.b + 8) != part.hits_after)
      bench.error(name + ": the model's hits on channel " + std::to_string(CHANNEL) + " around B do not follow the thresholds");

    // Wait states of the staged write behind the commit
    const uint64_t done = model.commit_done(*commit);
    if (part.staged_done <= done)
      bench.error(name + ": staged write ended in cycle " + std::to_string(part.staged_done) +
                  ", before the commit completed in cycle " + std::to_string(done));
    const int bound = part.bcr_before_b ? LIMIT_WAITS : ORBIT_WAITS;
    if (part.waits > bound)
      bench.error(name + ": staged write waited " + std::to_string(part.waits) + " cycles, bound " + std::to_string(bound));
    if (part.limited && part.waits <= ORBIT_WAITS)
      bench.error(name + ": staged write waited only " + std::to_string(part.waits) + " cycles");
  }

  // COMMIT and STATUS[1] against the rule and the model
  for (const Reading& reading : readings) {
    const uint32_t want = model.read_value(reading.address, reading.cycle) & reading.mask;
    if (reading.data != reading.expected || want != reading.expected)
      bench.error(reading.what + " reads " + std::to_string(reading.data) + ", the model gives " + std::to_string(want) +
                  ", expected " + std::to_string(reading.expected));
  }
}
