// The C register header against the register map of the reference model.
#include <cstdio>
#include <string>
#include <vector>

#include "../../sw/dky_regs.h"
#include "tests.h"

namespace reg = dky::reg;

// GLOBAL ADDRESSES
static_assert(DKY_ID == reg::ID && DKY_BUILD == reg::BUILD, "ID, BUILD");
static_assert(DKY_RUN_MODE == reg::RUN_MODE && DKY_COMMIT == reg::COMMIT, "RUN_MODE, COMMIT");
static_assert(DKY_STATUS == reg::STATUS && DKY_STICKY == reg::STICKY, "STATUS, STICKY");
static_assert(DKY_COUNTER_CLEAR == reg::COUNTER_CLEAR, "COUNTER_CLEAR");
static_assert(DKY_ORBIT_LEN == reg::ORBIT_LEN && DKY_BCID_PRESET == reg::BCID_PRESET, "ORBIT_LEN, BCID_PRESET");
static_assert(DKY_LATENCY == reg::LATENCY && DKY_WINDOW == reg::WINDOW, "LATENCY, WINDOW");
static_assert(DKY_TRIGGER == reg::TRIGGER && DKY_CAL == reg::CAL, "TRIGGER, CAL");
static_assert(DKY_SAT_LEVEL == reg::SAT_LEVEL && DKY_PILEUP == reg::PILEUP, "SAT_LEVEL, PILEUP");
static_assert(DKY_HIT_OPTIONS == reg::HIT_OPTIONS && DKY_PEDESTAL == reg::PEDESTAL, "HIT_OPTIONS, PEDESTAL");
static_assert(DKY_NOISE_DEFAULT == reg::NOISE_DEFAULT, "NOISE_DEFAULT");
static_assert(DKY_SHADOW_BASELINE == reg::SHADOW_BASELINE, "SHADOW_BASELINE");
static_assert(DKY_EDGE_LEFT_0 == reg::EDGE_LEFT_0 && DKY_EDGE_LEFT_1 == reg::EDGE_LEFT_0 + 4, "EDGE_LEFT");
static_assert(DKY_EDGE_RIGHT_0 == reg::EDGE_RIGHT_0 && DKY_EDGE_RIGHT_1 == reg::EDGE_RIGHT_0 + 4, "EDGE_RIGHT");

// OPTIMAL-FILTER ADDRESSES
static_assert(DKY_OF_CTRL == reg::OF_CTRL && DKY_OF_TIME_MIN == reg::OF_TIME_MIN, "OF_CTRL, OF_TIME_MIN");
static_assert(DKY_OF_SETS == 4 && DKY_OF_TAPS == 8, "OF sets and taps");
static_assert(DKY_OF_COEF_A(0, 0) == reg::of_coef_a(0, 0) && DKY_OF_COEF_A(0, 0) == 0x0500, "OF_COEF a first");
static_assert(DKY_OF_COEF_B(0, 0) == reg::of_coef_b(0, 0) && DKY_OF_COEF_B(0, 0) == 0x0520, "OF_COEF b first");
static_assert(DKY_OF_COEF_A(2, 5) == reg::of_coef_a(2, 5) && DKY_OF_COEF_A(3, 7) == 0x05DC, "OF_COEF a");
static_assert(DKY_OF_COEF_B(1, 6) == reg::of_coef_b(1, 6) && DKY_OF_COEF_B(3, 7) == 0x05FC, "OF_COEF b last");
static_assert(DKY_OF_SET(0) == reg::of_set(0) && DKY_OF_SET(7) == 0x061C, "OF_SET_k");
static_assert(DKY_OF_SET_WORDS(128) == 8 && DKY_OF_SET_WORDS(100) == 7 && DKY_OF_SET_WORDS(32) == 2, "OF_SET words");
static_assert(DKY_OF_SET_OF_CHANNEL(99) == 0x0618 && DKY_OF_SET_OF_CHANNEL(16) == 0x0604, "OF_SET of a channel");
static_assert(DKY_OF_SET_SHIFT(17) == 2 && DKY_OF_SET_MASK(15) == 0xC0000000u, "OF_SET field");
static_assert(DKY_OF_COEF_ONE == 0x1000, "S3.12 one");

// SELF-TEST ADDRESSES
static_assert(DKY_ST_CTRL == reg::ST_CTRL && DKY_ST_COUNT == reg::ST_COUNT, "ST_CTRL, ST_COUNT");
static_assert(DKY_ST_PED_LOW == reg::ST_PED_LOW && DKY_ST_PED_HIGH == reg::ST_PED_HIGH, "ST_PED");
static_assert(DKY_ST_EXPECT(0) == reg::ST_EXPECT_0 && DKY_ST_EXPECT(3) == reg::ST_EXPECT_0 + 12, "ST_EXPECT");
static_assert(DKY_ST_MISMATCH(0) == reg::ST_MISMATCH_0 && DKY_ST_MISMATCH(3) == reg::ST_MISMATCH_0 + 12,
              "ST_MISMATCH");
static_assert(DKY_ST_SHAPE(0, 0) == reg::ST_SHAPE && DKY_ST_SHAPE(3, 15) == reg::ST_SHAPE + 0xFC, "ST_SHAPE");

// COUNTERS AND READBACK
// The model names only the counters it predicts, so the others follow in register map order
static_assert(DKY_ACCEPTED == reg::ACCEPTED && DKY_REJECTED_MODE == reg::REJECTED_MODE, "ACCEPTED");
static_assert(DKY_REJECTED_FULL == reg::REJECTED_FULL && DKY_REJECTED_SPACING == reg::REJECTED_SPACING,
              "REJECTED");
static_assert(DKY_TRUNCATED_EVENTS == reg::TRUNCATED_EVENTS, "TRUNCATED_EVENTS");
static_assert(DKY_LB_CORRECTED == reg::TRUNCATED_EVENTS + 0x04 && DKY_LB_UNCORRECTABLE == reg::TRUNCATED_EVENTS + 0x08,
              "LB counters");
static_assert(DKY_DR_CORRECTED == reg::TRUNCATED_EVENTS + 0x0C && DKY_DR_UNCORRECTABLE == reg::TRUNCATED_EVENTS + 0x10,
              "DR counters");
static_assert(DKY_TMR_CORRECTED == reg::TRUNCATED_EVENTS + 0x14, "TMR_CORRECTED");
static_assert(DKY_STROBE_PHASE_ERRORS == reg::TRUNCATED_EVENTS + 0x18, "STROBE_PHASE_ERRORS");
static_assert(DKY_PHASE_REALIGNS == reg::TRUNCATED_EVENTS + 0x1C, "PHASE_REALIGNS");
static_assert(DKY_BCR_MISALIGNED == reg::TRUNCATED_EVENTS + 0x20 && DKY_BCR_MISALIGNED + 4 == reg::DR_HIGH_WATER,
              "BCR_MISALIGNED");
static_assert(DKY_COUNTER_FIRST == reg::ACCEPTED && DKY_COUNTER_LAST == 0x0130u, "counter block");
static_assert(DKY_DR_HIGH_WATER == reg::DR_HIGH_WATER && DKY_BCID == reg::BCID, "DR_HIGH_WATER, BCID");
static_assert(DKY_ORBIT == reg::ORBIT && DKY_EVENT_COUNT == reg::EVENT_COUNT, "ORBIT, EVENT_COUNT");
static_assert(DKY_OUTSTANDING == reg::OUTSTANDING, "OUTSTANDING");

// PER-CHANNEL ADDRESSES
constexpr uint32_t channel_address(uint32_t index, uint32_t offset) {
  return reg::CH_BASE + reg::CH_STRIDE * index + offset;
}
constexpr uint32_t lane_address(uint32_t index, uint32_t offset) {
  return reg::LANE_BASE + reg::LANE_STRIDE * index + offset;
}

static_assert(DKY_SHADOW_CHANNEL(0) == 128 && DKY_SHADOW_CHANNEL(3) == 131, "shadow channel index");
static_assert(DKY_CH_CTRL(0) == channel_address(0, reg::CH_CTRL), "CH_CTRL");
static_assert(DKY_CH_THRESHOLD(5) == channel_address(5, reg::CH_THRESHOLD), "CH_THRESHOLD");
static_assert(DKY_CH_COEF_A(127) == channel_address(127, reg::CH_COEF_A), "CH_COEF_A");
static_assert(DKY_CH_COEF_B(128) == channel_address(128, reg::CH_COEF_B), "CH_COEF_B");
static_assert(DKY_CH_COEF_G(131) == channel_address(131, reg::CH_COEF_G), "CH_COEF_G");
static_assert(DKY_CH_NEIGHBORS_0(DKY_SHADOW_CHANNEL(2)) == channel_address(130, reg::CH_NEIGHBORS_0),
              "CH_NEIGHBORS_0");
static_assert(DKY_CH_NEIGHBORS_1(31) == channel_address(31, reg::CH_NEIGHBORS_1), "CH_NEIGHBORS_1");
static_assert(DKY_CH_PEDESTAL(0) == lane_address(0, reg::CH_PEDESTAL), "CH_PEDESTAL");
static_assert(DKY_CH_NOISE(99) == lane_address(99, reg::CH_NOISE), "CH_NOISE");
static_assert(DKY_CH_HIT_COUNT(128) == lane_address(128, reg::CH_HIT_COUNT), "CH_HIT_COUNT");
static_assert(DKY_CH_STATUS(131) == lane_address(131, reg::CH_STATUS), "CH_STATUS");

// PER-CHANNEL RESET VALUES
constexpr dky::ChannelConfig channel_reset{};
constexpr uint32_t field(uint32_t value, uint32_t mask, int shift) { return (value & mask) >> shift; }

static_assert(field(DKY_CH_CTRL_RESET, DKY_CH_CTRL_MASK_MASK, DKY_CH_CTRL_MASK_SHIFT) == channel_reset.mask, "MASK");
static_assert(field(DKY_CH_CTRL_RESET, DKY_CH_CTRL_THR_NOISE_MODE_MASK, DKY_CH_CTRL_THR_NOISE_MODE_SHIFT) ==
                  channel_reset.noise_mode, "THR_NOISE_MODE");
static_assert(field(DKY_CH_THRESHOLD_RESET, DKY_CH_THRESHOLD_COUNTS_MASK, DKY_CH_THRESHOLD_COUNTS_SHIFT) ==
                  uint32_t(channel_reset.thr_counts), "THR_COUNTS");
static_assert(field(DKY_CH_THRESHOLD_RESET, DKY_CH_THRESHOLD_MULT_MASK, DKY_CH_THRESHOLD_MULT_SHIFT) ==
                  uint32_t(channel_reset.thr_mult), "THR_MULT");
static_assert(DKY_CH_COEF_A_RESET == uint32_t(channel_reset.coef_a), "a");
static_assert(DKY_CH_COEF_B_RESET == uint32_t(channel_reset.coef_b), "b");
static_assert(DKY_CH_COEF_G_RESET == uint32_t(channel_reset.coef_g), "g");
static_assert(field(DKY_CH_NEIGHBORS_RESET, 0xFFu << DKY_CH_NEIGHBOR_SHIFT(5), DKY_CH_NEIGHBOR_SHIFT(5)) ==
                  channel_reset.neighbors[5], "map entry");
static_assert(DKY_CH_NEIGHBOR_NONE == channel_reset.neighbors[0], "empty map entry");

// BUILD FIELDS
constexpr dky::Params default_build{};
static_assert(field(uint32_t(default_build.channels) << DKY_BUILD_NUM_CHANNELS_SHIFT, DKY_BUILD_NUM_CHANNELS_MASK,
                    DKY_BUILD_NUM_CHANNELS_SHIFT) == uint32_t(default_build.channels), "NUM_CHANNELS");
static_assert(field(uint32_t(default_build.latency_depth) << DKY_BUILD_LATENCY_DEPTH_SHIFT,
                    DKY_BUILD_LATENCY_DEPTH_MASK, DKY_BUILD_LATENCY_DEPTH_SHIFT) ==
                  uint32_t(default_build.latency_depth), "LATENCY_DEPTH");

// FIELDS SEEN BY SOFTWARE
static_assert(DKY_STICKY_ALARM_MASK == (DKY_STICKY_LB_UNCORRECTABLE | DKY_STICKY_DR_UNCORRECTABLE |
                                        DKY_STICKY_SELFTEST), "alarm bits");
static_assert(DKY_RUN_MODE_OFF == dky::MODE_OFF && DKY_RUN_MODE_PEDESTAL == dky::MODE_PEDESTAL &&
                  DKY_RUN_MODE_RUN == dky::MODE_RUN, "run modes");

namespace {

using dky::Bench;
using dky::RegAccess;

struct HeaderRegister {
  uint32_t address;
  RegAccess access;
  bool staged;
  uint32_t mask, reset;
  bool direct = false;
};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

std::vector<HeaderRegister> header_registers(const dky::Params& params) {
  const uint32_t build =
      (uint32_t(params.channels) << DKY_BUILD_NUM_CHANNELS_SHIFT & DKY_BUILD_NUM_CHANNELS_MASK) |
      (uint32_t(params.neighbors) << DKY_BUILD_NUM_NEIGHBORS_SHIFT & DKY_BUILD_NUM_NEIGHBORS_MASK) |
      (uint32_t(params.lanes()) << DKY_BUILD_NUM_LANES_SHIFT & DKY_BUILD_NUM_LANES_MASK) |
      (uint32_t(params.latency_depth) << DKY_BUILD_LATENCY_DEPTH_SHIFT & DKY_BUILD_LATENCY_DEPTH_MASK);
  const uint32_t edge_entry = DKY_EDGE_ENTRY_ENABLE | DKY_EDGE_ENTRY_CHANNEL_MASK;
  uint32_t edge_mask = 0;
  for (int i = 0; i < 4; i++) edge_mask |= edge_entry << DKY_EDGE_ENTRY_SHIFT(i);
  uint32_t shape_select = 0;
  for (int j = 0; j < 4; j++) shape_select |= DKY_ST_CTRL_SHAPE_MASK(j);

  const RegAccess RO = dky::REG_RO, RW = dky::REG_RW;
  std::vector<HeaderRegister> list = {
      {DKY_ID, RO, false, 0xFFFFFFFFu, DKY_ID_VALUE},
      {DKY_BUILD, RO, false,
       DKY_BUILD_NUM_CHANNELS_MASK | DKY_BUILD_NUM_NEIGHBORS_MASK | DKY_BUILD_NUM_LANES_MASK |
           DKY_BUILD_LATENCY_DEPTH_MASK,
       build},
      {DKY_RUN_MODE, RW, false, DKY_RUN_MODE_MASK, DKY_RUN_MODE_RESET << DKY_RUN_MODE_SHIFT},
      {DKY_COMMIT, RW, false, DKY_COMMIT_REQUEST | DKY_COMMIT_PENDING, 0},
      {DKY_STATUS, RO, false,
       DKY_STATUS_LOCKED | DKY_STATUS_COMMIT_PENDING | DKY_STATUS_BACK_END_ACTIVE | DKY_STATUS_ALARM |
           DKY_STATUS_OUTSTANDING_MASK | DKY_STATUS_OF_BUSY,
       0},
      {DKY_STICKY, dky::REG_W1C, false, DKY_STICKY_MASK, 0},
      {DKY_COUNTER_CLEAR, dky::REG_WO, false, 0, 0},
      {DKY_ORBIT_LEN, RW, true, DKY_ORBIT_LEN_MASK, DKY_ORBIT_LEN_RESET << DKY_ORBIT_LEN_SHIFT},
      {DKY_BCID_PRESET, RW, true, DKY_BCID_PRESET_MASK, DKY_BCID_PRESET_RESET << DKY_BCID_PRESET_SHIFT},
      {DKY_LATENCY, RW, true, DKY_LATENCY_MASK, uint32_t(params.latency_depth) << DKY_LATENCY_SHIFT},
      {DKY_WINDOW, RW, true, DKY_WINDOW_W_MINUS_1_MASK | DKY_WINDOW_OFFSET_MASK | DKY_WINDOW_KEEP_ALL_MASK,
       DKY_WINDOW_RESET},
      {DKY_TRIGGER, RW, true, DKY_TRIGGER_MIN_SPACING_MASK, DKY_TRIGGER_RESET},
      {DKY_CAL, RW, true, DKY_CAL_DELAY_MASK | DKY_CAL_GATE_MASK, DKY_CAL_RESET},
      {DKY_SAT_LEVEL, RW, true, DKY_SAT_LEVEL_MASK, DKY_SAT_LEVEL_RESET << DKY_SAT_LEVEL_SHIFT},
      {DKY_PILEUP, RW, true, DKY_PILEUP_STEP_MASK | DKY_PILEUP_WINDOW_MASK, DKY_PILEUP_RESET},
      {DKY_HIT_OPTIONS, RW, true, DKY_HIT_OPTIONS_PEAK_ONLY_MASK | DKY_HIT_OPTIONS_MIN_TOT_MASK,
       DKY_HIT_OPTIONS_RESET},
      {DKY_PEDESTAL, RW, true, DKY_PEDESTAL_K_MASK | DKY_PEDESTAL_DECIM_MASK, DKY_PEDESTAL_RESET},
      {DKY_NOISE_DEFAULT, RW, true, DKY_NOISE_DEFAULT_MASK, DKY_NOISE_DEFAULT_RESET << DKY_NOISE_DEFAULT_SHIFT},
      {DKY_SHADOW_BASELINE, RW, true, DKY_SHADOW_BASELINE_MASK,
       DKY_SHADOW_BASELINE_RESET << DKY_SHADOW_BASELINE_SHIFT},
      {DKY_EDGE_LEFT_0, RW, true, edge_mask, DKY_EDGE_RESET},
      {DKY_EDGE_LEFT_1, RW, true, edge_mask, DKY_EDGE_RESET},
      {DKY_EDGE_RIGHT_0, RW, true, edge_mask, DKY_EDGE_RESET},
      {DKY_EDGE_RIGHT_1, RW, true, edge_mask, DKY_EDGE_RESET},
      {DKY_TP_CTRL, RW, true, DKY_TP_CTRL_ENABLE_MASK | DKY_TP_CTRL_SHIFT_MASK, DKY_TP_CTRL_RESET},
      {DKY_TP_THRESHOLD, RW, true, DKY_TP_THRESHOLD_MASK, DKY_TP_THRESHOLD_RESET << DKY_TP_THRESHOLD_SHIFT},
      {DKY_ST_CTRL, RW, true,
       DKY_ST_CTRL_ENABLE_MASK | DKY_ST_CTRL_START_BCID_MASK | DKY_ST_CTRL_PERIOD_MASK | shape_select,
       DKY_ST_CTRL_RESET},
      {DKY_ST_PED_LOW, RW, true, DKY_ST_PED_MASK, DKY_ST_PED_LOW_RESET},
      {DKY_ST_PED_HIGH, RW, true, DKY_ST_PED_MASK, DKY_ST_PED_HIGH_RESET},
      {DKY_ST_COUNT, RO, false, DKY_ST_COUNT_CHECKED_MASK | DKY_ST_COUNT_SUPPRESSED_MASK, 0},
      {DKY_DR_HIGH_WATER, RO, false, DKY_DR_HIGH_WATER_MASK, 0},
      {DKY_BCID, RO, false, DKY_BCID_MASK, 0},
      {DKY_ORBIT, RO, false, DKY_ORBIT_MASK, 0},
      {DKY_EVENT_COUNT, RO, false, DKY_EVENT_COUNT_MASK, 0},
      {DKY_OUTSTANDING, RO, false, DKY_OUTSTANDING_MASK, 0},
  };
  for (uint32_t j = 0; j < 4; j++) {
    list.push_back({DKY_ST_EXPECT(j), RW, true, DKY_ST_EXPECT_HIT_MASK | DKY_ST_EXPECT_KEEP_MASK, DKY_ST_EXPECT_RESET});
    list.push_back({DKY_ST_MISMATCH(j), RO, false, DKY_ST_MISMATCH_MASK, 0});
  }
  for (uint32_t s = 0; s < 4; s++)
    for (uint32_t i = 0; i < 16; i++) list.push_back({DKY_ST_SHAPE(s, i), RW, true, DKY_ST_SHAPE_MASK, DKY_ST_SHAPE_RESET});
  for (uint32_t address = DKY_COUNTER_FIRST; address <= DKY_COUNTER_LAST; address += 4)
    list.push_back({address, RO, false, 0xFFFFFFFFu, 0});

  // Optimal filter, with the OF_SET words and channel bits of the build only
  list.push_back({DKY_OF_CTRL, RW, true, DKY_OF_CTRL_ENABLE_MASK | DKY_OF_CTRL_RECORDS_ONLY_MASK, DKY_OF_CTRL_RESET});
  list.push_back({DKY_OF_TIME_MIN, RW, false, DKY_OF_TIME_MIN_MASK, DKY_OF_TIME_MIN_RESET << DKY_OF_TIME_MIN_SHIFT, true});
  for (uint32_t s = 0; s < DKY_OF_SETS; s++) {
    for (uint32_t i = 0; i < DKY_OF_TAPS; i++) {
      list.push_back({DKY_OF_COEF_A(s, i), RW, false, DKY_OF_COEF_MASK, DKY_OF_COEF_RESET, true});
      list.push_back({DKY_OF_COEF_B(s, i), RW, false, DKY_OF_COEF_MASK, DKY_OF_COEF_RESET, true});
    }
  }
  for (uint32_t k = 0; k < 8; k++) {
    if (k >= DKY_OF_SET_WORDS(params.channels)) {
      list.push_back({DKY_OF_SET(k), dky::REG_NONE, false, 0, 0});
      continue;
    }
    uint32_t mask = 0;
    for (uint32_t ch = 16 * k; ch < 16 * k + 16 && ch < uint32_t(params.channels); ch++) mask |= DKY_OF_SET_MASK(ch);
    list.push_back({DKY_OF_SET(k), RW, false, mask, DKY_OF_SET_RESET, true});
  }

  // Per-channel registers of every channel of the build
  std::vector<uint32_t> channels;
  for (uint32_t c = 0; c < uint32_t(params.channels); c++) channels.push_back(c);
  for (uint32_t j = 0; j < 4; j++) channels.push_back(DKY_SHADOW_CHANNEL(j));
  for (uint32_t ch : channels) {
    list.push_back({DKY_CH_CTRL(ch), RW, true,
                    DKY_CH_CTRL_MASK_MASK | DKY_CH_CTRL_THR_NOISE_MODE_MASK | DKY_CH_CTRL_TP_ENABLE_MASK,
                    DKY_CH_CTRL_RESET});
    list.push_back({DKY_CH_THRESHOLD(ch), RW, true, DKY_CH_THRESHOLD_COUNTS_MASK | DKY_CH_THRESHOLD_MULT_MASK,
                    DKY_CH_THRESHOLD_RESET});
    list.push_back({DKY_CH_COEF_A(ch), RW, true, DKY_CH_COEF_MASK, DKY_CH_COEF_A_RESET});
    list.push_back({DKY_CH_COEF_B(ch), RW, true, DKY_CH_COEF_MASK, DKY_CH_COEF_B_RESET});
    list.push_back({DKY_CH_COEF_G(ch), RW, true, DKY_CH_COEF_MASK, DKY_CH_COEF_G_RESET});
    list.push_back({DKY_CH_NEIGHBORS_0(ch), RW, true, 0xFFFFFFFFu, DKY_CH_NEIGHBORS_RESET});
    if (params.neighbors == 8)
      list.push_back({DKY_CH_NEIGHBORS_1(ch), RW, true, 0xFFFFFFFFu, DKY_CH_NEIGHBORS_RESET});
    else
      list.push_back({DKY_CH_NEIGHBORS_1(ch), dky::REG_NONE, false, 0, 0});
    list.push_back({DKY_CH_PEDESTAL(ch), RO, false, DKY_CH_PEDESTAL_MASK, 0});
    list.push_back({DKY_CH_NOISE(ch), RO, false, DKY_CH_NOISE_MASK, 0});
    list.push_back({DKY_CH_HIT_COUNT(ch), RW, false, DKY_CH_HIT_COUNT_MASK, 0});
    list.push_back({DKY_CH_STATUS(ch), RO, false, DKY_CH_STATUS_ACQUIRING | DKY_CH_STATUS_MASKED, 0});
  }
  return list;
}

}  // namespace

// Masks and reset values of the model are decoded at run time, so they are compared here
// rather than by the assertions above.
DKY_TEST(register_header) {
  int compared = 0;
  for (const HeaderRegister& entry : header_registers(bench.params)) {
    const dky::RegInfo info = dky::reg_info(bench.params, entry.address);
    compared++;
    if (info.access != entry.access || info.staged != entry.staged || info.mask != entry.mask ||
        info.reset != entry.reset || info.direct != entry.direct)
      bench.error("register " + hex(entry.address) + ": header gives mask " + hex(entry.mask) + " reset " +
                  hex(entry.reset) + " access " + std::to_string(entry.access) + (entry.staged ? " staged" : "") +
                  (entry.direct ? " direct" : "") + ", model gives mask " + hex(info.mask) + " reset " +
                  hex(info.reset) + " access " + std::to_string(info.access) + (info.staged ? " staged" : "") +
                  (info.direct ? " direct" : ""));
  }
  std::printf("header registers compared: %d\n", compared);
}
