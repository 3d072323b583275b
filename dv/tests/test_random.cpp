// Random configurations and traffic, every frame, counter and readback checked against the model.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <vector>

#include "Vdky_top.h"
#include "review_util.h"

namespace {

using dky::Bench;
namespace reg = dky::reg;
namespace review = dky::review;

// COEFFICIENT SETS
// The pass, short and long sets of the specification, with their white-noise gain
struct Coefficients {
  uint32_t a, b, g;
  double noise_gain;
};
constexpr Coefficients SETS[3] = {{0, 0, 0x400, 1.00}, {57344, 32768, 4096, 4.36}, {61440, 32768, 8192, 8.96}};

double seed_probability(const dky::Params& params, double kept) {
  return 1.0 - std::pow(1.0 - kept, 1.0 / (3.0 * (1 + params.neighbors)));
}

// DRAWN SETTINGS
struct ChannelDraw {
  int set = 0;
  bool mask = false, noise_mode = false, tp_enable = true;
  int thr_counts = 20, thr_mult = 0x50;
  uint8_t map[8] = {0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF};
};

struct RunState {
  std::vector<ChannelDraw> channel;  // by channel index, physics then shadow 0..3
  int latency = 0, max_latency = 0;
  bool commands = false;              // random BCR and RESYNC, never with BCR at orbit wrap
  dky::ReadyPattern ready = dky::READY_ALWAYS;
  double l1a_rate = 0;
  int commits = 0, pauses = 0, bursts = 0, stalls = 0;
};

ChannelDraw& draw_of(const dky::Params& params, RunState& state, int index) {
  return state.channel[size_t(index < 128 ? index : params.channels + index - 128)];
}

std::vector<int> all_indices(const dky::Params& params) {
  std::vector<int> indices;
  for (int c = 0; c < params.channels; c++) indices.push_back(c);
  for (int j = 0; j < 4; j++) indices.push_back(128 + j);
  return indices;
}

// Any byte that the map takes: physics channels of every lane, edge bits, shadow channels,
// and entries that name nothing (absent channels, 132 to 0xDF, 0xF0 to 0xFF)
uint8_t random_entry(Bench& bench) {
  const int channels = bench.params.channels;
  const double pick = bench.random.uniform();
  if (pick < 0.6) return uint8_t(bench.random.range(0, channels - 1));
  if (pick < 0.75) return uint8_t(bench.random.range(0xE0, 0xEF));
  if (pick < 0.80) return uint8_t(bench.random.range(128, 131));
  if (pick < 0.90) return 0xFF;
  const int nothing[3] = {bench.random.range(132, 0xDF), bench.random.range(0xF0, 0xFE),
                          channels < 128 ? bench.random.range(channels, 127) : 0xFF};
  return uint8_t(nothing[bench.random.range(0, 2)]);
}

// Tower map of the bench, or random entries; 4 entries or the build's 8
void draw_map(Bench& bench, int index, ChannelDraw& draw) {
  const int used = bench.params.neighbors == 8 && bench.random.chance(0.5) ? 8 : 4;
  const bool tower = index < 128 && bench.random.chance(0.5);
  for (int i = 0; i < 8; i++) {
    if (tower) draw.map[i] = i < used ? bench.map.entries[size_t(index)][size_t(i)] : 0xFF;
    else draw.map[i] = i < used ? random_entry(bench) : 0xFF;
  }
}

void draw_threshold(Bench& bench, ChannelDraw& draw) {
  draw.noise_mode = bench.random.chance(0.3);
  draw.thr_mult = bench.random.range(0x30, 0xC0);
  const double noise = 1.2 * SETS[draw.set].noise_gain;
  draw.thr_counts = bench.random.chance(0.1) ? bench.random.range(1, 4095)
                                             : std::min(4095, int(std::lround(noise * bench.random.range(4, 12))));
}

uint32_t channel_control(const ChannelDraw& draw) {
  return uint32_t(draw.mask) | uint32_t(draw.noise_mode) << 1 | uint32_t(draw.tp_enable) << 2;
}

// Trigger primitives on, with a drawn shift and threshold
void write_trigger_primitives(Bench& bench, bool enable) {
  const uint32_t shift = uint32_t(bench.random.range(0, 7));
  const uint32_t threshold = bench.random.chance(0.2) ? uint32_t(bench.random.range(0, 4095)) : uint32_t(bench.random.range(0, 40));
  bench.write(reg::TP_CTRL, uint32_t(enable) | shift << 4);
  bench.write(reg::TP_THRESHOLD, threshold);
  std::printf(" trigger primitives %d shift %u threshold %u", int(enable), shift, threshold);
}

// Registers at their reset value are left alone at the start, to save bus time
void write_channel(Bench& bench, int index, const ChannelDraw& draw, bool all = true) {
  const Coefficients& set = SETS[draw.set];
  uint32_t words[2] = {0, 0};
  for (int i = 0; i < 8; i++) words[i / 4] |= uint32_t(draw.map[i]) << (8 * (i % 4));
  const std::pair<uint32_t, uint32_t> values[] = {
      {reg::CH_CTRL, channel_control(draw)},
      {reg::CH_THRESHOLD, uint32_t(draw.thr_counts) | uint32_t(draw.thr_mult) << 16},
      {reg::CH_COEF_A, set.a},
      {reg::CH_COEF_B, set.b},
      {reg::CH_COEF_G, set.g},
      {reg::CH_NEIGHBORS_0, words[0]},
      {reg::CH_NEIGHBORS_1, words[1]},
  };
  for (const auto& [offset, value] : values) {
    const uint32_t address = reg::channel(index, offset);
    const dky::RegInfo info = dky::reg_info(bench.params, address);
    if (info.access == dky::REG_NONE || (!all && value == info.reset)) continue;
    bench.write(address, value);
  }
}

// Edge selects from the tower map, or random bytes with channels past the build included
uint32_t edge_word(Bench& bench, bool left, int word) {
  if (bench.random.chance(0.5)) return bench.map.edge_word(left, word);
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) value |= uint32_t(bench.random.range(0, 255)) << (8 * i);
  return value;
}

uint32_t window_value(Bench& bench) {
  return uint32_t(bench.random.range(0, 7)) | uint32_t(bench.random.range(0, 7)) << 4 |
         uint32_t(bench.random.chance(0.15)) << 8;
}

int latency_value(Bench& bench) {
  const int depth = bench.params.latency_depth;
  const double pick = bench.random.uniform();
  if (pick < 0.1) return bench.random.range(0, 20);  // clamped to 16
  if (pick < 0.2) return bench.random.range(depth - 24, std::min(depth + 24, 1023));
  return bench.random.range(16, 80);
}

void set_latency(Bench& bench, RunState& state, int value) {
  bench.write(reg::LATENCY, uint32_t(value));
  state.latency = value;
  state.max_latency = std::max(state.max_latency, std::clamp(value, 16, bench.params.latency_depth));
}

// CHANGES COMMITTED WHILE RUNNING
void random_commit(Bench& bench, RunState& state) {
  const dky::Params& params = bench.params;
  const auto indices = all_indices(params);
  auto some = [&](int most) {
    std::vector<int> picked;
    const int count = bench.random.range(1, most);
    for (int i = 0; i < count; i++) picked.push_back(indices[size_t(bench.random.range(0, int(indices.size()) - 1))]);
    return picked;
  };
  const int changes = bench.random.range(1, 3);
  std::printf("random_config: commit %d at crossing %lld:", state.commits, (long long)bench.captured());
  for (int change = 0; change < changes; change++) {
    const int kind = bench.random.range(0, 10);
    std::printf(" %d", kind);
    switch (kind) {
      case 0:
        bench.write(reg::WINDOW, window_value(bench));
        break;
      case 1:
        bench.write(reg::HIT_OPTIONS, uint32_t(bench.random.chance(0.5)) | uint32_t(bench.random.range(0, 3)) << 4);
        break;
      case 2:
        for (int index : some(16)) {
          ChannelDraw& draw = draw_of(params, state, index);
          draw_threshold(bench, draw);
          write_channel(bench, index, draw);
        }
        break;
      case 3: {
        // A whole lane, or single channels, masked or unmasked
        std::vector<int> picked = bench.random.chance(0.5) ? review::lane_slots(params, bench.random.range(0, params.lanes() - 1)) : some(8);
        const bool mask = bench.random.chance(0.5);
        for (int index : picked) {
          ChannelDraw& draw = draw_of(params, state, index);
          draw.mask = mask;
          bench.write(reg::channel(index, reg::CH_CTRL), channel_control(draw));
        }
        break;
      }
      case 4:
        for (int index : some(16)) {
          ChannelDraw& draw = draw_of(params, state, index);
          draw_map(bench, index, draw);
          write_channel(bench, index, draw);
        }
        break;
      case 5:
        bench.write(reg::TRIGGER, uint32_t(bench.random.range(0, 6)));
        if (bench.random.chance(0.3)) {
          set_latency(bench, state, latency_value(bench));
          std::printf(" latency %d", state.latency);
        }
        break;
      case 6:
        for (int index : some(16)) {
          ChannelDraw& draw = draw_of(params, state, index);
          draw.set = bench.random.range(0, 2);
          write_channel(bench, index, draw);
        }
        break;
      case 7:
        bench.write(reg::PEDESTAL, uint32_t(bench.random.range(0, 15)) | uint32_t(bench.random.chance(0.5) ? 0 : bench.random.range(1, 7)) << 4);
        bench.write(reg::NOISE_DEFAULT, uint32_t(bench.random.range(256, 4096)));
        break;
      case 8:
        bench.write(reg::SAT_LEVEL, bench.random.chance(0.5) ? 16383 : uint32_t(bench.random.range(1500, 16000)));
        bench.write(reg::PILEUP, uint32_t(bench.random.range(200, 3000)) | uint32_t(bench.random.range(0, 15)) << 16);
        break;
      case 10:
        // Now and then switched off, so that B keeps the old ENABLE and B + 1 takes the new
        write_trigger_primitives(bench, bench.random.chance(0.8));
        for (int index : some(8)) {
          ChannelDraw& draw = draw_of(params, state, index);
          draw.tp_enable = !draw.tp_enable;
          bench.write(reg::channel(index, reg::CH_CTRL), channel_control(draw));
        }
        break;
      default:
        bench.write(reg::EDGE_LEFT_0, edge_word(bench, true, 0));
        bench.write(reg::EDGE_RIGHT_0 + 4, edge_word(bench, false, 1));
        bench.write(reg::CAL, uint32_t(bench.random.range(0, 20)) | uint32_t(bench.random.range(0, 15)) << 8);
        break;
    }
  }
  std::printf("\n");
  bench.commit();
  state.commits++;
}

// OPTIMAL FILTER
// Drawn from a generator of its own (Bench::of_random_seed), so that a seed without OF keeps the
// stimulus that it had before the filter existed
struct OfState {
  bool on = false, enabled = false, records_only = false;
  int changes = 0;
};

// A new table with the filter idle, RECORDS_ONLY toggled by a commit with events in flight, or
// the filter switched off
void of_change(Bench& bench, dky::Random& random, OfState& of, int window) {
  const int kind = of.enabled ? random.range(0, 2) : 0;
  std::printf("random_config: OF change %d at crossing %lld\n", kind, (long long)bench.captured());
  if (kind == 0) {
    of.records_only = random.chance(0.3);
    bench.of_program(dky::random_of_table(random, bench.params, window), true, of.records_only);
    of.enabled = true;
  } else if (kind == 1) {
    of.records_only = !of.records_only;
    bench.of_control(true, of.records_only);
  } else {
    bench.of_control(false, of.records_only);
    of.enabled = false;
  }
  of.changes++;
}

// TRAFFIC SEGMENTS
void random_ready(Bench& bench, RunState& state) {
  const dky::ReadyPattern patterns[3] = {dky::READY_ALWAYS, dky::READY_EIGHT_OF_ELEVEN, dky::READY_RANDOM};
  state.ready = patterns[bench.random.range(0, 2)];
  bench.ready_pattern = state.ready;
  bench.ready_probability = 0.3 + 0.6 * bench.random.uniform();
}

void segment(Bench& bench, RunState& state) {
  const int64_t next = review::next_crossing(bench);
  const int kind = bench.random.range(0, 7);
  std::printf("random_config: segment %d from crossing %lld, cycle %llu\n", kind, (long long)next,
              (unsigned long long)bench.cycle);
  switch (kind) {
    case 0:
    case 1:
      // Poisson triggers up to 1 MHz, and a new ready pattern
      state.l1a_rate = bench.random.uniform() / 40;
      bench.l1a_rate = state.l1a_rate;
      random_ready(bench, state);
      bench.run_crossings(bench.random.range(20, 60));
      break;
    case 2: {
      // Burst, spacing 1 to 3 crossings, past the queue depth at times
      const int count = bench.random.range(2, 24);
      int64_t crossing = next + 1;
      for (int i = 0; i < count; i++) {
        review::l1a_at(bench, crossing);
        crossing += bench.random.range(1, 3);
      }
      state.bursts++;
      bench.run_crossings(crossing - next + 4);
      break;
    }
    case 3:
      random_commit(bench, state);
      break;
    case 4: {
      // Pause in PEDESTAL, or OFF, with events in flight
      const int mode = bench.random.chance(0.25) ? dky::MODE_OFF : dky::MODE_PEDESTAL;
      const int length = bench.random.range(2, 40);
      std::printf("random_config: mode %d for %d crossings\n", mode, length);
      dky::set_mode(bench, mode);
      bench.run_crossings(length);
      dky::set_mode(bench, dky::MODE_RUN);
      state.pauses++;
      bench.run_crossings(bench.random.range(5, 30));
      break;
    }
    case 5:
      // Link held not ready
      bench.ready_pattern = dky::READY_STALLED;
      bench.steps(uint64_t(bench.random.range(20, 400)));
      bench.ready_pattern = state.ready;
      state.stalls++;
      bench.run_crossings(bench.random.range(5, 20));
      break;
    default: {
      // Fast commands; BCR and RESYNC only when the bench sends no BCR at orbit wrap
      dky::CrossingInput& input = bench.scripted[next + 1];
      input.ecr = bench.random.chance(0.3);
      input.cal = bench.random.chance(0.5);
      input.bcr = state.commands && bench.random.chance(0.3);
      input.resync = state.commands && bench.random.chance(0.1);
      input.l1a = bench.random.chance(0.3);
      bench.run_crossings(bench.random.range(10, 40));
      break;
    }
  }
}

}  // namespace

// RANDOM CONFIGURATION AND TRAFFIC
DKY_TEST(random_config) {
  const dky::Params& params = bench.params;
  bench.budget = 4000000;
  RunState state;
  bench.reset();

  // Global settings, committed before the first strobe
  const int orbit = bench.random.range(40, 250);
  bench.orbit_length = orbit;
  state.commands = bench.random.chance(0.5);
  bench.bcr_at_orbit_wrap = !state.commands && bench.random.chance(0.5);
  bench.write(reg::ORBIT_LEN, uint32_t(orbit));
  if (state.commands) bench.write(reg::BCID_PRESET, uint32_t(bench.random.range(0, orbit - 1)));
  set_latency(bench, state, latency_value(bench));
  const uint32_t window = window_value(bench);
  bench.write(reg::WINDOW, window);
  bench.write(reg::TRIGGER, uint32_t(bench.random.range(0, 6)));
  bench.write(reg::CAL, uint32_t(bench.random.range(0, 20)) | uint32_t(bench.random.range(0, 15)) << 8);
  bench.write(reg::SAT_LEVEL, bench.random.chance(0.7) ? 16383 : uint32_t(bench.random.range(1500, 16000)));
  bench.write(reg::PILEUP, uint32_t(bench.random.range(200, 3000)) | uint32_t(bench.random.range(0, 15)) << 16);
  const uint32_t hit_options = uint32_t(bench.random.chance(0.5)) | uint32_t(bench.random.range(0, 3)) << 4;
  bench.write(reg::HIT_OPTIONS, hit_options);
  const uint32_t pedestal = uint32_t(bench.random.range(0, 15)) | uint32_t(bench.random.chance(0.6) ? 0 : bench.random.range(1, 7)) << 4;
  bench.write(reg::PEDESTAL, pedestal);
  bench.write(reg::NOISE_DEFAULT, uint32_t(bench.random.range(256, 4096)));
  for (int word = 0; word < 2; word++) {
    bench.write(reg::EDGE_LEFT_0 + 4 * uint32_t(word), edge_word(bench, true, word));
    bench.write(reg::EDGE_RIGHT_0 + 4 * uint32_t(word), edge_word(bench, false, word));
  }

  // Channels: filter set, threshold, mask, map; whole lanes masked at times
  const int common_set = bench.random.range(0, 2);
  const auto indices = all_indices(params);
  state.channel.assign(indices.size(), ChannelDraw());
  int masked_lane = bench.random.chance(0.3) ? bench.random.range(0, params.lanes() - 1) : -1;
  const auto lane_indices = masked_lane >= 0 ? review::lane_slots(params, masked_lane) : std::vector<int>();
  for (int index : indices) {
    ChannelDraw& draw = draw_of(params, state, index);
    draw.set = bench.random.chance(0.8) ? common_set : bench.random.range(0, 2);
    draw.mask = bench.random.chance(0.05) ||
                std::find(lane_indices.begin(), lane_indices.end(), index) != lane_indices.end();
    draw.tp_enable = !bench.random.chance(0.1);
    draw_threshold(bench, draw);
    draw_map(bench, index, draw);
    write_channel(bench, index, draw, false);
  }
  std::printf("random_config:");
  write_trigger_primitives(bench, true);
  std::printf("\n");

  // Optimal filter in about half of the seeds, written while unlocked and idle
  dky::Random of_random(bench.of_random_seed());
  OfState of;
  of.on = of_random.chance(0.5);
  if (of.on) {
    of.enabled = true;
    of.records_only = of_random.chance(0.4);
    const dky::OfTable table = dky::random_of_table(of_random, params, int(window & 7) + 1);
    bench.of_write_table(table);
    bench.write(reg::OF_CTRL, 1u | uint32_t(of.records_only) << 1);
    std::printf("random_config: OF records only %d time min %d sets %04X %04X %04X %04X\n", int(of.records_only),
                table.time_min, uint16_t(table.a[0][0]), uint16_t(table.a[1][0]), uint16_t(table.b[2][0]),
                uint16_t(table.b[3][7]));
  }
  bench.commit();

  // Traffic: occupancy 0 to 40%, pile-up, adjacent chips, ready pattern
  const double occupancy = 0.4 * bench.random.uniform();
  bench.adc.seed_probability = seed_probability(params, occupancy);
  bench.adc.seed_low = bench.random.range(10, 40);
  bench.adc.seed_high = bench.adc.seed_low + bench.random.range(20, 160);
  bench.adc.share = 0.05 + 0.15 * bench.random.uniform();
  bench.adc.pileup_probability = bench.random.chance(0.5) ? 0.002 * bench.random.uniform() : 0;
  bench.edge_probability = 0.05 * bench.random.uniform();
  bench.left_offset = bench.random.range(-4, 4);
  bench.right_offset = bench.random.range(-4, 4);
  random_ready(bench, state);
  std::printf("random_config: orbit %d latency %d window 0x%03X hit options 0x%02X pedestal 0x%02X set %d "
              "masked lane %d occupancy %.3f commands %d BCR at wrap %d\n",
              orbit, state.latency, window, hit_options, pedestal, common_set, masked_lane, occupancy,
              int(state.commands), int(bench.bcr_at_orbit_wrap));

  // Pedestal start, then running with random segments
  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);
  bench.run_crossings(bench.random.range(20, 80));
  dky::set_mode(bench, dky::MODE_RUN);
  state.l1a_rate = bench.random.uniform() / 40;
  bench.l1a_rate = state.l1a_rate;
  const int64_t traffic = params.channels > 64 ? 150 : 600;
  const int64_t end = bench.captured() + std::clamp(state.latency, 16, params.latency_depth) + traffic;
  while (bench.captured() < end) {
    if (of.on && of_random.chance(0.06)) of_change(bench, of_random, of, int(window & 7) + 1);
    segment(bench, state);
  }

  bench.ready_pattern = dky::READY_EIGHT_OF_ELEVEN;
  dky::drain_and_stop(bench, state.max_latency);
  const dky::ScoreboardResult result = dky::check_against_model(bench);
  dky::check_counters(bench);
  dky::check_readback(bench);
  std::printf("random_config: %d commits, %d pauses, %d bursts, %d stalls; accepted %u, rejected %u/%u/%u\n",
              state.commits, state.pauses, state.bursts, state.stalls, bench.model.accepted,
              bench.model.rejected_mode, bench.model.rejected_full, bench.model.rejected_spacing);
  if (result.frames_checked == 0 && bench.model.accepted > 0) bench.error("no frame was checked");
  bench.check_trigger_primitives();
  std::printf("random_config: %llu trigger-primitive frames checked\n", (unsigned long long)bench.tp_frames_checked());
  if (bench.tp_frames_checked() == 0) bench.error("no trigger-primitive frame was checked");
  if (of.on) {
    int with_records = 0, records = 0, timed = 0, only = 0;
    for (const dky::Event& event : bench.model.events) {
      with_records += event.of_enable;
      only += event.records_only;
      if (!event.of_enable) continue;
      for (const dky::ShippedChannel& ch : event.shipped) {
        records++;
        timed += !(ch.record >> 1 & 1);
      }
    }
    std::printf("random_config: %d OF changes, %d frames with OF, %d of them records-only, %d records, %d with a time\n",
                of.changes, with_records, only, records, timed);
  }
}
