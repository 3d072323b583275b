// Adjacent chips of the testbench, each on its own strobe timeline.
#include "adjacent.h"

namespace dky {

// A period starts in the cycle after its capture cycle
constexpr int64_t PERIOD_START = 1;

bool AdjacentChips::tolerated(const AdjacentChip& chip) {
  return chip.offset >= -4 && chip.offset <= 4 && chip.delay >= 0 && chip.delay <= 1;
}

void AdjacentChips::lock(uint64_t capture_cycle) { schedule_.assign(1, {0, capture_cycle}); }

void AdjacentChips::realign(int64_t crossing, uint64_t capture_cycle) { schedule_.push_back({crossing, capture_cycle}); }

// Our pins show in cycle c what the chip drove in c - delay, which is what our own timeline
// drives offset cycles earlier
uint8_t AdjacentChips::output(uint64_t cycle, const AdjacentChip& chip, const std::vector<CrossingInput>& record,
                              bool left) const {
  const int64_t ours = int64_t(cycle) - chip.offset - chip.delay;
  for (auto capture = schedule_.rbegin(); capture != schedule_.rend(); ++capture) {
    const int64_t start = int64_t(capture->cycle) + PERIOD_START;
    if (ours < start) continue;
    const int64_t t = capture->crossing + (ours - start) / 11 - 3;
    if (t < 0 || t >= int64_t(record.size())) return 0;
    return left ? record[size_t(t)].edge_left : record[size_t(t)].edge_right;
  }
  return 0;
}

void AdjacentChips::drive(uint64_t cycle, const AdjacentChip& left, const AdjacentChip& right,
                          const std::vector<CrossingInput>& record, uint8_t& left_in, uint8_t& right_in) const {
  left_in = output(cycle, left, record, true);
  right_in = output(cycle, right, record, false);
}

}  // namespace dky
