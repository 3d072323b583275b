// Mixed stress run: every mechanism of the block driven at once and checked against the model.
#include <algorithm>
#include <cstdio>
#include <iterator>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
namespace reg = dky::reg;
namespace review = dky::review;

// RECORDED STATE
struct Read {
  uint32_t address;
  uint64_t last;  // cycle with apb_pready high
  uint32_t data;
  bool error;
};

// Holds link_ready low on a frame's last word for a drawn number of cycles
struct LastWordHold {
  bool enabled = false, armed = false;
  int left = 0, held = 0;
};

struct Stress {
  std::vector<Read> reads;
  std::shared_ptr<LastWordHold> hold;
  dky::ReadyPattern ready = dky::READY_RANDOM;
  double base_rate = 0;
  int orbit = 0, preset = 0, latency = 0;
  int bursts = 0, stalls = 0, realigns = 0, commits = 0, pauses = 0, clears = 0, commands = 0, batches = 0;
  int staged_checked = 0;
  bool bcid_moved = false;  // BCR or RESYNC sent since the last COMMIT write
};

constexpr uint32_t BCR_MISALIGNED = 0x0130;

int max_frame_words(const dky::Params& params) {
  const int n = params.channels;
  return 3 + params.bitmap_words() + (2 * n + 31) / 32 + (14 * n * 8 + 31) / 32 + 2;
}

void record(Bench& bench, Stress& stress, uint32_t address) {
  const dky::ApbResult result = bench.read(address);
  stress.reads.push_back({address, bench.cycle - 1, result.data, result.error});
}

// Staged registers as written since the reset
std::map<uint32_t, uint32_t> staged_registers(const Bench& bench) {
  std::map<uint32_t, uint32_t> staged;
  for (const dky::ApbWrite& write : bench.model.writes) {
    const dky::RegInfo info = dky::reg_info(bench.params, write.address);
    if (info.access != dky::REG_RW || !info.staged) continue;
    uint32_t lanes = 0;
    for (int b = 0; b < 4; b++)
      if (write.strobe >> b & 1) lanes |= 0xFFu << (8 * b);
    const uint32_t address = write.address & 0xFFFC;
    const uint32_t old = staged.count(address) ? staged[address] : info.reset;
    staged[address] = ((old & ~lanes) | (write.data & lanes)) & info.mask;
  }
  return staged;
}

// A staged register reads back its staged value, whatever the commit state
void write_staged(Bench& bench, Stress& stress, uint32_t address, uint32_t value) {
  bench.write(address, value);
  if (!bench.random.chance(0.3)) return;
  const uint32_t want = staged_registers(bench)[address & 0xFFFC];
  const dky::ApbResult seen = bench.read(address);
  stress.staged_checked++;
  if (seen.error || seen.data != want)
    bench.error("staged " + review::hex(address) + " reads " + review::hex(seen.data) + ", expected " + review::hex(want));
}

// SETTINGS
uint32_t window_value(Bench& bench) {
  return uint32_t(bench.random.range(0, 7)) | uint32_t(bench.random.range(0, 7)) << 4 |
         uint32_t(bench.random.chance(0.1)) << 8;
}

uint32_t threshold_value(Bench& bench) {
  return uint32_t(bench.random.range(8, 60)) | uint32_t(bench.random.range(0x30, 0xC0)) << 16;
}

uint32_t edge_value(Bench& bench, bool left, int word) {
  if (bench.random.chance(0.5)) return bench.map.edge_word(left, word);
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) value |= uint32_t(bench.random.range(0, 255)) << (8 * i);
  return value;
}

// Shapes over SHADOW_BASELINE, rising and falling strictly
const int SHAPES[4][16] = {
    {0, 0, 40, 75, 66, 58, 50, 44, 38, 33, 29, 25, 22, 19, 16, 14},
    {0, 0, 0, 30, 64, 32, 10, 3, 0, 0, 0, 0, 0, 0, 0, 0},
    {0, 50, 20, 5, 0, 0, 0, 0, 0, 45, 90, 38, 9, 0, 0, 0},
    {0, 0, 5, 10, 7, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
};

uint32_t st_ctrl(Bench& bench, const Stress& stress) {
  uint32_t value = 1 | uint32_t(bench.random.range(0, stress.orbit - 1)) << 4 | uint32_t(bench.random.range(0, 2)) << 16;
  for (int j = 0; j < 4; j++) value |= uint32_t(j) << (24 + 2 * j);
  return value;
}

// Expected words and band for the staged registers, from the model on a quiet record
void arm_selftest(Bench& bench) {
  dky::SelfTestExpectation expected;
  try {
    expected = dky::expected_results(bench.params, staged_registers(bench), dky::MODE_PEDESTAL);
  } catch (const std::runtime_error& problem) {
    throw dky::Failure(problem.what());
  }
  for (int j = 0; j < 4; j++) bench.write(reg::ST_EXPECT_0 + 4 * uint32_t(j), expected.expect[j]);
  bench.write(reg::ST_PED_LOW, expected.ped_low);
  bench.write(reg::ST_PED_HIGH, expected.ped_high);
}

void setup(Bench& bench, Stress& stress) {
  const dky::Params& params = bench.params;
  stress.orbit = bench.random.range(64, 100);
  stress.preset = bench.random.range(0, stress.orbit - 1);
  stress.latency = bench.random.range(16, std::min(60, params.latency_depth));

  dky::RunSetup run;
  run.orbit_length = stress.orbit;
  run.latency = stress.latency;
  run.window = int(window_value(bench) & 0x77);
  run.min_spacing = bench.random.range(1, 3);
  run.pileup = bench.random.range(200, 3000) | bench.random.range(0, 15) << 16;
  bench.reset();
  bench.write(reg::BCID_PRESET, uint32_t(stress.preset));
  bench.write(reg::CAL, uint32_t(bench.random.range(0, 6)) | uint32_t(bench.random.range(1, 6)) << 8);
  for (int c = 0; c < params.channels; c++)
    if (bench.random.chance(0.3)) bench.write(reg::channel(c, reg::CH_THRESHOLD), threshold_value(bench));

  // Shadow replays, with the expected results of these settings
  bench.write(reg::ST_CTRL, st_ctrl(bench, stress));
  for (int s = 0; s < 4; s++)
    for (int i = 0; i < 16; i++) bench.write(reg::ST_SHAPE + 4 * uint32_t(16 * s + i), uint32_t(SHAPES[s][i]));
  bench.write(reg::channel(128, reg::CH_NEIGHBORS_0), 0xFFFFFF83);
  bench.write(reg::channel(131, reg::CH_NEIGHBORS_0), 0xFFFFFF80);
  dky::configure(bench, run);
  arm_selftest(bench);
  bench.commit();

  // Traffic
  bench.adc.seed_probability = 0.004 + 0.012 * bench.random.uniform();
  bench.adc.seed_low = 20;
  bench.adc.seed_high = 160;
  bench.adc.share = 0.15;
  bench.adc.pileup_probability = bench.random.chance(0.5) ? 0.001 : 0;
  bench.edge_probability = 0.03;
  bench.left_offset = bench.random.range(-4, 4);
  bench.right_offset = bench.random.range(-4, 4);
  bench.left_delay = bench.random.range(0, 1);
  bench.right_delay = bench.random.range(0, 1);
  bench.l1a_min_spacing = 1;

  stress.hold = std::make_shared<LastWordHold>();
  auto hold = stress.hold;
  bench.cycle_hooks.push_back([hold](Bench& b) {
    if (!hold->enabled || !b.top->link_valid || !b.top->link_last) {
      hold->armed = false;
      return;
    }
    if (!hold->armed) {
      hold->armed = true;
      hold->left = b.random.chance(0.5) ? b.random.range(1, 60) : 0;
      hold->held += hold->left > 0;
    }
    if (hold->left > 0) {
      b.top->link_ready = 0;
      hold->left--;
    }
  });
  std::printf("stress_mix: orbit %d preset %d latency %d window 0x%02X spacing %d seeds %.4f edge offsets %d %d "
              "board delays %d %d\n",
              stress.orbit, stress.preset, stress.latency, run.window, run.min_spacing, bench.adc.seed_probability,
              bench.left_offset, bench.right_offset, bench.left_delay, bench.right_delay);
}

// SEGMENTS
void new_ready(Bench& bench, Stress& stress) {
  const dky::ReadyPattern patterns[3] = {dky::READY_ALWAYS, dky::READY_EIGHT_OF_ELEVEN, dky::READY_RANDOM};
  stress.ready = patterns[bench.random.range(0, 2)];
  bench.ready_pattern = stress.ready;
  bench.ready_probability = 0.3 + 0.6 * bench.random.uniform();
  stress.hold->enabled = bench.random.chance(0.6);
}

// Poisson triggers well above the link's rate, so that 16 events stay outstanding
void burst(Bench& bench, Stress& stress) {
  bench.l1a_rate = 0.1 + 0.5 * bench.random.uniform();
  new_ready(bench, stress);
  bench.run_crossings(bench.random.range(10, 50));
  bench.l1a_rate = stress.base_rate;
  stress.bursts++;
}

// Link held not ready under a high trigger rate, long enough at times for 16 outstanding
void stall(Bench& bench, Stress& stress) {
  bench.ready_pattern = dky::READY_STALLED;
  bench.l1a_rate = 0.2 + 0.4 * bench.random.uniform();
  bench.steps(uint64_t(bench.random.range(50, 1500)));
  bench.l1a_rate = stress.base_rate;
  bench.ready_pattern = stress.ready;
  stress.stalls++;
}

// Triggers at the last strobe before the cut, with the realigning strobe and after it
void realign(Bench& bench, Stress& stress) {
  const int phase = bench.random.range(0, 9);
  const int64_t n = bench.captured() + 3;
  if (bench.random.chance(0.5)) {
    review::l1a_at(bench, n - 2);
    review::l1a_at(bench, n + 1);
    review::l1a_at(bench, n + 2);
  }
  const int64_t landing = bench.realign(phase);
  while (bench.captured() < landing) bench.step();
  stress.realigns++;
}

// Thresholds, window, edge selects and spacing while running; the commit is left pending
void commit(Bench& bench, Stress& stress) {
  const dky::Params& params = bench.params;

  // A BCR or RESYNC that moves the BCID away from 0 puts off crossing B past the wait-state
  // bound of a staged write, so the test waits for such a commit by reading COMMIT.
  if (stress.bcid_moved) {
    do {
      bench.steps(10);
      record(bench, stress, reg::COMMIT);
    } while (stress.reads.back().data & 1);
    stress.bcid_moved = false;
  }
  const int changes = bench.random.range(1, 3);
  for (int change = 0; change < changes; change++) {
    switch (bench.random.range(0, 5)) {
      case 0:
        for (int i = bench.random.range(1, 8); i > 0; i--)
          write_staged(bench, stress, reg::channel(bench.random.range(0, params.channels - 1), reg::CH_THRESHOLD),
                       threshold_value(bench));
        break;
      case 1:
        write_staged(bench, stress, reg::WINDOW, window_value(bench));
        break;
      case 2:
        for (int word = 0; word < 2; word++) {
          write_staged(bench, stress, reg::EDGE_LEFT_0 + 4 * uint32_t(word), edge_value(bench, true, word));
          write_staged(bench, stress, reg::EDGE_RIGHT_0 + 4 * uint32_t(word), edge_value(bench, false, word));
        }
        break;
      case 3:
        write_staged(bench, stress, reg::TRIGGER, uint32_t(bench.random.range(0, 4)));
        break;
      case 4:
        // A masked channel acquires again when unmasked
        write_staged(bench, stress, reg::channel(bench.random.range(0, params.channels - 1), reg::CH_CTRL),
                     uint32_t(bench.random.chance(0.5)));
        break;
      default:
        write_staged(bench, stress, reg::ST_CTRL, st_ctrl(bench, stress));
        break;
    }
  }
  bench.write(reg::COMMIT, 1);
  stress.commits++;
  if (bench.random.chance(0.5)) record(bench, stress, reg::COMMIT);
}

// PEDESTAL or OFF with events outstanding, written in any phase
void pause(Bench& bench, Stress& stress) {
  const int mode = bench.random.chance(0.35) ? dky::MODE_OFF : dky::MODE_PEDESTAL;
  bench.steps(uint64_t(bench.random.range(0, 10)));
  bench.write(reg::RUN_MODE, uint32_t(mode));
  bench.run_crossings(bench.random.range(2, 40));
  bench.steps(uint64_t(bench.random.range(0, 10)));
  bench.write(reg::RUN_MODE, dky::MODE_RUN);
  stress.pauses++;
}

void clear(Bench& bench, Stress& stress) {
  bench.steps(uint64_t(bench.random.range(0, 10)));
  bench.write(reg::COUNTER_CLEAR, bench.random.range(0, 0xFFFF), uint32_t(bench.random.range(0, 15)));
  stress.clears++;
}

const uint32_t COUNTERS[] = {reg::ACCEPTED, reg::REJECTED_MODE, reg::REJECTED_FULL, reg::REJECTED_SPACING,
                             reg::TRUNCATED_EVENTS, review::LB_CORRECTED, review::LB_UNCORRECTABLE,
                             review::DR_CORRECTED, review::DR_UNCORRECTABLE, review::TMR_CORRECTED,
                             review::STROBE_PHASE_ERRORS, review::PHASE_REALIGNS, BCR_MISALIGNED,
                             reg::BCID, reg::ORBIT, reg::EVENT_COUNT, reg::OUTSTANDING, reg::STATUS,
                             reg::COMMIT, reg::ST_COUNT, reg::ST_MISMATCH_0, reg::ST_MISMATCH_0 + 4,
                             reg::ST_MISMATCH_0 + 8, reg::ST_MISMATCH_0 + 12};

void reads(Bench& bench, Stress& stress) {
  const int count = bench.random.range(3, 8);
  for (int i = 0; i < count; i++) {
    if (bench.random.chance(0.15)) {
      record(bench, stress, reg::lane_value(bench.random.range(0, bench.params.channels - 1), reg::CH_HIT_COUNT));
      continue;
    }
    record(bench, stress, COUNTERS[bench.random.range(0, int(std::size(COUNTERS)) - 1)]);
  }
  stress.batches++;
}

void commands(Bench& bench, Stress& stress) {
  dky::CrossingInput& input = bench.scripted[review::next_crossing(bench)];
  input.resync = bench.random.chance(0.2);
  input.bcr = bench.random.chance(0.5);
  input.ecr = bench.random.chance(0.3);
  input.cal = bench.random.chance(0.2);
  input.l1a = bench.random.chance(0.5);
  stress.bcid_moved = stress.bcid_moved || input.bcr || input.resync;
  bench.run_crossings(bench.random.range(2, 20));
  stress.commands++;
}

void segment(Bench& bench, Stress& stress) {
  const int kind = bench.random.range(0, 9);
  std::printf("stress_mix: segment %d from crossing %lld, cycle %llu\n", kind, (long long)bench.captured(),
              (unsigned long long)bench.cycle);
  switch (kind) {
    case 0:
    case 1: burst(bench, stress); break;
    case 2: stall(bench, stress); break;
    case 3: realign(bench, stress); break;
    case 4: commit(bench, stress); break;
    case 5: pause(bench, stress); break;
    case 6: clear(bench, stress); break;
    case 7: reads(bench, stress); break;
    case 8: commands(bench, stress); break;
    default:
      new_ready(bench, stress);
      bench.run_crossings(bench.random.range(5, 30));
      break;
  }
}

// DRAIN
// The readout time has no stated bound. The link must finish within twice the words of 16 full
// frames (the framer takes up to two items a cycle and the link one word) and 400 cycles for
// the buffer reads, counted from the crossing after the last trigger.
void drain(Bench& bench, Stress& stress) {
  bench.l1a_rate = 0;
  stress.hold->enabled = false;
  bench.ready_pattern = dky::READY_ALWAYS;
  for (auto it = bench.scripted.begin(); it != bench.scripted.end();)
    it = it->first > bench.captured() ? bench.scripted.erase(it) : std::next(it);
  bench.run_crossings(1);
  const uint64_t from = bench.cycle;
  const uint64_t bound = 2 * 16 * uint64_t(max_frame_words(bench.params)) + 400;
  uint64_t idle = 0;
  while (bench.cycle < from + bound) {
    bench.step();
    if (bench.top->link_valid) continue;
    record(bench, stress, reg::OUTSTANDING);
    if (stress.reads.back().data == 0 && !bench.top->link_valid) {
      idle = bench.cycle;
      break;
    }
    bench.steps(8);
  }
  if (idle == 0) {
    bench.error("link still busy or events outstanding " + std::to_string(bound) + " cycles after the last trigger");
    return;
  }
  for (int i = 0; i < 44; i++) {
    bench.step();
    if (bench.top->link_valid) {
      bench.error("link_valid high with nothing outstanding");
      break;
    }
  }
  std::printf("stress_mix: link idle %llu cycles after the last trigger, bound %llu\n",
              (unsigned long long)(idle - from), (unsigned long long)bound);
}

// EXPECTED COUNTERS
// A counter shows an event whose change edge ends cycle E in every cycle after E, and a clear
// at the edge that ends cycle C wipes every event with E <= C.
struct Counted {
  std::vector<std::pair<uint64_t, uint64_t>> edges;  // earliest and latest change edge
};

std::pair<uint32_t, uint32_t> held_range(const Counted& counted, const std::vector<uint64_t>& clears, uint64_t held) {
  uint64_t last_clear = 0;
  bool cleared = false;
  for (uint64_t c : clears)
    if (c < held) {
      last_clear = std::max(last_clear, c);
      cleared = true;
    }
  uint32_t low = 0, high = 0;
  for (const auto& [first, last] : counted.edges) {
    const bool after_first = !cleared || first > last_clear, after_last = !cleared || last > last_clear;
    if (after_first && last < held) low++;
    if (after_last && first < held) high++;
  }
  return {low, high};
}

void check_reads(Bench& bench, const Stress& stress) {
  const dky::Model& model = bench.model;
  const dky::Params& params = bench.params;
  std::vector<uint64_t> clears;
  for (const dky::ApbWrite& write : model.writes)
    if ((write.address & 0xFFFC) == reg::COUNTER_CLEAR) clears.push_back(write.cycle);

  // L1A decisions change their counter at the end of the second cycle after phase 1
  std::map<uint32_t, Counted> counted;
  const uint32_t by_decision[5] = {0, reg::ACCEPTED, reg::REJECTED_MODE, reg::REJECTED_FULL, reg::REJECTED_SPACING};
  uint32_t misaligned = 0;
  for (size_t n = 0; n < model.crossings.size(); n++) {
    const dky::CrossingInput& in = model.crossings[n];
    if (model.decision[n] != dky::L1A_NONE) {
      const uint64_t edge = in.capture_cycle + 4;
      counted[by_decision[model.decision[n]]].edges.push_back({edge, edge});
    }
    if (model.realign_phase[n] >= 0) {
      counted[review::PHASE_REALIGNS].edges.push_back({in.capture_cycle + 1, in.capture_cycle + 1});
      counted[review::STROBE_PHASE_ERRORS].edges.push_back({in.capture_cycle + 1, in.capture_cycle + 1});
    }
    // ORBIT_LEN and BCID_PRESET stay as set before the first strobe
    if (n > 0 && in.strobe && in.bcr && !in.resync) {
      const int natural = int(model.bcid[n - 1]) + 1 >= stress.orbit ? 0 : int(model.bcid[n - 1]) + 1;
      if (natural != stress.preset) {
        counted[BCR_MISALIGNED].edges.push_back({in.capture_cycle + 2, in.capture_cycle + 2});
        misaligned++;
      }
    }
  }
  for (uint64_t strobe : bench.stray_strobes) counted[review::STROBE_PHASE_ERRORS].edges.push_back({strobe + 1, strobe + 1});
  if (misaligned != model.bcr_misaligned)
    bench.error("test: " + std::to_string(misaligned) + " misaligned BCRs found, the model has " +
                std::to_string(model.bcr_misaligned));

  // A truncation is reported between the decision and the frame's last word
  for (size_t i = 0; i < bench.frames.size() && i < model.events.size(); i++) {
    if (!bench.frames[i].valid || !bench.frames[i].decoded.truncated) continue;
    const uint64_t decision = model.crossings[size_t(model.events[i].trigger)].capture_cycle + 2;
    counted[reg::TRUNCATED_EVENTS].edges.push_back({decision + 1, bench.frames[i].done_cycle + 1});
  }

  int mismatches = 0;
  auto fail = [&](const Read& read, const std::string& expected) {
    if (++mismatches <= 12)
      bench.error("read of " + review::hex(read.address) + " ending in cycle " + std::to_string(read.last) + " gave " +
                  review::hex(read.data) + (read.error ? " with PSLVERR" : "") + ", expected " + expected);
  };
  for (const Read& read : stress.reads) {
    const uint32_t address = read.address;
    const uint64_t held = read.last - 1;
    if (address >= reg::LANE_BASE) {
      const int index = int((address - reg::LANE_BASE) / reg::LANE_STRIDE);
      const uint32_t want = model.hit_count_at(params.slot_of_index(index), read.last - 2);
      if (read.error || read.data != want) fail(read, review::hex(want));
      continue;
    }
    if (address == reg::ST_COUNT || (address >= reg::ST_MISMATCH_0 && address < reg::ST_MISMATCH_0 + 16)) {
      const dky::SelfTestStatus status = model.selftest.status_at(held);
      const uint32_t want = address == reg::ST_COUNT ? status.count_word() : status.mismatch[(address - reg::ST_MISMATCH_0) / 4];
      if (read.error || read.data != want) fail(read, review::hex(want));
      continue;
    }
    switch (address) {
      case reg::BCID:
      case reg::ORBIT:
      case reg::EVENT_COUNT:
      case reg::OUTSTANDING:
      case reg::STATUS:
      case reg::COMMIT: {
        const uint32_t want = model.read_value(address, read.last);
        if (read.error || read.data != want) fail(read, review::hex(want));
        break;
      }
      default: {
        const auto [low, high] = held_range(counted[address], clears, held);
        if (read.error || read.data < low || read.data > high)
          fail(read, low == high ? review::hex(low) : review::hex(low) + " to " + review::hex(high));
        break;
      }
    }
  }
  if (mismatches > 12) bench.error(std::to_string(mismatches) + " register reads differ from the model");

  // Totals against the model
  const std::pair<uint32_t, uint32_t> totals[] = {{reg::ACCEPTED, model.accepted},
                                                  {reg::REJECTED_MODE, model.rejected_mode},
                                                  {reg::REJECTED_FULL, model.rejected_full},
                                                  {reg::REJECTED_SPACING, model.rejected_spacing}};
  for (const auto& [address, total] : totals)
    if (counted[address].edges.size() != total) bench.error("test: decision count of " + review::hex(address) + " differs from the model");
}

// Frames whose status differs from the model, with the SELFTEST changes near them
void report_status(const Bench& bench) {
  const dky::Model& model = bench.model;
  const auto changes = model.selftest.sticky_changes();
  int listed = 0;
  for (size_t i = 0; i < bench.frames.size() && i < model.events.size() && listed < 4; i++) {
    const dky::Frame& frame = bench.frames[i];
    const dky::Event& want = model.events[i];
    if (!frame.valid || (frame.decoded.selftest == want.selftest && frame.decoded.partial == want.partial &&
                         frame.decoded.dropped_before == want.dropped_before))
      continue;
    listed++;
    std::printf("  frame %zu: trigger %lld, H0 in cycle %llu; seen partial %d dropped %d self-test %d, "
                "predicted %d %d %d\n",
                i, (long long)want.trigger, (unsigned long long)model.frame_start[i], int(frame.decoded.partial),
                int(frame.decoded.dropped_before), int(frame.decoded.selftest), int(want.partial),
                int(want.dropped_before), int(want.selftest));
    for (const auto& [cycle, level] : changes)
      if (cycle + 2000 >= model.frame_start[i] && cycle <= model.frame_start[i] + 200)
        std::printf("    SELFTEST to %d from cycle %llu\n", int(level), (unsigned long long)cycle);
  }
  for (const dky::Replay& replay : model.selftest.replays)
    for (int j = 0; j < 4; j++)
      if (replay.shadow[j].mismatch)
        std::printf("  replay at crossing %lld, verdict in cycle %llu: shadow %d differs (hits %04X keeps %04X)\n",
                    (long long)replay.start, (unsigned long long)replay.verdict_cycle, j, replay.shadow[j].hits,
                    replay.shadow[j].keeps);
}

// Commits and BCID-moving commands of the record so far, for a run that stopped early
void report_commits(Bench& bench) {
  dky::Model model = bench.model;
  model.crossings.resize(size_t(bench.captured() + 1));
  model.run();
  for (const dky::Model::Commit& commit : model.commits)
    if (commit.written + 4000 >= bench.cycle)
      std::printf("  commit written in cycle %llu, crossing B %lld, done in cycle %llu\n",
                  (unsigned long long)commit.written, (long long)commit.crossing,
                  (unsigned long long)model.commit_done(commit));
  for (const dky::ApbWrite& write : model.writes)
    if ((write.address & 0xFFFC) == reg::COMMIT && write.cycle + 4000 >= bench.cycle)
      std::printf("  COMMIT write ended in cycle %llu\n", (unsigned long long)write.cycle);
  for (size_t n = 0; n < model.crossings.size(); n++) {
    const dky::CrossingInput& in = model.crossings[n];
    if (in.capture_cycle + 4000 < bench.cycle) continue;
    if (in.strobe && (in.bcr || in.resync))
      std::printf("  crossing %zu in cycle %llu: %s, BCID %u\n", n, (unsigned long long)in.capture_cycle,
                  in.resync ? "RESYNC" : "BCR", model.bcid[n]);
    if (model.realign_phase[n] >= 0)
      std::printf("  crossing %zu in cycle %llu: realigned at phase %d\n", n, (unsigned long long)in.capture_cycle,
                  model.realign_phase[n]);
    if (model.bcid[n] == 0) std::printf("  crossing %zu in cycle %llu: BCID 0\n", n, (unsigned long long)in.capture_cycle);
  }
}

// Sticky bits at the end of the run, none cleared
void check_sticky(Bench& bench, const Stress& stress) {
  const dky::Model& model = bench.model;
  int truncated = 0;
  for (const dky::Frame& frame : bench.frames) truncated += frame.valid && frame.decoded.truncated;
  const bool rejected = model.rejected_mode + model.rejected_full + model.rejected_spacing > 0;
  const bool selftest = model.selftest.status_at(bench.cycle).sticky;
  const uint32_t want = uint32_t(!bench.stray_strobes.empty()) | uint32_t(stress.realigns > 0) << 1 |
                        uint32_t(selftest) << 4 | uint32_t(model.bcr_misaligned > 0) << 6 |
                        uint32_t(truncated > 0) << 7 | uint32_t(rejected) << 8;
  review::expect_register(bench, reg::STICKY, want, "STICKY at the end");
}

}  // namespace

// MIXED STRESS
DKY_TEST(stress_mix) {
  const dky::Params& params = bench.params;
  bench.budget = params.channels > 64 ? 1500000 : 600000;
  Stress stress;
  setup(bench, stress);

  // Pedestals settle before the first trigger
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(100);
  dky::set_mode(bench, dky::MODE_RUN);
  stress.base_rate = 0.02 + 0.08 * bench.random.uniform();
  bench.l1a_rate = stress.base_rate;
  new_ready(bench, stress);
  const int64_t end = bench.captured() + (params.channels > 64 ? 1200 : 2400);
  try {
    while (bench.captured() < end) segment(bench, stress);
  } catch (const dky::Failure&) {
    report_commits(bench);
    throw;
  }

  // Every accepted event leaves, then the lanes stop
  drain(bench, stress);
  for (uint32_t address : COUNTERS) record(bench, stress, address);
  dky::set_mode(bench, dky::MODE_OFF);
  bench.run_crossings(12);

  // Register reads first, because they tell when a difference began
  bench.model.crossings.resize(size_t(bench.captured() + 1));
  bench.model.run();
  check_reads(bench, stress);
  check_sticky(bench, stress);
  const dky::ScoreboardResult result = dky::check_against_model(bench);
  report_status(bench);
  dky::check_lane_values(bench);

  if (bench.frames.size() != bench.model.events.size() || result.frames_checked == 0)
    bench.error("events and frames do not pair one to one");

  const dky::SelfTestStatus status = bench.model.selftest.status_at(bench.cycle);
  std::printf("stress_mix: %d bursts, %d stalls, %d last-word holds, %d realignments, %d commits, %d pauses, "
              "%d counter clears, %d command crossings, %d read batches, %zu reads, %d staged readbacks\n",
              stress.bursts, stress.stalls, stress.hold->held, stress.realigns, stress.commits, stress.pauses,
              stress.clears, stress.commands, stress.batches, stress.reads.size(), stress.staged_checked);
  std::printf("stress_mix: accepted %u, rejected %u/%u/%u, misaligned BCRs %u, %zu replays (checked %u, "
              "suppressed %u), %d truncated, %d partial\n",
              bench.model.accepted, bench.model.rejected_mode, bench.model.rejected_full, bench.model.rejected_spacing,
              bench.model.bcr_misaligned, bench.model.selftest.replays.size(), status.checked, status.suppressed,
              result.truncated, result.partial);
}
