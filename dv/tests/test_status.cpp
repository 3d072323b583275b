// STATUS bits over commits, run modes and a held link, around their edges, and STICKY clears.
#include <cstdio>
#include <string>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

struct StatusRead {
  uint64_t cycle;  // last cycle of the access
  uint32_t address, data;
  std::string when;
  uint64_t edge = 0;   // for a read on an edge, the cycle that the edge ends
  int delta = 0;       // the read samples cycle edge + delta
  uint32_t field = 0;  // bits that the model changes at the edge, or keeps when !change
  bool change = true;
};

void read_status(Bench& bench, std::vector<StatusRead>& reads, const std::string& when) {
  const uint32_t data = review::read(bench, reg::STATUS);
  reads.push_back({bench.cycle - 1, reg::STATUS, data, when});
}

// A global read samples cycle c - 1, so the access is placed to end in edge + delta + 1
void read_on_edge(Bench& bench, std::vector<StatusRead>& reads, uint32_t address, int waits, uint64_t edge,
                  int delta, uint32_t field, bool change, const std::string& when) {
  const uint64_t last = edge + uint64_t(delta + 1);
  const dky::ApbResult result = review::access_in_cycle(bench, last, address, false, 0, 0, waits);
  const std::string name = (address == reg::STATUS ? "STATUS " : "OUTSTANDING ") + when + " " +
                           (delta < 0 ? "- 1" : delta > 0 ? "+ 1" : "+ 0");
  reads.push_back({bench.cycle - 1, address, result.data, name, edge, delta, field, change});
}

void check_status(Bench& bench, const std::vector<StatusRead>& reads) {
  const dky::Model& model = bench.model;
  int edges = 0;
  for (const StatusRead& read : reads) {
    const uint32_t want = model.read_value(read.address, read.cycle);
    if (read.data != want) bench.error(read.when + " reads " + review::hex(read.data) + ", expected " + review::hex(want));
    if (read.edge == 0) continue;
    edges++;
    const uint32_t before = model.register_in(read.address, read.edge), after = model.register_in(read.address, read.edge + 1);
    if ((((before ^ after) & read.field) != 0) != read.change)
      bench.error(read.when + ": the model goes from " + review::hex(before) + " to " + review::hex(after) +
                  " at that edge, against the placement");
    std::printf("status %s: reads %s, expected %s\n", read.when.c_str(), review::hex(read.data).c_str(),
                review::hex(want).c_str());
  }
  std::printf("status: %zu reads checked, %d of them on an edge\n", reads.size(), edges);
}

// Holds the last word of every frame until the cycle given for it
struct LastWordHold {
  uint64_t release = 0;
  bool waiting(Bench& bench) const { return bench.top->link_valid && bench.top->link_last; }
  void wait_for_word(Bench& bench) const {
    for (int i = 0; i < 2000 && !waiting(bench); i++) bench.step();
    if (!waiting(bench)) throw dky::Failure("no last word waiting on the link");
  }
};

// Clears each bit whose byte lane is enabled and whose data bit is 1
uint32_t after_w1c(uint32_t value, uint32_t data, uint32_t strobe) {
  return value & ~(data & dky::strobe_lanes(strobe));
}

}  // namespace

// STATUS AND STICKY
DKY_TEST(status_bits) {
  bench.budget = 40000;
  RunSetup setup;
  setup.orbit_length = 64;
  setup.latency = 20;
  setup.edges = false;
  setup.short_filter = false;
  std::vector<StatusRead> reads;

  bench.reset();
  dky::configure(bench, setup);
  bench.start_strobes();
  bench.run_crossings(3);
  read_status(bench, reads, "locked in OFF");

  // Commit requested early in an orbit, so that it stays pending for most of it
  while (bench.captured() % setup.orbit_length != 4) bench.step();
  bench.write(reg::WINDOW, 0x24);
  bench.write(reg::channel(3, reg::CH_THRESHOLD), 0x00400019);
  bench.write(reg::COMMIT, 1);
  bench.steps(22);
  read_status(bench, reads, "with a commit pending");

  // Staged registers read their staged values without waiting for the commit
  review::expect_register(bench, reg::COMMIT, 1, "COMMIT with a commit pending");
  review::expect_register(bench, reg::WINDOW, 0x24, "WINDOW with a commit pending");
  review::expect_register(bench, reg::channel(3, reg::CH_THRESHOLD), 0x00400019,
                          "CH_THRESHOLD with a commit pending");
  bench.run_crossings(10);
  read_status(bench, reads, "with a commit pending, later");
  review::wait_commit(bench);
  bench.run_crossings(2);
  read_status(bench, reads, "after the commit");

  // Back end by run mode, then held by events on a stalled link
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(10);
  read_status(bench, reads, "in PEDESTAL");
  dky::set_mode(bench, dky::MODE_RUN);
  bench.run_crossings(10);
  read_status(bench, reads, "in RUN");
  bench.ready_pattern = dky::READY_STALLED;
  review::l1a_at(bench, review::next_crossing(bench));
  review::l1a_at(bench, review::next_crossing(bench) + 2);
  bench.run_crossings(setup.latency + 20);
  read_status(bench, reads, "in RUN with two events held");
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(10);
  read_status(bench, reads, "in PEDESTAL with two events held");
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(10);
  read_status(bench, reads, "in OFF with two events held");
  bench.run_crossings(2);
  bench.ready_pattern = dky::READY_ALWAYS;
  review::drain(bench);
  bench.run_crossings(10);
  read_status(bench, reads, "in OFF after the frames left");

  // STATUS[1] one cycle before, on and after the edge that ends P(B + 7), a commit each, with
  // a read as soon as the COMMIT write has ended
  const int status_waits = bench.read(reg::STATUS).waits;
  const int outstanding_waits = bench.read(reg::OUTSTANDING).waits;
  for (int delta : {-1, 0, 1}) {
    bench.write(reg::TRIGGER, uint32_t(setup.min_spacing));
    bench.write(reg::COMMIT, 1);
    const uint64_t written = bench.model.writes.back().cycle;
    read_status(bench, reads, "right after a COMMIT write");
    const int64_t b = review::commit_crossing(bench, written);
    read_on_edge(bench, reads, reg::STATUS, status_waits, bench.capture_cycle(b + 8), delta, 0x2, true,
                 "at the end of a commit");
    bench.run_crossings(2);
  }

  // STATUS[2] around the capture edge of the first crossing in RUN and in PEDESTAL. The mode
  // write ends a few cycles after the capture before.
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(3);
  for (int delta : {-1, 0, 1}) {
    for (int mode : {dky::MODE_RUN, dky::MODE_PEDESTAL}) {
      const uint64_t edge = bench.capture_cycle(bench.captured() + 3);
      while (bench.cycle + 9 < edge) bench.step();
      bench.write(reg::RUN_MODE, uint32_t(mode));
      read_on_edge(bench, reads, reg::STATUS, status_waits, edge, delta, 0x4, true,
                   mode == dky::MODE_RUN ? "at the first capture in RUN" : "at the first capture in PEDESTAL");
      bench.run_crossings(2);
    }
  }

  // OUTSTANDING and STATUS[8:4] around the decision edge of an accept and the take of a last
  // word, which the link holds until the cycle chosen for it
  dky::set_mode(bench, dky::MODE_RUN);
  bench.run_crossings(2);
  LastWordHold hold;
  bench.cycle_hooks.push_back([&hold](Bench& b) {
    if (hold.waiting(b)) b.top->link_ready = b.cycle == hold.release;
  });
  const std::pair<uint32_t, uint32_t> fields[] = {{reg::OUTSTANDING, 0x1F}, {reg::STATUS, 0x1F0}};
  auto waits_of = [&](uint32_t address) { return address == reg::STATUS ? status_waits : outstanding_waits; };
  for (int delta : {-1, 0, 1}) {
    for (const auto& [address, field] : fields) {
      const int64_t t = review::next_crossing(bench) + 1;
      review::l1a_at(bench, t);
      read_on_edge(bench, reads, address, waits_of(address), bench.capture_cycle(t) + 2, delta, field, true,
                   "at the decision edge of an accept");
    }
  }
  for (const auto& [address, field] : fields) {
    hold.wait_for_word(bench);
    const int64_t t = review::next_crossing(bench) + 1;
    review::l1a_at(bench, t);
    hold.release = bench.capture_cycle(t) + 2;
    read_on_edge(bench, reads, address, waits_of(address), hold.release, 1, field, false,
                 "at an accept and a last word in one cycle");
  }
  for (int delta : {-1, 0, 1}) {
    for (const auto& [address, field] : fields) {
      hold.wait_for_word(bench);
      hold.release = bench.cycle + 8;
      read_on_edge(bench, reads, address, waits_of(address), hold.release, delta, field, true, "at the take of a last word");
    }
  }
  bench.cycle_hooks.clear();
  review::drain(bench);

  // Sticky bits from an ignored strobe, an L1A outside RUN and a BCR away from BCID 0
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(5);
  review::l1a_at(bench, review::next_crossing(bench));
  int64_t bcr = review::next_crossing(bench) + 3;
  if (bcr % setup.orbit_length == 0) bcr++;
  bench.scripted[bcr].bcr = true;
  bench.stray_strobes.insert(bench.capture_cycle(bcr + 3) + 6);
  bench.run_crossings(12);
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(12);

  dky::Model model = bench.model;
  model.crossings.resize(size_t(bench.captured() + 1));
  model.run();
  uint32_t sticky = 1u | uint32_t(model.bcr_misaligned > 0) << 6 | uint32_t(model.rejected_mode > 0) << 8;
  if (sticky != 0x141) bench.error("the model does not see the BCR and the rejected L1A");
  review::expect_register(bench, reg::STICKY, sticky, "STICKY before the clears");
  const std::pair<uint32_t, uint32_t> writes[] = {
      {0x00000000, 0xF}, {0x00000100, 0x1}, {0xFFFFFEBE, 0xF},
      {0x00000001, 0xF}, {0xFFFFFFFF, 0xD}, {0x00000100, 0x2},
  };
  for (const auto& [data, strobe] : writes) {
    bench.write(reg::STICKY, data, strobe);
    sticky = after_w1c(sticky, data, strobe);
    review::expect_register(bench, reg::STICKY, sticky,
                            "STICKY after writing " + review::hex(data) + " with strobes " + std::to_string(strobe));
  }

  dky::check_against_model(bench);
  check_status(bench, reads);
}
