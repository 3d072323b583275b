// STATUS bits over commits, run modes and a stalled link, and STICKY clears bit by bit.
#include <cstdio>
#include <string>
#include <vector>

#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

constexpr uint64_t MARGIN = 11;  // cycles kept from any change that a status bit follows

struct StatusRead {
  uint64_t cycle;
  uint32_t data;
  std::string when;
};

void read_status(Bench& bench, std::vector<StatusRead>& reads, const std::string& when) {
  const uint32_t data = review::read(bench, reg::STATUS);
  reads.push_back({bench.cycle - 1, data, when});
}

// Latest crossing captured before the cycle
int64_t crossing_at(const dky::Model& model, uint64_t cycle) {
  int64_t n = -1;
  while (size_t(n + 1) < model.crossings.size() && model.crossings[size_t(n + 1)].capture_cycle < cycle) n++;
  return n;
}

// Commit pending from the cycle after its write to the end of P(B + 7)
struct Pending {
  uint64_t from, to;
};

std::vector<Pending> pending_spans(const dky::Model& model) {
  std::vector<Pending> spans;
  const std::vector<int64_t> commits = model.commit_crossings();
  size_t next = 0;
  for (const dky::ApbWrite& write : model.writes) {
    if ((write.address & 0xFFFC) != reg::COMMIT || !(write.data & 1) || !(write.strobe & 1)) continue;
    if (write.cycle < model.crossings[0].capture_cycle) continue;
    if (next >= commits.size()) throw dky::Failure("the model took no crossing B for a commit");
    const size_t end = size_t(commits[next++]) + 8;
    if (end >= model.crossings.size()) throw dky::Failure("a commit ends after the record");
    spans.push_back({write.cycle + 1, model.crossings[end].capture_cycle});
  }
  return spans;
}

void check_status(Bench& bench, const std::vector<StatusRead>& reads) {
  const dky::Model& model = bench.model;
  const std::vector<Pending> spans = pending_spans(model);
  for (const StatusRead& read : reads) {
    const std::string name = "STATUS " + read.when;
    bool pending = false;
    for (const Pending& span : spans) {
      if (read.cycle + MARGIN >= span.from && read.cycle <= span.from + MARGIN)
        bench.error(name + ": read too close to a commit write");
      if (read.cycle + MARGIN >= span.to && read.cycle <= span.to + MARGIN)
        bench.error(name + ": read too close to the end of a commit");
      pending = pending || (read.cycle >= span.from && read.cycle <= span.to);
    }
    const int64_t n = crossing_at(model, read.cycle);
    const bool active = model.back_end_active(n);
    if (model.back_end_active(n - 1) != active || model.back_end_active(n + 1) != active)
      bench.error(name + ": read too close to a change of the back end");
    const int64_t outstanding = model.outstanding_at(read.cycle);
    if (model.outstanding_at(read.cycle - MARGIN) != outstanding || model.outstanding_at(read.cycle + MARGIN) != outstanding)
      bench.error(name + ": read too close to an accept or a frame end");
    const uint32_t want = 1u | uint32_t(pending) << 1 | uint32_t(active) << 2 | uint32_t(outstanding) << 4;
    if (read.data != want) bench.error(name + " reads " + review::hex(read.data) + ", expected " + review::hex(want));
  }
  std::printf("status: %zu reads checked\n", reads.size());
}

// Clears each bit whose byte lane is enabled and whose data bit is 1
uint32_t after_w1c(uint32_t value, uint32_t data, uint32_t strobe) {
  uint32_t lanes = 0;
  for (int b = 0; b < 4; b++)
    if (strobe >> b & 1) lanes |= 0xFFu << (8 * b);
  return value & ~(data & lanes);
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
  bench.steps(2 * MARGIN);
  read_status(bench, reads, "with a commit pending");

  // Staged registers read their staged values without waiting for the commit
  review::expect_register(bench, reg::COMMIT, 1, "COMMIT with a commit pending");
  review::expect_register(bench, reg::WINDOW, 0x24, "WINDOW with a commit pending");
  review::expect_register(bench, reg::channel(3, reg::CH_THRESHOLD), 0x00400019,
                          "CH_THRESHOLD with a commit pending");
  bench.run_crossings(10);
  read_status(bench, reads, "with a commit pending, later");
  for (int i = 0; i < 200 && (review::read(bench, reg::COMMIT) & 1); i++) bench.run_crossings(1);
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
