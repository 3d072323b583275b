#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "tests.h"

namespace dky {
namespace link_rate {

// READY PATTERNS
// Bit i of a pattern is link_ready in the cycles with cycle mod 11 = i
constexpr uint16_t LOW_8_9_10 = 0x0FF;  // ready in cycles 0 to 7 of every 11
constexpr uint16_t LOW_3_7_10 = 0x377;
constexpr uint16_t LOW_1_5_8 = 0x6DD;
constexpr uint16_t LOW_0_1_6 = 0x7BC;
std::string pattern_name(uint16_t pattern);
int ready_position(uint16_t pattern, int index);  // cycle mod 11 of the index-th ready cycle

// LINK RECORD
struct LinkCycle {
  uint64_t cycle;
  bool ready, valid, last;
};

// Drives link_ready by a pattern from drive() to hold(), over the bench's own ready_pattern, and
// records every cycle it drives. The hook evaluates the design after link_ready is set, so
// that link_valid is seen beside it.
class RateLink {
 public:
  explicit RateLink(Bench& bench);
  void drive(uint16_t pattern);
  void hold();
  const std::vector<LinkCycle>& cycles() const { return state_->cycles; }

  // Until cycle mod 11 is the pattern's index-th ready cycle, so that the first word comes there
  void align(Bench& bench, uint16_t pattern, int index);

 private:
  struct State {
    bool driving = false;
    uint16_t pattern = 0;
    std::vector<LinkCycle> cycles;
  };
  std::shared_ptr<State> state_;
};

// Reads a frame out with ready on the pattern from the index-th ready cycle, and holds the link
// again after its last word
void read_frame(Bench& bench, RateLink& link, uint16_t pattern, int index, uint64_t limit);

// WORD RATE
// Last word that must come at the link's rate: the last payload word, or in a frame without a
// payload the last word of its flag section, or of its bitmap when no channel is shipped
size_t last_rate_word(const Params& params, const Event& event);

// Ready cycles of every frame from H0 to its last rate word, and those without a word, with the
// model's frames of the events in order. Each frame is reported with its label, and one with a
// ready cycle without a word is an error.
struct RateTotals {
  int frames = 0, ready = 0, idle = 0, failed = 0;
};
RateTotals check_rate(Bench& bench, const RateLink& link, const std::vector<std::string>& labels,
                      const std::string& name);

}  // namespace link_rate
}  // namespace dky
