// Frame packing, CRC-32 and the fixed-point lane arithmetic of the reference model.
#include <algorithm>
#include <cmath>

#include "model.h"

namespace dky {

// CRC-32
uint32_t crc32(const std::vector<uint32_t>& words, size_t count) {
  static uint32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (uint32_t i = 0; i < 256; i++) {
      uint32_t value = i;
      for (int bit = 0; bit < 8; bit++) value = (value & 1) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
      table[i] = value;
    }
    ready = true;
  }
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < count; i++)
    for (int shift = 24; shift >= 0; shift -= 8)
      crc = table[(crc ^ (words[i] >> shift)) & 0xFF] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

// BIT PACKING
namespace {
struct BitWriter {
  std::vector<uint32_t>& out;
  size_t start;
  int used = 32;
  BitWriter(std::vector<uint32_t>& words) : out(words), start(words.size()) {}
  void put(uint32_t value, int bits) {
    for (int i = bits - 1; i >= 0; i--) {
      if (used == 32) {
        out.push_back(0);
        used = 0;
      }
      out.back() |= (value >> i & 1u) << (31 - used);
      used++;
    }
  }
};

struct BitReader {
  const std::vector<uint32_t>& words;
  size_t word;
  int used = 0;
  BitReader(const std::vector<uint32_t>& in, size_t first) : words(in), word(first) {}
  uint32_t get(int bits) {
    uint32_t value = 0;
    for (int i = 0; i < bits; i++) {
      value = value << 1 | (words[word] >> (31 - used) & 1u);
      if (++used == 32) {
        used = 0;
        word++;
      }
    }
    return value;
  }
};

size_t words_for(size_t bits) { return (bits + 31) / 32; }
}  // namespace

// FRAME ENCODE
std::vector<uint32_t> encode_frame(const Params& params, const Event& event) {
  std::vector<uint32_t> words;
  const uint32_t count = uint32_t(event.shipped.size());
  const bool records_only = event.of_enable && event.records_only;
  words.push_back(0xDCu << 24 | 1u << 20 | uint32_t(event.window) << 16 | uint32_t(event.offset) << 13 |
                  uint32_t(event.keep_all) << 12 | uint32_t(records_only) << 9 | uint32_t(event.of_enable) << 8 |
                  (count & 0xFF));
  words.push_back(event.id & 0xFFFFFF);
  words.push_back((event.bcid & 0xFFF) << 20 | (event.orbit & 0xFFFFF));

  std::vector<uint32_t> bitmap(size_t(params.bitmap_words()), 0);
  for (const auto& ch : event.shipped) bitmap[size_t(ch.channel / 32)] |= 1u << (ch.channel % 32);
  words.insert(words.end(), bitmap.begin(), bitmap.end());

  BitWriter flags(words);
  for (const auto& ch : event.shipped) flags.put(uint32_t(ch.saturated) << 1 | uint32_t(ch.pileup), 2);
  if (!records_only) {
    BitWriter payload(words);
    for (const auto& ch : event.shipped)
      for (uint16_t sample : ch.samples) payload.put(sample & 0x3FFF, 14);
  }
  if (event.of_enable)
    for (const auto& ch : event.shipped) words.push_back(ch.record);

  const uint32_t status = uint32_t(event.truncated) | uint32_t(event.partial) << 1 |
                          uint32_t(event.dropped_before) << 2 | uint32_t(event.ecc_uncorrectable) << 3 |
                          uint32_t(event.selftest) << 4 | uint32_t(event.ecc_corrected) << 5;
  words.push_back(uint32_t(words.size() + 2) << 16 | status);
  words.push_back(crc32(words, words.size()));
  return words;
}

// FRAME DECODE
bool decode_frame(const Params& params, const std::vector<uint32_t>& words, Event& event,
                  std::string& error) {
  const size_t bitmap_words = size_t(params.bitmap_words());
  if (words.size() < 5 + bitmap_words) {
    error = "frame shorter than header, bitmap and trailer";
    return false;
  }
  const uint32_t h0 = words[0];
  if (h0 >> 24 != 0xDC || (h0 >> 20 & 0xF) != 1 || (h0 >> 10 & 3) != 0 || (words[1] >> 24) != 0) {
    error = "bad marker, version or zero field in the header";
    return false;
  }
  event.of_enable = h0 >> 8 & 1;
  event.records_only = h0 >> 9 & 1;
  if (event.records_only && !event.of_enable) {
    error = "records-only bit without the OF bit";
    return false;
  }
  event.window = int(h0 >> 16 & 0xF);
  event.offset = int(h0 >> 13 & 7);
  event.keep_all = h0 >> 12 & 1;
  const size_t count = h0 & 0xFF;
  event.id = words[1] & 0xFFFFFF;
  event.bcid = words[2] >> 20;
  event.orbit = words[2] & 0xFFFFF;
  if (event.window < 1 || event.window > 8) {
    error = "window out of range";
    return false;
  }

  std::vector<int> channels;
  for (size_t i = 0; i < bitmap_words; i++)
    for (int j = 0; j < 32; j++)
      if (words[3 + i] >> j & 1) channels.push_back(int(32 * i) + j);
  if (channels.size() != count || (!channels.empty() && channels.back() >= params.channels)) {
    error = "bitmap disagrees with the channel count or names an absent channel";
    return false;
  }

  const size_t flag_words = words_for(2 * count);
  const size_t payload_bits = event.records_only ? 0 : 14 * count * size_t(event.window);
  const size_t payload_words = words_for(payload_bits);
  const size_t record_words = event.of_enable ? count : 0;
  const size_t total = 3 + bitmap_words + flag_words + payload_words + record_words + 2;
  if (words.size() != total) {
    error = "frame length " + std::to_string(words.size()) + " where the header implies " + std::to_string(total);
    return false;
  }
  const uint32_t t0 = words[total - 2];
  if ((t0 >> 16) != total || (t0 >> 6 & 0x3FF) != 0) {
    error = "trailer word count or zero field wrong";
    return false;
  }
  if (crc32(words, total - 1) != words[total - 1]) {
    error = "CRC mismatch";
    return false;
  }

  BitReader flags(words, 3 + bitmap_words);
  BitReader payload(words, 3 + bitmap_words + flag_words);
  const size_t first_record = 3 + bitmap_words + flag_words + payload_words;
  event.shipped.clear();
  for (size_t k = 0; k < channels.size(); k++) {
    ShippedChannel ch;
    ch.channel = channels[k];
    const uint32_t pair = flags.get(2);
    ch.saturated = pair >> 1;
    ch.pileup = pair & 1;
    if (!event.records_only)
      for (int i = 0; i < event.window; i++) ch.samples.push_back(uint16_t(payload.get(14)));
    if (event.of_enable) ch.record = words[first_record + k];
    event.shipped.push_back(ch);
  }

  // Padding must be zero
  auto padded_zero = [&](size_t first, size_t bits) {
    const size_t spare = words_for(bits) * 32 - bits;
    if (spare == 0) return true;
    return (words[first + words_for(bits) - 1] & ((1u << spare) - 1)) == 0;
  };
  if (!padded_zero(3 + bitmap_words, 2 * count) ||
      !padded_zero(3 + bitmap_words + flag_words, payload_bits)) {
    error = "padding bits not zero";
    return false;
  }

  event.truncated = t0 & 1;
  event.partial = t0 >> 1 & 1;
  event.dropped_before = t0 >> 2 & 1;
  event.ecc_uncorrectable = t0 >> 3 & 1;
  event.selftest = t0 >> 4 & 1;
  event.ecc_corrected = t0 >> 5 & 1;
  return true;
}

// OPTIMAL-FILTER RECORDS
OfRecord of_record(const std::vector<uint16_t>& samples, const int16_t* a, const int16_t* b, bool saturated,
                   int time_min) {
  OfRecord record;
  for (size_t i = 0; i < samples.size() && i < 8; i++) {
    record.sum_a += int64_t(a[i]) * int64_t(samples[i]);
    record.sum_f += int64_t(b[i]) * int64_t(samples[i]);
  }

  // Floor division by 1024 is an arithmetic shift
  const int64_t energy = (record.sum_a + 512) >> 10;
  record.energy = int(std::clamp<int64_t>(energy, -131072, 131071));
  record.saturated = saturated;
  record.time_invalid = saturated || record.energy < time_min || record.energy < 1;
  if (!record.time_invalid) {
    const __int128 magnitude = record.sum_f < 0 ? -__int128(record.sum_f) : __int128(record.sum_f);
    const __int128 q = (512 * magnitude + record.sum_a) / (2 * __int128(record.sum_a));
    record.tau = record.sum_f >= 0 ? int(std::min<__int128>(q, 2047)) : int(-std::min<__int128>(q, 2048));
  }
  record.word = (uint32_t(record.energy) & 0x3FFFF) << 14 | (uint32_t(record.tau) & 0xFFF) << 2 |
                uint32_t(record.time_invalid) << 1 | uint32_t(saturated);
  return record;
}

OfRecord of_record(const OfTable& table, const ShippedChannel& channel) {
  const int set = table.set_of(channel.channel);
  return of_record(channel.samples, table.a[set], table.b[set], channel.saturated, table.time_min);
}

// FILTER AND PEDESTAL
int64_t filter_step(FilterState& state, int x, int a, int b, int g) {
  const int64_t v = (int64_t(x) << 16) - int64_t(a) * state.x1;
  const int64_t v8 = (v + 128) >> 8;
  const int64_t p = int64_t(g) * v8;
  const int64_t r = int64_t(b) * state.y1;
  const int64_t s = p * 64 + r;
  const int64_t y = std::clamp<int64_t>((s + (1 << 15)) >> 16, 0, (1 << 22) - 1);
  state.x1 = x;
  state.y1 = y;
  return y;
}

void pedestal_update(PedestalState& state, int64_t y_scaled, int k) { pedestal_update(state, y_scaled, k, k); }

// The noise restart takes N with its own weight
void pedestal_update(PedestalState& state, int64_t y_scaled, int k, int noise_k) {
  const int64_t e = y_scaled - state.accumulator;
  const int64_t u = e + state.remainder;
  state.accumulator += u >> k;
  state.remainder = u & ((int64_t(1) << k) - 1);
  const int64_t m = std::min<int64_t>(e < 0 ? -e : e, 65535);
  const int64_t un = (m - state.noise) + state.noise_remainder;
  state.noise += un >> noise_k;
  state.noise_remainder = un & ((int64_t(1) << noise_k) - 1);
}

void pedestal_load(PedestalState& state, int64_t y_scaled, int noise_default) {
  state.accumulator = y_scaled;
  state.remainder = 8;
  state.noise = noise_default;
  state.noise_remainder = 8;
}

double FloatLane::filter(double x, double a, double b, double g) {
  const double y = std::clamp(g * (x - a * x1) + b * y1, 0.0, 16384.0 - 1.0 / 256);
  x1 = x;
  y1 = y;
  return y;
}

double FloatLane::track(double y, int k) {
  accumulator += (y - accumulator) / double(1 << k);
  return accumulator;
}

}  // namespace dky
