// Shadow self-test part of the reference model.
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace dky {

class Model;
struct Config;
struct Params;

constexpr int SHADOWS = 4;
constexpr int REPLAY_LENGTH = 16;  // crossings of stimulus
constexpr int REPLAY_SPAN = 24;    // later opportunities skipped from t_0 to t_0 + 23
constexpr int VERDICT_AFTER = 24;  // verdict in the capture cycle of t_15 + 9
constexpr int VERDICT_SHOWS = 2;   // cycles from that capture cycle to the first that shows it

// REPLAY SCHEDULE
// One crossing as the schedule sees it, with the values active for it
struct ScheduleInput {
  bool enable = false;
  bool running = false;  // run mode not OFF
  int bcid = 0, start_bcid = 0, period = 0;
  bool clear = false;    // a RESYNC is carried or a commit takes effect
};

struct ScheduleState {
  int countdown = 0;
  int64_t last_start = -1000000;
  bool step(int64_t crossing, const ScheduleInput& input);  // true when a replay starts
};

// VERDICTS
struct ShadowCheck {
  bool suppressed = false, mismatch = false;
  uint16_t hits = 0, keeps = 0;
  int64_t accumulator = 0;
};

struct Replay {
  int64_t start = 0;           // t_0
  uint64_t verdict_cycle = 0;  // first cycle that shows the verdict
  bool decided = false;        // every crossing that the verdict reads was recorded
  ShadowCheck shadow[SHADOWS];
};

struct SelfTestStatus {
  uint32_t checked = 0, suppressed = 0, mismatch[SHADOWS] = {};
  bool sticky = false;
  uint32_t count_word() const { return checked | suppressed << 16; }
};

class SelfTestModel {
 public:
  std::vector<Replay> replays;
  std::vector<int64_t> replay_of;  // per crossing, t_0 of the replay that plays in it, or -1
  ScheduleState state;             // after the last recorded crossing

  void schedule(const Model& model);
  int stimulus(const Config& config, int64_t crossing, int shadow) const;
  void judge(const Model& model);

  // Counters and sticky bit as seen in a cycle. A verdict not yet decided by then, or a
  // change inside first..last, is reported by the two queries below.
  SelfTestStatus status_at(uint64_t cycle) const;
  uint64_t first_undecided_cycle() const;
  bool changes_within(uint64_t first, uint64_t last) const;
  std::vector<std::pair<uint64_t, bool>> sticky_changes() const;  // cycle and new level

 private:
  // Changes of one edge apply in this order: a verdict sets SELFTEST after a STICKY clear,
  // and a COUNTER_CLEAR wipes the counts of a verdict
  enum ChangeKind { CHANGE_STICKY_CLEAR, CHANGE_VERDICT, CHANGE_COUNTER_CLEAR };
  struct Change {
    uint64_t cycle;
    ChangeKind kind;
    size_t replay;
  };
  std::vector<Change> changes_;
};

// EXPECTED RESULTS
// The ST_EXPECT words and pedestal band that a correct block gives with these staged registers,
// found by running the model on a quiet record with replays every orbit
struct SelfTestExpectation {
  uint32_t expect[SHADOWS] = {};
  int64_t accumulator_low = 0, accumulator_high = 0;  // over the replays and shadows seen
  uint32_t ped_low = 0, ped_high = 0xFFFFFF;
};

SelfTestExpectation expected_results(const Params& params, const std::map<uint32_t, uint32_t>& registers,
                                     int run_mode, int64_t margin = 2048);

}  // namespace dky
