// Strobes, L1As and accesses at the pins in the cycles around the end of reset.
#include <cstdio>
#include <string>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
namespace reg = dky::reg;
namespace review = dky::review;

struct Reading {
  uint32_t address;
  uint64_t last;  // last cycle of the access
  uint32_t data;
  std::string what;
};

Reading read_now(Bench& bench, uint32_t address, const std::string& what) {
  const dky::ApbResult result = bench.read(address);
  if (result.error) bench.error(what + ": read of " + review::hex(address) + " raised PSLVERR");
  return {address, bench.cycle - 1, result.data, what};
}

// Reads of STATUS, BCID and EVENT_COUNT in turn, back to back, up to the given cycle
void read_until(Bench& bench, uint64_t end, std::vector<Reading>& readings, const std::string& what) {
  const uint32_t addresses[] = {reg::STATUS, reg::BCID, reg::EVENT_COUNT};
  for (int i = 0; bench.cycle < end; i++) {
    const uint32_t address = addresses[i % 3];
    readings.push_back(read_now(bench, address, what + ", read of " + review::hex(address)));
  }
}

// The readings against the model, which the scoreboard has run on the whole record
void check_readings(Bench& bench, const std::vector<Reading>& readings) {
  int mismatches = 0;
  for (const Reading& reading : readings) {
    const uint32_t want = bench.model.read_value(reading.address, reading.last);
    if (reading.data != want && ++mismatches <= 8)
      bench.error(reading.what + " ending in cycle " + std::to_string(reading.last) + " gives " +
                  review::hex(reading.data) + ", expected " + review::hex(want));
  }
}

// Triggers early and past the latency, with pulses, so that the later frames carry channels
void triggers_and_finish(Bench& bench, std::vector<Reading>& readings, const std::string& what) {
  const int latency = bench.params.latency_depth;
  bench.adc.seed_probability = 0.01;
  const int64_t soon = review::next_crossing(bench);
  for (int64_t t : {soon, soon + 6}) review::l1a_at(bench, t);
  for (int64_t i = 0; i < 4; i++) review::l1a_at(bench, latency + 20 + 6 * i);
  review::run_to(bench, latency + 50);
  dky::drain_and_stop(bench, latency);
  readings.push_back(read_now(bench, reg::STATUS, what + ", STATUS at the end"));
  dky::check_against_model(bench);
  check_readings(bench, readings);
  dky::check_counters(bench);
  dky::check_readback(bench);
  const dky::Model& model = bench.model;
  std::printf("%s: crossing 0 captured in cycle %llu, its L1A %s, %zu frames, first event ID %u\n", what.c_str(),
              (unsigned long long)bench.capture_cycle(0),
              model.decision[0] == dky::L1A_ACCEPTED ? "accepted" : "rejected", bench.frames.size(),
              model.events.empty() ? 0u : model.events[0].id);
}

}  // namespace

// STROBE, L1A AND ACCESS IN THE FIRST CYCLE AFTER RESET
// The pins carry the strobe of crossing 0 with an L1A in the first cycle after reset, so its
// capture cycle is the second. An access starts in the same cycle: a RUN_MODE write, which puts
// crossing 0 in RUN only when it ends in that capture cycle, or a read of STATUS or
// EVENT_COUNT. Reads follow back to back across the lock edge.
DKY_TEST(reset_first_cycle_strobe) {
  bench.budget = 150000;
  const char* names[] = {"RUN_MODE write", "STATUS read", "EVENT_COUNT read"};
  for (int access = 0; access < 3; access++) {
    const std::string what = std::string("strobe, L1A and ") + names[access] + " in the first cycle after reset";
    bench.reset();
    const uint64_t first = bench.cycle;
    bench.scripted[0].l1a = true;
    bench.start_strobes();
    if (bench.capture_cycle(0) != first + 1) throw dky::Failure(what + ": crossing 0 not captured in the second cycle");
    std::vector<Reading> readings;
    if (access == 0) {
      const dky::ApbResult result = bench.write(reg::RUN_MODE, dky::MODE_RUN);
      if (result.error) bench.error(what + ": RUN_MODE write raised PSLVERR");
    } else {
      readings.push_back(read_now(bench, access == 1 ? reg::STATUS : reg::EVENT_COUNT, what));
    }
    read_until(bench, bench.capture_cycle(2) + 2, readings, what);
    if (access != 0) dky::set_mode(bench, dky::MODE_RUN);
    triggers_and_finish(bench, readings, what);
  }
}

// STROBE AND L1A IN THE LAST CYCLE OF RESET
// The pins carry a strobe with an L1A every 11 cycles through reset, the last of them in the
// cycle that the releasing edge ends. None is registered, so the block stays unlocked, and the
// L1A takes no event ID, until the next strobe, which comes in the first cycle after reset, 4
// cycles later or 11 cycles after the lost one. RUN_MODE is written in the first cycle after
// reset, and reads follow back to back across the lock edge.
DKY_TEST(reset_last_cycle_strobe) {
  bench.budget = 150000;
  for (int next : {0, 4, 10}) {
    const std::string what = "strobe and L1A in the last cycle of reset, next strobe " + std::to_string(next) +
                             " cycles after the first cycle after reset";
    const int cycles = 25;
    const uint64_t last = bench.cycle + uint64_t(cycles) + 1;
    const uint64_t from = bench.cycle;
    bench.cycle_hooks.push_back([from, last](Bench& b) {
      if (b.cycle < from || b.cycle > last || (last - b.cycle) % 11 != 0) return;
      b.top->adc_strobe = 1;
      b.top->fcmd_l1a = 1;
    });
    bench.reset(cycles);
    bench.cycle_hooks.clear();
    const uint64_t first = bench.cycle;
    if (first != last + 1) throw dky::Failure(what + ": reset ended in cycle " + std::to_string(first - 1));

    bench.scripted[0].l1a = true;
    if (next == 0) bench.start_strobes();
    std::vector<Reading> readings;
    const dky::ApbResult result = bench.write(reg::RUN_MODE, dky::MODE_RUN);
    if (result.error) bench.error(what + ": RUN_MODE write raised PSLVERR");
    if (!bench.locked()) {
      while (bench.cycle + 4 <= first + uint64_t(next))
        readings.push_back(read_now(bench, reg::STATUS, what + ", STATUS while unlocked"));
      if (bench.cycle > first + uint64_t(next)) throw dky::Failure(what + ": next strobe placed too late");
      while (bench.cycle < first + uint64_t(next)) bench.step();
      bench.start_strobes();
    }
    read_until(bench, bench.capture_cycle(2) + 2, readings, what);
    triggers_and_finish(bench, readings, what);
  }
}
