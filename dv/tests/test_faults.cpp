// Upsets of triplicated registers and bit errors in the SECDED memories.

#include <algorithm>
#include <cstdio>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

// TRIPLICATED COPIES
struct Triple {
  review::Instance instance;
  review::Signal copy[3];
};

Triple triple(const review::Instance& instance) {
  Triple t;
  t.instance = instance;
  t.copy[0] = review::signal(instance, "copy_a");
  t.copy[1] = review::signal(instance, "copy_b");
  t.copy[2] = review::signal(instance, "copy_c");
  return t;
}

bool agree(const Triple& t) {
  const auto a = review::get(t.copy[0]);
  return a == review::get(t.copy[1]) && a == review::get(t.copy[2]);
}

// Steps until the copies agree again and returns the cycle count, or -1
int64_t wait_repair(Bench& bench, const Triple& t, int limit) {
  const uint64_t start = bench.cycle;
  while (bench.cycle - start < uint64_t(limit)) {
    bench.step();
    if (agree(t)) return int64_t(bench.cycle - start);
  }
  return -1;
}

std::vector<review::Signal> memories(const std::string& module, const std::string& part) {
  std::vector<review::Signal> found;
  for (const auto& instance : review::instances(module))
    if (instance.name.find(part) != std::string::npos) found.push_back(review::signal(instance, "mem_q"));
  if (found.empty()) throw dky::Failure("no " + module + " instance matching " + part);
  return found;
}

void flip_all(const review::Signal& memory, std::initializer_list<int> bits) {
  for (int address = 0; address < memory.width; address++)
    for (int bit : bits) review::flip(memory, bit, address);
}

uint32_t status_of(const dky::Frame& frame) { return frame.words[frame.words.size() - 2] & 0x3F; }

}  // namespace

// SCRUB OF TRIPLICATED CONFIGURATION
DKY_TEST(tmr_scrub) {
  bench.budget = 600000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 24;
  setup.orbit_length = 17;
  bench.adc.seed_probability = 0.005;
  review::start(bench, setup);
  bench.l1a_rate = 1.0 / 20;
  bench.run_crossings(50);

  std::vector<Triple> groups;
  for (const auto& instance : review::instances("dky_tmr_reg")) groups.push_back(triple(instance));
  std::printf("%zu triplicated groups\n", groups.size());
  if (groups.empty()) throw dky::Failure("no triplicated register found");

  // Single upsets: the vote holds, the scrub repairs within 256 cycles and counts
  const int upsets = 24;
  int64_t slowest = 0;
  for (int i = 0; i < upsets; i++) {
    const Triple& t = groups[size_t(bench.random.range(0, int(groups.size()) - 1))];
    const int copy = bench.random.range(0, 2);
    review::flip(t.copy[copy], bench.random.range(0, t.copy[copy].width - 1));
    const int64_t cycles = wait_repair(bench, t, 300);
    if (cycles < 0 || cycles > 256)
      bench.error("upset in " + t.instance.name + " not repaired within 256 cycles");
    slowest = std::max(slowest, cycles);
    bench.steps(uint64_t(bench.random.range(5, 60)));
  }
  std::printf("slowest repair: %lld cycles\n", (long long)slowest);

  // One upset in each table, since the random picks can miss the small ones
  int directed = 0;
  for (const char* table : {".u_global.", ".u_selftest.", ".u_cfg_tmr"}) {
    const auto found = std::find_if(groups.begin(), groups.end(), [&](const Triple& t) {
      return t.instance.name.find(table) != std::string::npos;
    });
    if (found == groups.end()) throw dky::Failure(std::string("no triplicated group matching ") + table);
    review::flip(found->copy[1], 0);
    const int64_t cycles = wait_repair(bench, *found, 300);
    if (cycles < 0 || cycles > 256)
      bench.error("upset in " + found->instance.name + " not repaired within 256 cycles");
    directed++;
    bench.steps(uint64_t(bench.random.range(5, 60)));
  }
  review::expect_register(bench, review::TMR_CORRECTED, upsets + directed, "TMR_CORRECTED");
  if (!(review::read(bench, reg::STICKY) >> 5 & 1)) bench.error("STICKY TMR_CORRECTED not set");
  if (bench.top->alarm) bench.error("alarm raised by a corrected upset");

  // Commit and scrub in one cycle: scrub visits and commit loads of every slot group
  std::vector<const Triple*> slots;
  for (const Triple& t : groups)
    if (t.instance.name.find("u_cfg_tmr") != std::string::npos) slots.push_back(&t);
  if (slots.empty()) throw dky::Failure("no slot configuration group found");
  std::vector<std::vector<uint64_t>> visits(slots.size());
  for (int round = 0; round < 2; round++) {
    for (const Triple* t : slots) review::flip(t->copy[0], 0);
    for (int i = 0; i < 300; i++) {
      bench.step();
      for (size_t g = 0; g < slots.size(); g++)
        if (visits[g].size() == size_t(round) && agree(*slots[g])) visits[g].push_back(bench.cycle);
    }
  }
  std::vector<std::vector<uint32_t>> before;
  for (const Triple* t : slots) before.push_back(review::get(t->copy[0]));
  for (int c = 0; c < params.channels; c++) bench.write(reg::channel(c, reg::CH_COEF_A), 1000 + uint32_t(c));
  bench.write(reg::COMMIT, 1);
  const uint64_t written = bench.commit_cycle;
  std::vector<uint64_t> load(slots.size(), 0);
  for (int i = 0; i < 11 * (setup.orbit_length + 12); i++) {
    bench.step();
    for (size_t g = 0; g < slots.size(); g++)
      if (!load[g] && review::get(slots[g]->copy[0]) != before[g] && agree(*slots[g])) load[g] = bench.cycle;
  }
  const int64_t b1 = review::commit_crossing(bench, written);

  // Loads repeat one orbit apart; pick the group and orbit whose load meets a scrub visit
  const uint64_t orbit_cycles = 11 * uint64_t(setup.orbit_length);
  size_t chosen = slots.size();
  uint64_t aligned = 0, k_chosen = 0;
  for (size_t g = 0; g < slots.size(); g++) {
    if (visits[g].size() < 2 || !load[g]) continue;
    const uint64_t period = visits[g][1] - visits[g][0];
    for (uint64_t k = 3; k < 3 + period; k++) {
      const uint64_t cycle = load[g] + k * orbit_cycles;
      if ((cycle - visits[g][1]) % period == 0 && (!aligned || cycle < aligned)) {
        aligned = cycle;
        chosen = g;
        k_chosen = k;
      }
    }
  }
  if (chosen == slots.size()) {
    bench.error("no commit load meets a scrub visit; commit against scrub not exercised");
  } else {
    const Triple& t = *slots[chosen];
    std::printf("commit against scrub: %s, load at cycle %llu\n", t.instance.name.c_str(), (unsigned long long)aligned);
    const size_t lane_at = t.instance.name.find("g_lane[") + 7, slot_at = t.instance.name.find("g_slot[") + 7;
    const int q = std::stoi(t.instance.name.substr(slot_at)) * params.lanes() + std::stoi(t.instance.name.substr(lane_at));
    const int64_t b = b1 + int64_t(k_chosen) * setup.orbit_length;
    review::wait_commit(bench);
    while (bench.cycle + orbit_cycles / 2 < bench.capture_cycle(b)) bench.step();
    bench.write(reg::channel(params.index_of_slot(q), reg::CH_COEF_A), 4321);
    bench.write(reg::COMMIT, 1);
    if (review::commit_crossing(bench, bench.commit_cycle) != b)
      throw dky::Failure("commit placed for B = " + std::to_string(b) + " takes crossing " +
                         std::to_string(review::commit_crossing(bench, bench.commit_cycle)));
    while (bench.cycle + 1 < aligned) bench.step();
    const auto old_value = review::get(t.copy[1]);
    review::flip(t.copy[0], 1);
    bench.step();
    const auto new_value = review::get(t.copy[1]);
    if (new_value == old_value) bench.error("the commit did not load in the predicted cycle");
    else if (!agree(t)) bench.error("copies disagree after a commit in the scrub's cycle");
    review::wait_commit(bench);
    bench.steps(300);
    if (review::get(t.copy[0]) != new_value || !agree(t)) bench.error("the scrub undid the commit in its cycle");

    // The scrub did visit in that cycle: its visits keep the predicted phase
    const uint64_t period = visits[chosen][1] - visits[chosen][0];
    const uint64_t visit = aligned + period * ((bench.cycle - aligned) / period + 2);
    while (bench.cycle + 1 < visit) bench.step();
    review::flip(t.copy[2], 3);
    bench.step();
    if (!agree(t)) bench.error("scrub visits of " + t.instance.name + " are not periodic; the collision was not hit");
  }
  bench.run_crossings(40);
  review::finish(bench, setup.latency);
}

// UPSETS IN GROUPS THAT A COMMIT LEAVES
// A commit copies only the staged registers written since the last one, so an upset in any
// other group waits for the scrubber, which rewrites it and counts it. The commit runs
// unlocked, where it completes within 4 cycles, ahead of most scrub visits.
DKY_TEST(tmr_commit_clean) {
  bench.budget = 100000;
  bench.reset();
  bench.write(reg::WINDOW, 0x25);
  bench.commit();

  std::vector<Triple> groups;
  for (const auto& instance : review::instances("dky_tmr_reg"))
    if (instance.name.find(".u_global.") != std::string::npos || instance.name.find(".u_selftest.") != std::string::npos)
      groups.push_back(triple(instance));
  if (groups.empty()) throw dky::Failure("no triplicated global or self-test group found");
  std::printf("%zu triplicated global and self-test groups\n", groups.size());

  const uint32_t before = review::read(bench, review::TMR_CORRECTED);
  for (const Triple& t : groups) review::flip(t.copy[0], 0);
  bench.commit();
  bench.steps(600);
  for (const Triple& t : groups)
    if (!agree(t)) bench.error("upset in " + t.instance.name + " not repaired within 600 cycles");
  review::expect_register(bench, review::TMR_CORRECTED, before + uint32_t(groups.size()),
                          "TMR_CORRECTED after a commit with no staged write");
}

// SECDED FAULTS IN THE LATENCY BUFFER AND DERANDOMIZER
DKY_TEST(secded_inject) {
  bench.budget = 500000;
  RunSetup setup;
  setup.latency = 40;
  setup.orbit_length = 64;
  bench.adc.seed_probability = 0.003;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 30);
  const int window = 5;

  const auto buffer = memories("fakeram7_2048x39", "u_latency_buffer.g_lane[0].");
  const auto items = memories("fakeram7_256x32", "u_derandomizer.g_lane[0].");
  std::vector<size_t> skipped;

  // One event after a fault on channel 0, whose lane is lane 0
  auto event = [&](auto inject, bool link_stalled) {
    const int64_t pulse = review::next_crossing(bench) + 1;
    bench.adc.add_pulse(0, pulse, 300);
    const int64_t trigger = pulse + 1 + setup.latency;
    while (review::next_crossing(bench) < trigger - 1) bench.run_crossings(1);
    if (!link_stalled) inject();
    bench.ready_pattern = link_stalled ? dky::READY_STALLED : dky::READY_ALWAYS;
    review::l1a_at(bench, trigger);
    bench.run_crossings(15);
    if (link_stalled) inject();
    bench.ready_pattern = dky::READY_ALWAYS;
    review::drain(bench);
    bench.run_crossings(5);
    if (bench.frames.empty()) throw dky::Failure("no frame");
    return bench.frames.size() - 1;
  };

  // Latency buffer, single then double
  size_t frame = event([&] { flip_all(buffer[0], {0}); }, false);
  uint32_t status = status_of(bench.frames[frame]);
  if ((status & 0x28) != 0x20) bench.error("latency buffer single error: frame status " + review::hex(status));
  review::expect_register(bench, review::LB_CORRECTED, 3 * window, "LB_CORRECTED");
  review::expect_register(bench, review::LB_UNCORRECTABLE, 0, "LB_UNCORRECTABLE after a single error");
  if (bench.top->alarm) bench.error("alarm after a corrected error");
  bench.run_crossings(setup.latency + 20);

  frame = event([&] { flip_all(buffer[0], {1, 2}); }, false);
  skipped.push_back(frame);
  status = status_of(bench.frames[frame]);
  if (!(status & 0x08)) bench.error("latency buffer double error: frame status " + review::hex(status));
  review::expect_register(bench, review::LB_UNCORRECTABLE, 3 * window, "LB_UNCORRECTABLE");
  if (!(review::read(bench, reg::STICKY) >> 2 & 1)) bench.error("STICKY LB_UNCORRECTABLE not set");
  if (!bench.top->alarm) bench.error("alarm not raised by a double error");
  bench.write(reg::STICKY, 0x1FF);
  bench.steps(2);
  if (bench.top->alarm) bench.error("alarm still raised after STICKY was cleared");
  bench.run_crossings(setup.latency + 20);

  // Derandomizer, with the link stalled so the items wait in the memory
  frame = event([&] { flip_all(items[0], {0}); }, true);
  status = status_of(bench.frames[frame]);
  const uint32_t corrected = review::read(bench, review::DR_CORRECTED);
  std::printf("derandomizer single errors corrected: %u\n", corrected);
  if ((status & 0x28) != 0x20 || corrected == 0)
    bench.error("derandomizer single error: frame status " + review::hex(status) + ", DR_CORRECTED " +
                std::to_string(corrected));
  bench.run_crossings(setup.latency + 20);

  frame = event([&] { flip_all(items[0], {1, 2}); }, true);
  skipped.push_back(frame);
  status = status_of(bench.frames[frame]);
  const uint32_t failed = review::read(bench, review::DR_UNCORRECTABLE);
  if (!(status & 0x08) || failed == 0)
    bench.error("derandomizer double error: frame status " + review::hex(status) + ", DR_UNCORRECTABLE " +
                std::to_string(failed));
  if (!(review::read(bench, reg::STICKY) >> 3 & 1)) bench.error("STICKY DR_UNCORRECTABLE not set");
  if (!bench.top->alarm) bench.error("alarm not raised by a derandomizer double error");

  dky::drain_and_stop(bench, setup.latency);
  const int compared = review::compare_data(bench, skipped);
  std::printf("%d frames compared with the model\n", compared);
}
