// Directed tests of the design review cases.

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "Vdky_top.h"
#include "review_cases.h"
#include "review_util.h"

namespace {

using dky::Bench;
using dky::RunSetup;
namespace reg = dky::reg;
namespace review = dky::review;

void mask_indices(Bench& bench, const std::vector<int>& indices, bool mask) {
  for (int index : indices) bench.write(reg::channel(index, reg::CH_CTRL), mask ? 1 : 0);
}

int shipped_count(const Bench& bench, size_t first, int channel) {
  int count = 0;
  for (size_t i = first; i < bench.frames.size(); i++)
    for (const auto& ch : bench.frames[i].decoded.shipped) count += ch.channel == channel;
  return count;
}

}  // namespace

// ACQUISITION AFTER RESET AND UNMASK
DKY_TEST(acq_reset_unmask) {
  bench.budget = 700000;
  const dky::Params& params = bench.params;
  bench.adc.drift_amplitude = 0;
  bench.adc.baseline[0] = 400;
  RunSetup setup;
  setup.latency = 32;
  setup.orbit_length = 64;
  review::start(bench, setup, false);

  // Every pedestal loads and converges, none is frozen by an acquiring neighbour
  for (int c = 0; c < params.channels; c++) {
    const double error = review::pedestal_counts(bench, c) - bench.adc.baseline[size_t(c)];
    if (std::fabs(error) > 1.0)
      bench.error("channel " + std::to_string(c) + ": pedestal " + std::to_string(error) + " counts off after acquisition");
    if (review::read(bench, reg::lane_value(c, reg::CH_STATUS)) & 1)
      bench.error("channel " + std::to_string(c) + " still acquiring after 150 crossings");
  }

  dky::set_mode(bench, dky::MODE_RUN);
  bench.adc.seed_probability = 0.002;
  bench.run_crossings(setup.latency + 10);
  bench.l1a_rate = 1.0 / 20;
  bench.run_crossings(200);

  // Gate the lane of one channel right after a pulse on it, and mask one channel alone
  const int gated = 1, lane = 1;
  const int single = (lane + 1) % params.lanes() + 2 * params.lanes();
  mask_indices(bench, review::lane_slots(params, lane), true);
  mask_indices(bench, {single}, true);
  int64_t b = review::commit_ahead(bench, 12);
  review::expect_undrawn(bench, b - 3, "pulse before the gating");
  bench.adc.add_pulse(gated, b - 3, 4000);
  review::wait_commit(bench);
  bench.run_crossings(100);

  // Unmask both, the single channel on the tail of a large pulse
  mask_indices(bench, review::lane_slots(params, lane), false);
  mask_indices(bench, {single}, false);
  b = review::commit_ahead(bench, 12);
  review::expect_undrawn(bench, b - 3, "pulse before the unmask");
  bench.adc.add_pulse(single, b - 3, 4000);
  review::wait_commit(bench);
  bench.run_crossings(90);
  for (int c : {gated, single})
    if (review::read(bench, reg::lane_value(c, reg::CH_STATUS)) & 1)
      bench.error("channel " + std::to_string(c) + " still acquiring 90 crossings after unmask");

  // Both report hits again
  bench.l1a_rate = 0;
  bench.run_crossings(setup.latency + 10);
  const size_t first = bench.frames.size();
  for (int i = 0; i < 4; i++) {
    const int64_t pulse = review::next_crossing(bench) + 2;
    bench.adc.add_pulse(gated, pulse, 300);
    bench.adc.add_pulse(single, pulse, 300);
    review::l1a_at(bench, pulse + 1 + setup.latency);
    bench.run_crossings(60);
  }
  bench.run_crossings(setup.latency + 20);
  for (int c : {gated, single})
    if (shipped_count(bench, first, c) < 4)
      bench.error("channel " + std::to_string(c) + " shipped in " + std::to_string(shipped_count(bench, first, c)) +
                  " of 4 frames with a pulse on it after unmask");

  // Long enough for a pedestal loaded on a tail to settle at k = 8
  bench.l1a_rate = 1.0 / 20;
  bench.run_crossings(2000);
  review::finish(bench, setup.latency);
  for (int c : {gated, single}) {
    const double error = review::pedestal_counts(bench, c) - bench.adc.baseline[size_t(c)];
    if (std::fabs(error) > 1.0)
      bench.error("channel " + std::to_string(c) + ": pedestal " + std::to_string(error) + " counts off after unmask");
  }
}

// LANE GATING
DKY_TEST(lane_gating) {
  bench.budget = 500000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 24;
  setup.orbit_length = 64;
  bench.adc.seed_probability = 0.01;
  bench.adc.share = 0.3;
  review::start(bench, setup);
  bench.l1a_rate = 1.0 / 6;
  bench.run_crossings(100);

  const int lane = 1;
  const auto slots = review::lane_slots(params, lane);
  mask_indices(bench, slots, true);
  int64_t b = review::commit_ahead(bench, 4);
  review::wait_commit(bench);
  bench.run_crossings(150);
  mask_indices(bench, slots, false);

  // The lane writes from the unmask crossing B on, so it is writing for triggers from B + 7
  // and covered from B + L + off. Two triggers inside that span and one after it make every
  // seed check both kinds of frame. The queue is drained first, because at this occupancy it
  // can hold 16 events and would reject them.
  bench.l1a_rate = 0;
  review::drain(bench);
  const int64_t unmask = review::commit_ahead(bench, 4);
  const int offset = 2;  // WINDOW.OFFSET at its reset value
  for (int64_t delay : {12, 20, setup.latency + offset + 6}) review::l1a_at(bench, unmask + delay);
  review::wait_commit(bench);
  bench.l1a_rate = 1.0 / 6;
  bench.run_crossings(150);
  review::finish(bench, setup.latency);

  // Frames by trigger: gated, then partial until the window is covered, then whole
  const int need = setup.latency + offset - 6;
  int partial_after = 0, whole_after = 0;
  std::string listed;
  for (const auto& frame : bench.frames) {
    const dky::Event& seen = frame.decoded;
    size_t index = &frame - &bench.frames[0];
    if (index >= bench.model.events.size()) break;
    const int64_t trigger = bench.model.events[index].trigger;
    bool lane_shipped = false;
    for (const auto& ch : seen.shipped) lane_shipped = lane_shipped || ch.channel % params.lanes() == lane;
    if (trigger - setup.latency - 2 >= b && trigger < unmask && lane_shipped)
      bench.error("frame " + std::to_string(index) + ": gated lane " + std::to_string(lane) + " shipped a channel");
    if (trigger >= unmask + 8 && trigger < unmask + 6 + need) {
      listed += " B+" + std::to_string(trigger - unmask);
      partial_after += seen.partial;
      if (!seen.partial) bench.error("frame " + std::to_string(index) + ": not partial before the window is covered");
    }
    if (trigger >= unmask + 8 + need) {
      whole_after++;
      if (seen.partial) bench.error("frame " + std::to_string(index) + ": partial after the window is covered");
    }
  }
  std::printf("after ungating at crossing B = %lld: %d partial, %d whole frames, triggers before coverage at%s\n",
              (long long)unmask, partial_after, whole_after, listed.c_str());
  if (partial_after == 0 || whole_after == 0) bench.error("too few frames after ungating to check the fill count");
}

// PAUSE WITH EVENTS IN FLIGHT
DKY_TEST(mode_pause) {
  bench.budget = 400000;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.window = 7 | 2 << 4 | 1 << 8;
  bench.adc.seed_probability = 0.005;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 20);

  // Three accepts in a row, then PEDESTAL two crossings after the last
  const int64_t first = review::next_crossing(bench) + 1;
  for (int i = 0; i < 3; i++) review::l1a_at(bench, first + i);
  while (bench.captured() < first + 3) bench.step();
  bench.wait_phase(2);
  bench.write(reg::RUN_MODE, dky::MODE_PEDESTAL);
  review::drain(bench);
  bench.run_crossings(60);

  // Back to RUN: one L1A at once, one once the lanes write again, one after coverage
  dky::set_mode(bench, dky::MODE_RUN);
  const int64_t back = bench.captured() + 1;
  for (int64_t delay : {1, 10, 40}) review::l1a_at(bench, back + delay);
  bench.run_crossings(80);

  // Every change between the three modes, with two events held outstanding by a stalled link
  const dky::ReadyPattern ready = bench.ready_pattern;
  bench.ready_pattern = dky::READY_STALLED;
  const int64_t held = review::next_crossing(bench) + 1;
  for (int i = 0; i < 2; i++) review::l1a_at(bench, held + 2 * i);
  while (bench.captured() < held + 3) bench.step();
  for (int mode : {dky::MODE_OFF, dky::MODE_PEDESTAL, dky::MODE_OFF, dky::MODE_RUN, dky::MODE_PEDESTAL,
                   dky::MODE_RUN}) {
    dky::set_mode(bench, mode);
    bench.run_crossings(4);
  }
  if (review::read(bench, reg::OUTSTANDING) < 2) bench.error("the two held events were not outstanding to the end");
  bench.ready_pattern = ready;
  review::drain(bench);
  bench.run_crossings(40);
  review::finish(bench, setup.latency);

  if (bench.frames.size() < 6) return;
  for (int i = 0; i < 3; i++) {
    const dky::Event& seen = bench.frames[size_t(i)].decoded;
    if (seen.partial) bench.error("frame " + std::to_string(i) + " before the pause is partial");
    if (!seen.keep_all || seen.window != 8) bench.error("frame " + std::to_string(i) + " lost keep-all or W = 8");
  }
  if (!bench.frames[4].decoded.partial) bench.error("frame 4, window inside the pause, is not partial");
  if (bench.frames[5].decoded.partial) bench.error("frame 5, window after the pause, is partial");
}

// EDGE BITS UNDER STROBE OFFSETS
DKY_TEST(edge_offset) {
  bench.budget = 600000;
  RunSetup setup;
  setup.latency = 24;
  setup.orbit_length = 64;
  setup.short_filter = false;
  setup.peak_only = false;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 20);

  // Row 1 of the first column maps edge_left_in[1], of the last column edge_right_in[1]
  const int columns = bench.map.columns;
  const int left_channel = columns, right_channel = 2 * columns - 1;
  for (int offset : {-4, 0, 4}) {
    bench.left_offset = offset;
    bench.right_offset = -offset;
    bench.run_crossings(8);
    for (int round = 0; round < 6; round++) {
      bench.wait_phase(3);
      const int64_t t = bench.captured() + 1;
      review::set_edges(bench, t, 0x02, 0x02);
      if (round % 2) bench.adc.add_pulse(left_channel, t + 1, 200);
      review::l1a_at(bench, t + setup.latency);

      // Pedestal readback once a period around the remote bit
      std::vector<uint32_t> readings;
      for (int k = 0; k < 16; k++) {
        bench.wait_phase(9);
        readings.push_back(review::read(bench, reg::lane_value(right_channel, reg::CH_PEDESTAL)));
      }
      int longest = 0, run = 0;
      for (size_t k = 1; k < readings.size(); k++) {
        run = readings[k] == readings[k - 1] ? run + 1 : 0;
        longest = std::max(longest, run);
      }
      if (longest < 4)
        bench.error("offset " + std::to_string(offset) + ": pedestal of channel " + std::to_string(right_channel) +
                    " moved while its remote neighbour bit gated it");
      bench.run_crossings(10);
    }
  }
  bench.run_crossings(setup.latency + 10);
  review::finish(bench, setup.latency);
}

// APB IN THE FIRST CYCLE AND ACROSS RESET
DKY_TEST(apb_first_cycle) {
  bench.budget = 300000;
  const dky::Params& params = bench.params;

  // Reset in the wait states of a staged write held by a pending commit; the master is
  // reset with the block, so the access is dropped and never completes
  bench.reset();
  bench.write(reg::ORBIT_LEN, 64);
  bench.commit();
  bench.orbit_length = 64;
  bench.start_strobes();
  bench.run_crossings(3);
  bench.write(reg::WINDOW, 0x13);
  bench.write(reg::COMMIT, 1);
  const uint64_t cut = bench.cycle + 8;
  int busy_in_reset = 0;
  bench.cycle_hooks.push_back([cut, &busy_in_reset](Bench& b) {
    if (b.cycle == cut) b.top->rst_n = 0;
    if (b.cycle == cut + 5) b.top->rst_n = 1;
    if (b.cycle >= cut) b.top->apb_psel = b.top->apb_penable = 0;
    if (b.cycle > cut && b.cycle <= cut + 6 && (b.top->apb_pready || b.top->apb_prdata || b.top->apb_pslverr))
      busy_in_reset++;
  });
  bool dropped = false;
  try {
    bench.write(reg::LATENCY, 30);
  } catch (const dky::Failure&) {
    dropped = true;
  }
  bench.cycle_hooks.clear();
  if (!dropped) bench.error("a staged write dropped by reset completed");
  if (busy_in_reset) bench.error("APB response active during reset");
  review::expect_register(bench, reg::COMMIT, 0, "COMMIT after a reset with a commit pending");
  review::expect_register(bench, reg::WINDOW, 0x24, "WINDOW after a reset with its commit pending");
  review::expect_register(bench, reg::LATENCY, uint32_t(params.latency_depth), "LATENCY after a dropped write");
  bench.orbit_length = 3564;

  // Access held through reset, then a pedestal read in the first cycle out of it
  bench.reset(6, true);
  const dky::ApbResult first = bench.read(reg::lane_value(0, reg::CH_PEDESTAL));
  if (first.error || first.data != 0) bench.error("pedestal after reset reads " + review::hex(first.data));
  std::printf("first read after reset: %d wait states\n", first.waits);

  // Strobe, L1A and an access in the first cycle after the next reset
  bench.reset();
  bench.scripted[0].l1a = true;
  bench.start_strobes();
  const dky::ApbResult id = bench.read(reg::ID);
  if (id.data != 0x444B5A01) bench.error("ID in the first cycle reads " + review::hex(id.data));
  bench.run_crossings(3);
  review::expect_register(bench, reg::STATUS, 1, "STATUS after the first strobe");
  review::expect_register(bench, reg::REJECTED_MODE, 1, "REJECTED_MODE");
  review::expect_register(bench, reg::EVENT_COUNT, 1, "EVENT_COUNT");

  // Reads from a gated lane while running
  const auto slots = review::lane_slots(params, 1);
  for (int index : slots) bench.write(reg::channel(index, reg::CH_CTRL), 1);
  bench.commit();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(100);
  for (int index : slots) {
    for (uint32_t offset : {reg::CH_PEDESTAL, reg::CH_NOISE, reg::CH_HIT_COUNT, reg::CH_STATUS}) {
      const dky::ApbResult result = bench.read(reg::lane_value(index, offset));
      if (result.error) bench.error("read of a gated lane raised PSLVERR");
      if (offset == reg::CH_PEDESTAL && result.data != 0)
        bench.error("gated channel " + std::to_string(index) + " pedestal " + review::hex(result.data));
      if (offset == reg::CH_STATUS && (result.data & 2) == 0)
        bench.error("gated channel " + std::to_string(index) + " not reported masked");
    }
  }
  if (review::pedestal_counts(bench, 0) < 100) bench.error("ungated channel 0 did not load its pedestal");
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(12);
  dky::check_against_model(bench);
}

// COMMITS UNDER TRIGGERS
DKY_TEST(commit_running) {
  bench.budget = 900000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = 30;
  setup.orbit_length = 48;
  bench.adc.seed_probability = 0.006;
  bench.adc.share = 0.3;
  bench.adc.seed_low = 20;
  bench.adc.seed_high = 120;
  bench.edge_probability = 0.02;
  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 10);
  bench.l1a_rate = 1.0 / 40;
  bench.run_crossings(100);

  dky::Random& random = bench.random;
  for (int round = 0; round < 24; round++) {
    const int c = random.range(0, params.channels - 1);
    switch (round % 6) {
      case 0:  // map
        bench.write(reg::channel(c, reg::CH_NEIGHBORS_0), uint32_t(random.range(0, params.channels - 1)) * 0x01010101u);
        break;
      case 1:  // mask
        bench.write(reg::channel(c, reg::CH_CTRL), random.chance(0.5) ? 1 : 0);
        break;
      case 2:  // coefficients
        bench.write(reg::channel(c, reg::CH_COEF_A), random.chance(0.5) ? 61440 : 57344);
        bench.write(reg::channel(c, reg::CH_COEF_G), random.chance(0.5) ? 8192 : 4096);
        break;
      case 3:  // thresholds
        bench.write(reg::channel(c, reg::CH_THRESHOLD), uint32_t(random.range(8, 40)) | 0x400000u);
        bench.write(reg::channel(c, reg::CH_CTRL), random.chance(0.3) ? 2 : 0);
        break;
      case 4:  // window
        bench.write(reg::WINDOW, uint32_t(random.range(0, 7)) | uint32_t(random.range(0, 7)) << 4);
        break;
      case 5:  // window and offset with keep-all
        bench.write(reg::WINDOW, uint32_t(random.range(0, 7)) | uint32_t(random.range(0, 7)) << 4 |
                                     (random.chance(0.3) ? 0x100u : 0));
        break;
    }
    review::commit_ahead(bench, random.range(1, 30));
    bench.run_crossings(random.range(5, 80));
  }
  bench.run_crossings(100);
  review::finish(bench, setup.latency);
}

// COMMIT BEFORE THE FIRST STROBE
DKY_TEST(commit_unlocked) {
  bench.budget = 300000;
  bench.reset();
  auto commit_quickly = [&] {
    const dky::ApbResult result = bench.write(reg::COMMIT, 1);
    if (result.waits > 2) bench.error("COMMIT write waited " + std::to_string(result.waits) + " cycles while unlocked");
    const uint64_t written = bench.cycle;
    while (review::read(bench, reg::COMMIT) & 1)
      if (bench.cycle - written > 40) throw dky::Failure("commit while unlocked never completed");
    if (bench.cycle - written > 4 + 3) bench.error("commit while unlocked took " + std::to_string(bench.cycle - written) + " cycles");
  };
  bench.write(reg::WINDOW, 2 | 1 << 4);
  bench.write(reg::LATENCY, 20);
  commit_quickly();
  const dky::ApbResult staged = bench.write(reg::ORBIT_LEN, 64);
  if (staged.waits > 2) bench.error("staged write after the commit waited " + std::to_string(staged.waits) + " cycles");
  bench.write(reg::TRIGGER, 1);
  commit_quickly();
  bench.orbit_length = 64;
  review::expect_register(bench, reg::WINDOW, 2 | 1 << 4, "WINDOW");
  review::expect_register(bench, reg::ORBIT_LEN, 64, "ORBIT_LEN");

  // The values act once strobes start
  bench.adc.seed_probability = 0.01;
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(120);
  dky::set_mode(bench, dky::MODE_RUN);
  bench.run_crossings(30);
  bench.l1a_rate = 1.0 / 10;
  bench.run_crossings(200);
  review::finish(bench, 20);
  for (const auto& frame : bench.frames)
    if (frame.decoded.window != 3 || frame.decoded.offset != 1) {
      bench.error("frame with W " + std::to_string(frame.decoded.window) + " offset " +
                  std::to_string(frame.decoded.offset) + ", expected 3 and 1");
      break;
    }
  if (bench.frames.empty()) bench.error("no frame after an unlocked commit");
}

// STRAY STROBES AND PHASE SLIP
DKY_TEST(phase_realign) {
  bench.budget = 300000;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  dky::realign::with_edges_and_pileup(bench, setup);
  bench.adc.seed_probability = 0.005;
  review::start(bench, setup);
  bench.l1a_rate = 1.0 / 8;
  bench.run_crossings(60);

  // One stray strobe at phase 4
  bench.wait_phase(0);
  bench.stray_strobes.insert(bench.cycle + 4);
  bench.run_crossings(4);
  const uint32_t accepted_before = review::read(bench, reg::ACCEPTED);
  review::expect_register(bench, review::STROBE_PHASE_ERRORS, 1, "STROBE_PHASE_ERRORS after one stray");
  review::expect_register(bench, review::PHASE_REALIGNS, 0, "PHASE_REALIGNS after one stray");
  if ((review::read(bench, reg::STICKY) & 3) != 1) bench.error("STICKY after one stray strobe is not STROBE_PHASE alone");
  (void)accepted_before;

  // Slip: strobes move five cycles later for good
  bench.l1a_rate = 0;
  bench.run_crossings(setup.latency + 10);
  review::drain(bench);
  const size_t frames_before = bench.frames.size();
  const uint32_t events_before = review::read(bench, reg::EVENT_COUNT);
  dky::realign::cut(bench, 4);
  bench.run_crossings(2);
  review::expect_register(bench, review::STROBE_PHASE_ERRORS, 4, "STROBE_PHASE_ERRORS after a slip");
  review::expect_register(bench, review::PHASE_REALIGNS, 1, "PHASE_REALIGNS after a slip");
  if ((review::read(bench, reg::STICKY) & 3) != 3) bench.error("STICKY REALIGN not set after a slip");

  // Fast commands work again; frames partial until the fill count covers the window
  for (int i = 0; i < 20; i++) review::l1a_at(bench, review::next_crossing(bench) + 2 + 4 * i);
  bench.run_crossings(90 + setup.latency);
  review::drain(bench);
  const uint32_t events_after = review::read(bench, reg::EVENT_COUNT);
  const size_t new_frames = bench.frames.size() - frames_before;
  std::printf("after the slip: %zu L1As, %zu frames\n", bench.l1a_crossings.size(), new_frames);
  if (events_after == events_before) bench.error("no L1A taken after the realignment");
  int partial = 0, whole = 0;
  uint32_t last_id = events_before;
  for (size_t i = frames_before; i < bench.frames.size(); i++) {
    const dky::Event& seen = bench.frames[i].decoded;
    if (seen.id < last_id) bench.error("frame IDs out of order after realignment");
    last_id = seen.id;
    (seen.partial ? partial : whole)++;
    if (!seen.partial && whole == 1 && partial == 0) bench.error("first frame after realignment is not partial");
    if (seen.partial && whole > 0) bench.error("partial frame after a whole one following realignment");
  }
  if (new_frames == 0 || whole == 0) bench.error("no whole frame after realignment");
  if (review::read(bench, reg::ACCEPTED) != bench.frames.size()) bench.error("ACCEPTED differs from the frames seen");
  dky::drain_and_stop(bench, setup.latency);
  dky::check_against_model(bench);
  dky::check_counters(bench);

  // Pedestal and noise of every slot after a cut at each phase, from a fresh reset
  dky::realign::pedestal_sweep(bench, {0, 1, 2, 3, 4, 5, 6, 7, 8, 9});
}

// PEAK-ONLY HITS AND THE PEDESTAL GATE
DKY_TEST(peak_only_gate) {
  bench.budget = 900000;
  const dky::Params& params = bench.params;
  bench.adc.drift_amplitude = 0;
  RunSetup setup;
  setup.latency = 24;
  setup.orbit_length = 64;
  setup.peak_only = true;
  setup.pedestal_crossings = 300;
  // In RUN, because PEDESTAL mode bypasses the tail-cancelling filter that the gate is meant for
  review::start(bench, setup, true);

  // Large pulses on every channel, staggered, and the pedestal sampled between them
  double sum = 0, count = 0;
  for (int round = 0; round < 12; round++) {
    const int64_t start = review::next_crossing(bench) + 1;
    for (int c = 0; c < params.channels; c++)
      bench.adc.add_pulse(c, start + (c * 7) % 60, 2000 + 3000 * bench.random.uniform());
    bench.run_crossings(100);
    for (int c = 0; c < params.channels; c += 3) {
      sum += review::pedestal_counts(bench, c) - bench.adc.baseline[size_t(c)];
      count++;
    }
  }
  const double bias = sum / count;
  std::printf("pedestal bias over pulses: %.3f counts\n", bias);
  if (std::fabs(bias) >= 0.2) bench.error("pedestal bias " + std::to_string(bias) + " counts over large pulses");
  review::stop_and_check(bench);
}

// SIXTEEN OUTSTANDING EVENTS
DKY_TEST(sixteen_outstanding) {
  bench.budget = 600000;
  const dky::Params& params = bench.params;
  RunSetup setup;
  setup.latency = params.latency_depth;
  setup.orbit_length = 600;
  setup.window = 7 | 2 << 4 | 1 << 8;
  bench.adc.seed_probability = 0.005;
  review::start(bench, setup);
  bench.run_crossings(params.latency_depth + 20);

  // Seventeen at spacing 2 with the link stalled
  bench.ready_pattern = dky::READY_STALLED;
  int64_t t = review::next_crossing(bench) + 1;
  for (int i = 0; i < 17; i++) review::l1a_at(bench, t + 2 * i);
  bench.run_crossings(40);
  review::expect_register(bench, reg::REJECTED_FULL, 1, "REJECTED_FULL");
  review::expect_register(bench, reg::OUTSTANDING, 16, "OUTSTANDING");
  bench.ready_pattern = dky::READY_ALWAYS;
  review::drain(bench);

  // One more, flagged dropped-before; then sixteen back to back
  t = review::next_crossing(bench) + 1;
  review::l1a_at(bench, t);
  bench.run_crossings(4);
  review::drain(bench);
  bench.ready_pattern = dky::READY_STALLED;
  t = review::next_crossing(bench) + 1;
  for (int i = 0; i < 16; i++) review::l1a_at(bench, t + i);
  bench.run_crossings(60);
  bench.ready_pattern = dky::READY_ALWAYS;
  review::drain(bench);
  review::finish(bench, setup.latency);

  if (bench.frames.size() == 33) {
    if (!bench.frames[16].decoded.dropped_before) bench.error("frame after the REJECTED_FULL lacks dropped-before");
    int truncated = 0;
    for (size_t i = 17; i < 33; i++) truncated += bench.frames[i].decoded.truncated;
    const uint32_t counted = review::read(bench, reg::TRUNCATED_EVENTS);
    std::printf("back-to-back burst: %d truncated frames, TRUNCATED_EVENTS %u\n", truncated, counted);
    int all = 0;
    for (const auto& frame : bench.frames) all += frame.decoded.truncated;
    if (int(counted) != all) bench.error("TRUNCATED_EVENTS differs from the truncated frames");
    if (truncated == 0) bench.error("16 keep-all events at W = 8 on a stalled link were not truncated");
    if (bench.frames[17].decoded.truncated) bench.error("first event of the burst truncated");
    if (!(review::read(bench, reg::STICKY) >> 7 & 1)) bench.error("STICKY TRUNCATED not set");
  } else {
    bench.error(std::to_string(bench.frames.size()) + " frames, expected 33");
  }
}

// RESET UNDER TRAFFIC
DKY_TEST(reset_traffic) {
  bench.budget = 500000;
  RunSetup setup;
  setup.latency = 20;
  setup.orbit_length = 64;
  setup.window = 7;
  setup.edges = false;
  bench.adc.seed_probability = 0.02;
  review::start(bench, setup);
  bench.run_crossings(setup.latency + 10);
  bench.l1a_rate = 1.0 / 3;
  bench.run_crossings(100);

  // Reset while a frame is on the link
  // Words of a frame may come with gaps, so wait for the next one after the first three cycles
  for (int i = 0; i < 5000 && !bench.top->link_valid; i++) bench.step();
  bench.steps(3);
  for (int i = 0; i < 5000 && !bench.top->link_valid; i++) bench.step();
  if (!bench.top->link_valid)
    throw dky::Failure("no frame on the link to cut: " + std::to_string(bench.frames.size()) + " frames, ACCEPTED " +
                       std::to_string(review::read(bench, reg::ACCEPTED)) + ", OUTSTANDING " +
                       std::to_string(review::read(bench, reg::OUTSTANDING)));
  bench.l1a_rate = 0;
  bench.reset(4);
  bench.assert_reset_outputs();

  // Registers and counters at their reset values, no traffic
  review::expect_register(bench, reg::RUN_MODE, 0, "RUN_MODE after reset");
  review::expect_register(bench, reg::WINDOW, 0x24, "WINDOW after reset");
  review::expect_register(bench, reg::ACCEPTED, 0, "ACCEPTED after reset");
  review::expect_register(bench, reg::EVENT_COUNT, 0, "EVENT_COUNT after reset");
  review::expect_register(bench, reg::OUTSTANDING, 0, "OUTSTANDING after reset");
  review::expect_register(bench, reg::STICKY, 0, "STICKY after reset");
  review::expect_register(bench, reg::STATUS, 0, "STATUS after reset, no strobe yet");
  bench.steps(300);
  bench.assert_reset_outputs();

  // Works again from the start
  review::lock(bench, setup);
  bench.run_crossings(setup.latency + 10);
  bench.l1a_rate = 1.0 / 5;
  bench.run_crossings(200);
  review::finish(bench, setup.latency);
  if (bench.frames.empty()) bench.error("no frame after reset");
}
