// Shadow self-test part of the reference model.
#include "selftest.h"

#include <algorithm>
#include <limits>
#include <stdexcept>

#include "model.h"

namespace dky {

// REPLAY SCHEDULE
bool ScheduleState::step(int64_t crossing, const ScheduleInput& input) {
  if (input.clear) countdown = 0;
  if (!input.enable || !input.running || input.bcid != input.start_bcid) return false;
  if (crossing - last_start < REPLAY_SPAN) return false;
  if (countdown == 0) {
    last_start = crossing;
    countdown = input.period;
    return true;
  }
  countdown--;
  return false;
}

void SelfTestModel::schedule(const Model& model) {
  const size_t count = model.crossings.size();
  const std::vector<int64_t> commits = model.commit_crossings();
  replays.clear();
  changes_.clear();
  replay_of.assign(count, -1);
  state = ScheduleState();
  for (size_t n = 0; n < count; n++) {
    const Config config = model.config_at(int64_t(n));
    const CrossingInput& in = model.crossings[n];
    ScheduleInput input;
    input.enable = config.st_enable;
    input.running = model.mode[n] != MODE_OFF;
    input.bcid = int(model.bcid[n]);
    input.start_bcid = config.st_start_bcid;
    input.period = config.st_period;
    input.clear = (in.strobe && in.resync) ||
                  std::find(commits.begin(), commits.end(), int64_t(n)) != commits.end();
    if (state.step(int64_t(n), input)) {
      Replay replay;
      replay.start = int64_t(n);
      replays.push_back(replay);
    }
    if (int64_t(n) - state.last_start < REPLAY_LENGTH) replay_of[n] = state.last_start;
  }
}

// REPLAY STIMULUS
int SelfTestModel::stimulus(const Config& config, int64_t crossing, int shadow) const {
  int x = config.shadow_baseline;
  if (crossing < 0 || size_t(crossing) >= replay_of.size() || replay_of[size_t(crossing)] < 0) return x;
  const int64_t i = crossing - replay_of[size_t(crossing)];
  return std::min(x + config.st_shape[config.st_shape_sel[shadow]][i], 16383);
}

// CHECK AND VERDICT
void SelfTestModel::judge(const Model& model) {
  const Params& params = model.params();
  const int64_t count = int64_t(model.crossings.size());
  const std::vector<int64_t> commits = model.commit_crossings();
  auto capture = [&](int64_t n) {
    if (n < count) return model.crossings[size_t(n)].capture_cycle;
    return model.crossings.back().capture_cycle + 11 * uint64_t(n - (count - 1));
  };

  for (size_t r = 0; r < replays.size(); r++) {
    Replay& replay = replays[r];
    const int64_t t0 = replay.start, t15 = t0 + REPLAY_LENGTH - 1;
    replay.verdict_cycle = capture(t0 + VERDICT_AFTER) + VERDICT_SHOWS;

    // Rule 3 settles every shadow as soon as one OFF crossing is recorded. Otherwise the
    // verdict waits for the capture of t_15 + 9, because a realignment there still counts.
    bool off = false;
    for (int64_t t = t0; t <= t15 + 1 && t < count; t++) off = off || model.mode[size_t(t)] == MODE_OFF;
    replay.decided = off || t0 + VERDICT_AFTER < count;
    if (!replay.decided) continue;

    bool committed = false;
    for (int64_t b : commits) committed = committed || (b >= t0 + 1 && b <= t15 + 8);

    // Realigning strobes from the capture of t_0 to that of t_15 + 9
    bool realigned = false;
    for (int64_t t = t0; t <= t0 + VERDICT_AFTER && t < count; t++)
      realigned = realigned || model.realign_phase[size_t(t)] >= 0;
    std::vector<Config> configs;
    for (int64_t t = t0; t <= t15; t++) configs.push_back(model.config_at(t));
    const Config& last = configs.back();

    for (int j = 0; j < SHADOWS; j++) {
      const int q = params.slot_of_index(128 + j);
      ShadowCheck& check = replay.shadow[j];
      check = ShadowCheck();
      bool suppressed = off || committed || realigned;
      for (int64_t t = t0; t <= t15 && !off; t++) {
        const size_t i = size_t(t - t0);
        if (model.acquiring[size_t(t)][size_t(q)] || configs[i].of_slot(params, q).mask) suppressed = true;
        check.hits |= uint16_t(model.hit[size_t(t)][size_t(q)] << i);
        check.keeps |= uint16_t(model.keep[size_t(t)][size_t(q)] << i);
      }
      if (!off) check.accumulator = model.accumulator_history[size_t(q)][size_t(t15)];
      check.suppressed = suppressed;
      const uint32_t expect = last.st_expect[j];
      check.mismatch = !suppressed && (check.hits != (expect & 0xFFFF) || check.keeps != (expect >> 16) ||
                                       check.accumulator < last.st_ped_low || check.accumulator > last.st_ped_high);
    }
    changes_.push_back({replay.verdict_cycle, CHANGE_VERDICT, r});
  }

  // A write that completes in cycle w shows from w + 1
  for (const ApbWrite& write : model.writes) {
    const uint32_t address = write.address & 0xFFFC;
    if (address == reg::COUNTER_CLEAR) changes_.push_back({write.cycle + 1, CHANGE_COUNTER_CLEAR, 0});
    if (address == reg::STICKY && (write.strobe & 1) && (write.data & 0x10))
      changes_.push_back({write.cycle + 1, CHANGE_STICKY_CLEAR, 0});
  }
  std::stable_sort(changes_.begin(), changes_.end(), [](const Change& a, const Change& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.kind < b.kind;
  });
}

// COUNTERS OVER TIME
SelfTestStatus SelfTestModel::status_at(uint64_t cycle) const {
  SelfTestStatus status;
  auto bump = [](uint32_t& counter) { counter = std::min<uint32_t>(counter + 1, 0xFFFF); };
  for (const Change& change : changes_) {
    if (change.cycle > cycle) break;
    switch (change.kind) {
      case CHANGE_COUNTER_CLEAR:
        status.checked = status.suppressed = 0;
        for (uint32_t& count : status.mismatch) count = 0;
        break;
      case CHANGE_STICKY_CLEAR:
        status.sticky = false;
        break;
      case CHANGE_VERDICT:
        for (int j = 0; j < SHADOWS; j++) {
          const ShadowCheck& check = replays[change.replay].shadow[j];
          bump(check.suppressed ? status.suppressed : status.checked);
          if (check.mismatch) {
            bump(status.mismatch[j]);
            status.sticky = true;
          }
        }
        break;
    }
  }
  return status;
}

uint64_t SelfTestModel::first_undecided_cycle() const {
  uint64_t first = std::numeric_limits<uint64_t>::max();
  for (const Replay& replay : replays)
    if (!replay.decided) first = std::min(first, replay.verdict_cycle);
  return first;
}

bool SelfTestModel::changes_within(uint64_t first, uint64_t last) const {
  for (const Change& change : changes_)
    if (change.cycle >= first && change.cycle <= last) return true;
  return first_undecided_cycle() <= last;
}

std::vector<std::pair<uint64_t, bool>> SelfTestModel::sticky_changes() const {
  std::vector<std::pair<uint64_t, bool>> list;
  bool level = false;
  for (const Change& change : changes_) {
    const bool now = status_at(change.cycle).sticky;
    if (now != level) list.push_back({change.cycle, now});
    level = now;
  }
  return list;
}

// EXPECTED RESULTS
SelfTestExpectation expected_results(const Params& params, const std::map<uint32_t, uint32_t>& registers,
                                     int run_mode, int64_t margin) {
  std::map<uint32_t, uint32_t> staged = registers;
  const uint32_t ctrl = staged.count(reg::ST_CTRL) ? staged[reg::ST_CTRL] : 0;
  staged[reg::ST_CTRL] = (ctrl | 1) & ~0x00FF0000u;
  const Config config = decode_config(params, staged);

  // Written and committed before the first strobe, so every value acts from crossing 0
  Model model(params);
  uint64_t cycle = 1;
  for (const auto& [address, value] : staged) model.writes.push_back({cycle++, address, value, 0xF});
  model.writes.push_back({cycle++, reg::COMMIT, 1, 0xF});
  model.writes.push_back({cycle++, reg::RUN_MODE, uint32_t(run_mode), 0xF});
  const int64_t settle = 300;
  const int64_t orbit = std::max(config.orbit_len, 1);
  const int64_t count = settle + 3 * std::max<int64_t>(orbit, 2 * REPLAY_SPAN) + 2 * REPLAY_SPAN;
  for (int64_t n = 0; n < count; n++) {
    CrossingInput input;
    input.capture_cycle = cycle + 10 + 11 * uint64_t(n);
    input.samples.assign(size_t(params.channels), 400);
    model.crossings.push_back(input);
  }
  model.run();

  SelfTestExpectation result;
  result.accumulator_low = std::numeric_limits<int64_t>::max();
  result.accumulator_high = std::numeric_limits<int64_t>::min();
  int used = 0;
  for (const Replay& replay : model.selftest.replays) {
    if (replay.start < settle || !replay.decided) continue;
    for (int j = 0; j < SHADOWS; j++) {
      const ShadowCheck& check = replay.shadow[j];
      if (check.suppressed) throw std::runtime_error("expected results: a settled replay is suppressed");
      const uint32_t word = uint32_t(check.hits) | uint32_t(check.keeps) << 16;
      if (used > 0 && word != result.expect[j])
        throw std::runtime_error("expected results: shadow " + std::to_string(j) +
                                 " gives different hit or keep bits in two settled replays");
      result.expect[j] = word;
      result.accumulator_low = std::min(result.accumulator_low, check.accumulator);
      result.accumulator_high = std::max(result.accumulator_high, check.accumulator);
    }
    used++;
  }
  if (used < 2) throw std::runtime_error("expected results: fewer than two settled replays");
  result.ped_low = uint32_t(std::max<int64_t>(result.accumulator_low - margin, 0));
  result.ped_high = uint32_t(std::min<int64_t>(result.accumulator_high + margin, 0xFFFFFF));
  return result;
}

}  // namespace dky
