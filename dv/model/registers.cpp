// Register map decode and configuration snapshots of the reference model.
#include <algorithm>

#include "model.h"

namespace dky {

// SLOT NUMBERING
int Params::slot_of_index(int index) const {
  if (index >= 0 && index < channels) return index;
  if (index >= 128 && index < 132) return slots() - 4 + (index - 128);
  return -1;
}

int Params::index_of_slot(int slot) const {
  if (slot >= 0 && slot < channels) return slot;
  if (slot >= slots() - 4 && slot < slots()) return 128 + slot - (slots() - 4);
  return -1;
}

// ADDRESS DECODE
static RegInfo make(RegAccess access, bool staged, uint32_t mask, uint32_t reset) {
  RegInfo info;
  info.access = access;
  info.staged = staged;
  info.mask = mask;
  info.reset = reset & mask;
  return info;
}

static RegInfo make_direct(uint32_t mask, uint32_t reset) {
  RegInfo info = make(REG_RW, false, mask, reset);
  info.direct = true;
  return info;
}

static bool channel_exists(const Params& params, int index) {
  return (index >= 0 && index < params.channels) || (index >= 128 && index < 132);
}

uint32_t strobe_lanes(uint32_t strobe) {
  uint32_t lanes = 0;
  for (int b = 0; b < 4; b++)
    if (strobe >> b & 1) lanes |= 0xFFu << (8 * b);
  return lanes;
}

RegInfo reg_info(const Params& params, uint32_t address) {
  address &= 0xFFFC;
  const uint32_t build = uint32_t(params.channels) | uint32_t(params.neighbors) << 8 |
                         uint32_t(params.lanes()) << 12 | uint32_t(params.latency_depth) << 16;

  // Global registers
  switch (address) {
    case reg::ID: return make(REG_RO, false, 0xFFFFFFFF, 0x444B5A01);
    case reg::BUILD: return make(REG_RO, false, 0x03FFFFFF, build);
    case reg::RUN_MODE: return make(REG_RW, false, 0x3, 0);
    case reg::COMMIT: return make(REG_RW, false, 0x1, 0);
    case reg::STATUS: return make(REG_RO, false, 0x3FF, 0);
    case reg::STICKY: return make(REG_W1C, false, 0x1FF, 0);
    case reg::COUNTER_CLEAR: return make(REG_WO, false, 0, 0);
    case reg::ORBIT_LEN: return make(REG_RW, true, 0xFFF, 3564);
    case reg::BCID_PRESET: return make(REG_RW, true, 0xFFF, 0);
    case reg::LATENCY: return make(REG_RW, true, 0x3FF, uint32_t(params.latency_depth));
    case reg::WINDOW: return make(REG_RW, true, 0x177, 0x24);
    case reg::TRIGGER: return make(REG_RW, true, 0xFF, 1);
    case reg::CAL: return make(REG_RW, true, 0xFFF, 0x400);
    case reg::SAT_LEVEL: return make(REG_RW, true, 0x3FFF, 16383);
    case reg::PILEUP: return make(REG_RW, true, 0xF3FFF, 1000);
    case reg::HIT_OPTIONS: return make(REG_RW, true, 0x31, 0);
    case reg::PEDESTAL: return make(REG_RW, true, 0x7F, 8);
    case reg::NOISE_DEFAULT: return make(REG_RW, true, 0xFFFF, 1024);
    case reg::SHADOW_BASELINE: return make(REG_RW, true, 0x3FFF, 400);
    case 0x70: case 0x74: case 0x78: case 0x7C: return make(REG_RW, true, 0xFFFFFFFF, 0);
    case reg::ST_CTRL: return make(REG_RW, true, 0xFFFFFFF1, 0);
    case reg::ST_PED_LOW: return make(REG_RW, true, 0xFFFFFF, 0);
    case reg::ST_PED_HIGH: return make(REG_RW, true, 0xFFFFFF, 0xFFFFFF);
    case reg::ST_COUNT: return make(REG_RO, false, 0xFFFFFFFF, 0);
    case 0x90: case 0x94: case 0x98: case 0x9C: return make(REG_RW, true, 0xFFFFFFFF, 0);
    case 0xA0: case 0xA4: case 0xA8: case 0xAC: return make(REG_RO, false, 0xFFFF, 0);
    case reg::TP_CTRL: return make(REG_RW, true, 0x71, 0);
    case reg::TP_THRESHOLD: return make(REG_RW, true, 0xFFF, 4);
    case reg::OF_CTRL: return make(REG_RW, true, 0x3, 0);
    case reg::OF_TIME_MIN: return make_direct(0x1FFFF, 400);
    case reg::DR_HIGH_WATER: return make(REG_RO, false, 0x1FF, 0);
    case reg::BCID: return make(REG_RO, false, 0xFFF, 0);
    case reg::ORBIT: return make(REG_RO, false, 0xFFFFF, 0);
    case reg::EVENT_COUNT: return make(REG_RO, false, 0xFFFFFF, 0);
    case reg::OUTSTANDING: return make(REG_RO, false, 0x1F, 0);
    default: break;
  }
  if (address >= 0x100 && address <= 0x130) return make(REG_RO, false, 0xFFFFFFFF, 0);
  if (address >= reg::ST_SHAPE && address < reg::ST_SHAPE + 0x100)
    return make(REG_RW, true, 0x3FFF, 0);

  // Direct OF registers. Only the OF_SET words of the build's channels exist, and the bits of
  // channels past the last one read 0.
  if (address >= reg::OF_COEF && address < reg::OF_COEF + 0x100) return make_direct(0xFFFF, 0);
  if (address >= reg::OF_SET && address < reg::OF_SET + 0x20) {
    const int word = int(address - reg::OF_SET) / 4;
    if (word >= (params.channels + 15) / 16) return RegInfo();
    const int present = std::min(16, params.channels - 16 * word);
    return make_direct(present == 16 ? 0xFFFFFFFFu : (1u << (2 * present)) - 1, 0);
  }

  // Per-channel configuration
  if (address >= reg::CH_BASE && address < reg::CH_BASE + reg::CH_STRIDE * 132) {
    const int index = int((address - reg::CH_BASE) / reg::CH_STRIDE);
    const uint32_t offset = (address - reg::CH_BASE) % reg::CH_STRIDE;
    if (!channel_exists(params, index)) return RegInfo();
    RegInfo info;
    switch (offset) {
      case reg::CH_CTRL: info = make(REG_RW, true, 0x7, 0x4); break;
      case reg::CH_THRESHOLD: info = make(REG_RW, true, 0x00FF0FFF, 0x00500014); break;
      case reg::CH_COEF_A: info = make(REG_RW, true, 0xFFFF, 0); break;
      case reg::CH_COEF_B: info = make(REG_RW, true, 0xFFFF, 0); break;
      case reg::CH_COEF_G: info = make(REG_RW, true, 0xFFFF, 0x400); break;
      case reg::CH_NEIGHBORS_0: info = make(REG_RW, true, 0xFFFFFFFF, 0xFFFFFFFF); break;
      case reg::CH_NEIGHBORS_1:
        if (params.neighbors == 8) info = make(REG_RW, true, 0xFFFFFFFF, 0xFFFFFFFF);
        break;
      default: break;
    }
    info.channel = index;
    info.offset = offset;
    return info;
  }

  // Lane-resident values
  if (address >= reg::LANE_BASE && address < reg::LANE_BASE + reg::LANE_STRIDE * 132) {
    const int index = int((address - reg::LANE_BASE) / reg::LANE_STRIDE);
    const uint32_t offset = (address - reg::LANE_BASE) % reg::LANE_STRIDE;
    if (!channel_exists(params, index)) return RegInfo();
    RegInfo info;
    switch (offset) {
      case reg::CH_PEDESTAL: info = make(REG_RO, false, 0xFFFFFF, 0); break;
      case reg::CH_NOISE: info = make(REG_RO, false, 0xFFFF, 0); break;
      case reg::CH_HIT_COUNT: info = make(REG_RW, false, 0xFFFF, 0); break;
      case reg::CH_STATUS: info = make(REG_RO, false, 0x3, 0); break;
      default: break;
    }
    info.channel = index;
    info.offset = offset;
    return info;
  }
  return RegInfo();
}

// DIRECT OF REGISTERS
uint32_t of_table_read(const Params& params, const OfTable& table, uint32_t address) {
  address &= 0xFFFC;
  if (address == reg::OF_TIME_MIN) return uint32_t(table.time_min);
  if (address >= reg::OF_COEF && address < reg::OF_COEF + 0x100) {
    const uint32_t offset = address - reg::OF_COEF;
    const int set = int(offset / 0x40), tap = int(offset % 0x20 / 4);
    return uint16_t(offset % 0x40 < 0x20 ? table.a[set][tap] : table.b[set][tap]);
  }
  if (address >= reg::OF_SET && address < reg::OF_SET + 0x20) {
    const int word = int(address - reg::OF_SET) / 4;
    uint32_t value = 0;
    for (int j = 0; j < 16; j++)
      if (16 * word + j < params.channels) value |= uint32_t(table.set_of(16 * word + j) & 3) << (2 * j);
    return value;
  }
  return 0;
}

// Applies an accepted write, byte lanes with their strobe low keeping their value
void of_table_write(const Params& params, OfTable& table, uint32_t address, uint32_t data, uint32_t strobe) {
  address &= 0xFFFC;
  const RegInfo info = reg_info(params, address);
  if (!info.direct) return;
  const uint32_t lanes = strobe_lanes(strobe);
  const uint32_t value = ((of_table_read(params, table, address) & ~lanes) | (data & lanes)) & info.mask;
  if (address == reg::OF_TIME_MIN) {
    table.time_min = int(value);
  } else if (address < reg::OF_SET) {
    const uint32_t offset = address - reg::OF_COEF;
    const int set = int(offset / 0x40), tap = int(offset % 0x20 / 4);
    (offset % 0x40 < 0x20 ? table.a[set][tap] : table.b[set][tap]) = int16_t(uint16_t(value));
  } else {
    const int word = int(address - reg::OF_SET) / 4;
    if (table.set.size() < size_t(params.channels)) table.set.resize(size_t(params.channels), 0);
    for (int j = 0; j < 16 && 16 * word + j < params.channels; j++) table.set[size_t(16 * word + j)] = uint8_t(value >> (2 * j) & 3);
  }
}

// CONFIGURATION DECODE
ChannelConfig& Config::of_index(const Params& params, int index) {
  return channel[index < 128 ? index : params.channels + index - 128];
}

const ChannelConfig& Config::of_slot(const Params& params, int slot) const {
  static ChannelConfig unused = [] {
    ChannelConfig config;
    config.mask = true;
    return config;
  }();
  const int index = params.index_of_slot(slot);
  if (index < 0) return unused;
  return channel[index < 128 ? index : params.channels + index - 128];
}

Config decode_config(const Params& params, const std::map<uint32_t, uint32_t>& registers) {
  auto value = [&](uint32_t address) {
    auto found = registers.find(address);
    return found != registers.end() ? found->second : reg_info(params, address).reset;
  };
  Config config;
  config.orbit_len = int(value(reg::ORBIT_LEN));
  config.bcid_preset = int(value(reg::BCID_PRESET));
  config.latency = int(value(reg::LATENCY));
  const uint32_t window = value(reg::WINDOW);
  config.w_minus_1 = int(window & 7);
  config.offset = int(window >> 4 & 7);
  config.keep_all = window >> 8 & 1;
  config.min_spacing = int(value(reg::TRIGGER) & 0xFF);
  config.cal_delay = int(value(reg::CAL) & 0xFF);
  config.cal_gate = int(value(reg::CAL) >> 8 & 0xF);
  config.sat_level = int(value(reg::SAT_LEVEL));
  config.pileup_step = int(value(reg::PILEUP) & 0x3FFF);
  config.pileup_window = int(value(reg::PILEUP) >> 16 & 0xF);
  config.peak_only = value(reg::HIT_OPTIONS) & 1;
  config.min_tot = int(value(reg::HIT_OPTIONS) >> 4 & 3);
  config.ped_k = int(value(reg::PEDESTAL) & 0xF);
  config.ped_decim = int(value(reg::PEDESTAL) >> 4 & 7);
  config.noise_default = int(value(reg::NOISE_DEFAULT));
  config.shadow_baseline = int(value(reg::SHADOW_BASELINE));
  for (int i = 0; i < 8; i++) {
    config.edge_left[i] = uint8_t(value(reg::EDGE_LEFT_0 + 4 * (i / 4)) >> (8 * (i % 4)));
    config.edge_right[i] = uint8_t(value(reg::EDGE_RIGHT_0 + 4 * (i / 4)) >> (8 * (i % 4)));
  }
  const uint32_t st_ctrl = value(reg::ST_CTRL);
  config.st_enable = st_ctrl & 1;
  config.st_start_bcid = int(st_ctrl >> 4 & 0xFFF);
  config.st_period = int(st_ctrl >> 16 & 0xFF);
  for (int j = 0; j < 4; j++) config.st_shape_sel[j] = int(st_ctrl >> (24 + 2 * j) & 3);
  for (int s = 0; s < 4; s++)
    for (int i = 0; i < 16; i++) config.st_shape[s][i] = int(value(reg::ST_SHAPE + 4 * (16 * s + i)));
  for (int j = 0; j < 4; j++) config.st_expect[j] = value(reg::ST_EXPECT_0 + 4 * uint32_t(j));
  config.st_ped_low = value(reg::ST_PED_LOW);
  config.st_ped_high = value(reg::ST_PED_HIGH);
  config.tp_enable = value(reg::TP_CTRL) & 1;
  config.tp_shift = int(value(reg::TP_CTRL) >> 4 & 7);
  config.tp_threshold = int(value(reg::TP_THRESHOLD));
  config.of_enable = value(reg::OF_CTRL) & 1;
  config.of_records_only = value(reg::OF_CTRL) >> 1 & 1;

  config.channel.resize(size_t(params.channels + 4));
  for (int k = 0; k < params.channels + 4; k++) {
    const int index = k < params.channels ? k : 128 + k - params.channels;
    ChannelConfig& ch = config.channel[size_t(k)];
    const uint32_t ctrl = value(reg::channel(index, reg::CH_CTRL));
    ch.mask = ctrl & 1;
    ch.noise_mode = ctrl >> 1 & 1;
    ch.tp_enable = ctrl >> 2 & 1;
    const uint32_t threshold = value(reg::channel(index, reg::CH_THRESHOLD));
    ch.thr_counts = int(threshold & 0xFFF);
    ch.thr_mult = int(threshold >> 16 & 0xFF);
    ch.coef_a = int(value(reg::channel(index, reg::CH_COEF_A)));
    ch.coef_b = int(value(reg::channel(index, reg::CH_COEF_B)));
    ch.coef_g = int(value(reg::channel(index, reg::CH_COEF_G)));
    const uint32_t list0 = value(reg::channel(index, reg::CH_NEIGHBORS_0));
    const uint32_t list1 = params.neighbors == 8 ? value(reg::channel(index, reg::CH_NEIGHBORS_1)) : 0xFFFFFFFF;
    for (int i = 0; i < 4; i++) {
      ch.neighbors[i] = uint8_t(list0 >> (8 * i));
      ch.neighbors[4 + i] = uint8_t(list1 >> (8 * i));
    }
  }
  return config;
}

}  // namespace dky
