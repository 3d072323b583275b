// Tower codes, frames and the send schedule of the trigger primitives.
#include <array>

#include "model.h"

namespace dky {

// TOWER CODE
uint8_t tower_code(uint32_t sum, bool marked, int shift) {
  if (marked) return 127;
  const uint32_t value = sum >> shift;
  if (value < 8) return uint8_t(value);
  int top = 3;
  while (value >> (top + 1)) top++;
  const uint32_t mantissa = (value >> (top - 3)) & 7;
  return uint8_t(8 * (top - 2) + int(mantissa));
}

// Codes in tower order, seven bits each from the most significant, zero-padded to whole words
std::vector<uint32_t> tower_words(const Params& params, const std::vector<uint8_t>& codes) {
  std::vector<uint32_t> words(size_t(params.tp_words()), 0);
  size_t bit = 0;
  for (uint8_t code : codes) {
    for (int i = 6; i >= 0; i--, bit++)
      if (code >> i & 1) words[bit / 32] |= 1u << (31 - bit % 32);
  }
  return words;
}

// CRC-8
// Bit by bit over header bits 31 to 8 and then every tower word, most significant first
uint8_t crc8_serial(uint32_t header, const std::vector<uint32_t>& words) {
  uint8_t crc = 0xFF;
  auto shift_in = [&](uint32_t value, int high, int low) {
    for (int i = high; i >= low; i--) {
      const bool feedback = ((crc >> 7) ^ (value >> i)) & 1;
      crc = uint8_t(crc << 1);
      if (feedback) crc ^= 0x07;
    }
  };
  shift_in(header, 31, 8);
  for (uint32_t word : words) shift_in(word, 31, 0);
  return crc;
}

// The same polynomial by a byte table, kept apart from the serial form as a cross-check
uint8_t crc8_bytes(const std::vector<uint8_t>& bytes) {
  static const std::array<uint8_t, 256> table = [] {
    std::array<uint8_t, 256> entries{};
    for (int i = 0; i < 256; i++) {
      unsigned value = unsigned(i);
      for (int bit = 0; bit < 8; bit++) value = (value & 0x80) ? (value << 1) ^ 0x07 : value << 1;
      entries[size_t(i)] = uint8_t(value);
    }
    return entries;
  }();
  uint8_t crc = 0xFF;
  for (uint8_t byte : bytes) crc = table[crc ^ byte];
  return crc;
}

// REALIGNMENT
// A realigning strobe at phase p of P(n) captures n + 1. Crossing n loses every slot and
// n - 1 its slots p + 2 to 10.
bool Model::tp_slot_lost(int64_t crossing, int slot) const {
  const int64_t count = int64_t(realign_phase.size());
  if (crossing + 1 < count && realign_phase[size_t(crossing + 1)] >= 0) return true;
  return crossing + 2 < count && realign_phase[size_t(crossing + 2)] >= 0 &&
         slot / params_.lanes() >= realign_phase[size_t(crossing + 2)] + 2;
}

bool Model::tp_lost(int64_t crossing) const {
  const int64_t count = int64_t(realign_phase.size());
  if (crossing + 1 < count && realign_phase[size_t(crossing + 1)] >= 0) return true;
  return crossing + 2 < count && realign_phase[size_t(crossing + 2)] >= 0 && realign_phase[size_t(crossing + 2)] <= 8;
}

bool Model::tp_possible() const {
  for (const ApbWrite& write : writes)
    if ((write.address & 0xFFFC) == reg::TP_CTRL && (write.strobe & 1) && (write.data & 1)) return true;
  return false;
}

// FRAMES AND SCHEDULE
void Model::trigger_pass() {
  const int64_t count = int64_t(crossings.size());
  tp_frames.clear();
  tp_schedule.clear();
  tp_crc_disagreements = 0;
  for (int64_t t = 0; t < count; t++) {
    if (!tp_active[size_t(t)]) continue;
    const Config config = config_at(t);
    const auto& sums = tp_sum[size_t(t)];
    const auto& marks = tp_marked[size_t(t)];
    std::vector<uint8_t> codes;
    bool saturated = false;
    for (size_t j = 0; j < sums.size(); j++) {
      codes.push_back(tower_code(sums[j], marks[j], config.tp_shift));
      saturated = saturated || marks[j];
    }
    const std::vector<uint32_t> towers = tower_words(params_, codes);
    uint32_t header = TP_MARKER << 24 | (bcid[size_t(t)] & 0xFFF) << 12 | uint32_t(saturated) << 11 |
                      uint32_t(tp_lost(t)) << 10;
    const uint8_t crc = crc8_serial(header, towers);
    std::vector<uint8_t> bytes = {uint8_t(header >> 24), uint8_t(header >> 16), uint8_t(header >> 8)};
    for (uint32_t word : towers)
      for (int shift = 24; shift >= 0; shift -= 8) bytes.push_back(uint8_t(word >> shift));
    if (crc8_bytes(bytes) != crc) tp_crc_disagreements++;
    header |= crc;

    TpFrame frame;
    frame.crossing = t;
    frame.words.push_back(header);
    frame.words.insert(frame.words.end(), towers.begin(), towers.end());

    // Word i at phase i of P(t + 3); a strobe that captures t + 4 early ends the period
    const uint64_t start = capture_of(t + 3) + 1;
    const uint64_t last = t + 4 < count ? capture_of(t + 4) : UINT64_MAX;
    for (size_t i = 0; i < frame.words.size() && start + i <= last; i++)
      tp_schedule.push_back({start + i, t, int(i), frame.words[i]});
    tp_frames.push_back(std::move(frame));
  }
}

}  // namespace dky
