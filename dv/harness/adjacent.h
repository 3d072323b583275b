// Adjacent chips of the testbench, each on its own strobe timeline.
#pragma once

#include <cstdint>
#include <vector>

#include "model.h"

namespace dky {

// Each chip receives our strobes offset cycles later, locks and realigns with them, and drives
// H(t) for the whole of its own P(t + 3). Its capture cycles are ours offset cycles later, and
// our pins see its outputs delay cycles after it drives them. Its H(t) is the record's edge
// bits of crossing t.
class AdjacentChips {
 public:
  static bool tolerated(const AdjacentChip& chip);  // within the budget of the specification

  // Our capture cycles: that of crossing 0, and that of the crossing a realigning strobe
  // captures, from which the capture of crossing k comes every 11 cycles
  void lock(uint64_t capture_cycle);
  void realign(int64_t crossing, uint64_t capture_cycle);
  void unlock() { schedule_.clear(); }

  // Our edge inputs in the given cycle
  void drive(uint64_t cycle, const AdjacentChip& left, const AdjacentChip& right,
             const std::vector<CrossingInput>& record, uint8_t& left_in, uint8_t& right_in) const;

 private:
  struct Strobe {
    int64_t crossing;
    uint64_t cycle;
  };
  std::vector<Strobe> schedule_;
  uint8_t output(uint64_t cycle, const AdjacentChip& chip, const std::vector<CrossingInput>& record,
                 bool left) const;
};

}  // namespace dky
