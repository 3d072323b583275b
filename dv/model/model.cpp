// Crossing-by-crossing replay of a recorded run: timing, lanes, keep and events.
#include <algorithm>

#include "model.h"

namespace dky {

Model::Model(const Params& params) : params_(params) {}

Config Model::config_at(int64_t crossing) const {
  if (active_.empty()) return decode_config(params_, {});
  if (crossing < 0 || config_of_.empty()) return active_.front().second;
  const size_t index = std::min(size_t(crossing), config_of_.size() - 1);
  return active_[size_t(config_of_[index])].second;
}

std::vector<int64_t> Model::commit_crossings() const {
  std::vector<int64_t> list;
  for (size_t i = 1; i < active_.size(); i++) list.push_back(active_[i].first);
  return list;
}

int64_t Model::outstanding_at(uint64_t cycle) const {
  const int64_t started = std::lower_bound(accept_cycle_.begin(), accept_cycle_.end(), cycle) - accept_cycle_.begin();
  const int64_t done = std::lower_bound(frame_done.begin(), frame_done.end(), cycle) - frame_done.begin();
  return started - std::min(started, done);
}

uint64_t Model::capture_of(int64_t crossing) const {
  const int64_t count = int64_t(crossings.size());
  if (count == 0) return 0;
  if (crossing < count) return crossings[size_t(std::max<int64_t>(crossing, 0))].capture_cycle;
  return crossings.back().capture_cycle + 11 * uint64_t(crossing - (count - 1));
}

// A commit completes at the end of P(B + 7), the capture cycle of B + 8
uint64_t Model::commit_done(const Commit& commit) const {
  return commit.crossing < 0 ? commit.written : capture_of(commit.crossing + 8);
}

// REGISTER READBACK
// A global read samples the cycle before the access ends, a per-channel one the cycle before that
uint64_t Model::sampled_cycle(uint32_t address, uint64_t last) {
  return (address & 0xFFFC) < reg::CH_BASE ? last - 1 : last - 2;
}

uint32_t Model::register_in(uint32_t address, uint64_t cycle) const {
  // The crossing registers change at the edge that ends a capture cycle
  int64_t n = -1;
  for (size_t i = 0; i < crossings.size() && crossings[i].capture_cycle < cycle; i++) n = int64_t(i);

  // Outstanding goes up after the decision cycle, phase 1 of the accept's period, and down
  // after the cycle in which the link takes the last word
  int64_t up = 0, down = 0;
  for (uint64_t accept : accept_cycle_) up += accept + 2 < cycle;
  for (uint64_t done : frame_done) down += done < cycle;
  const uint32_t outstanding = uint32_t(std::max<int64_t>(up - down, 0));

  // Pending from the write until the commit completes, or to the end of the record when its
  // crossing B has not come yet
  bool pending = false;
  for (const Commit& commit : commits) pending = pending || (commit.written <= cycle && cycle <= commit_done(commit));
  if (commit_waiting_ && commit_waiting_cycle_ <= cycle) pending = true;

  switch (address & 0xFFFC) {
    case reg::BCID: return n < 0 ? 0 : bcid[size_t(n)];
    case reg::ORBIT: return n < 0 ? 0 : orbit[size_t(n)];
    case reg::EVENT_COUNT: return n < 0 ? 0 : event_count[size_t(n)];
    case reg::OUTSTANDING: return outstanding;
    case reg::COMMIT: return pending;
    case reg::STATUS: {
      const bool alarm = selftest.status_at(cycle).sticky || memory_alarm(cycle);
      return uint32_t(n >= 0) | uint32_t(pending) << 1 | uint32_t(n >= 0 && back_end[size_t(n)]) << 2 |
             uint32_t(alarm) << 3 | outstanding << 4 | uint32_t(of_busy(cycle)) << 9;
    }
    default: break;
  }
  if (reg_info(params_, address).direct) return of_table_read(params_, of_table_at(cycle), address);
  return 0;
}

// OPTIMAL FILTER
// The busy copy of ENABLE takes the value of crossing n at the edge that ends phase 0 of P(n)
bool Model::of_busy(uint64_t cycle) const {
  const uint64_t loaded = cycle >= 1 ? cycle - 1 : 0;
  auto later = std::lower_bound(crossings.begin(), crossings.end(), loaded,
                                [](const CrossingInput& in, uint64_t at) { return in.capture_cycle < at; });
  const int64_t n = int64_t(later - crossings.begin()) - 1;
  bool enable = false;
  if (n >= 0 && !config_of_.empty()) {
    enable = active_[size_t(config_of_[std::min(size_t(n), config_of_.size() - 1)])].second.of_enable;
  } else {
    for (const auto& [from, value] : of_unlocked_)
      if (from <= cycle) enable = value;
  }
  if (enable) return true;
  for (size_t i = 0; i < events.size() && i < accept_cycle_.size(); i++)
    if (events[i].of_enable && accept_cycle_[i] + 2 < cycle && (i >= frame_done.size() || frame_done[i] >= cycle))
      return true;
  return false;
}

OfTable Model::of_table_at(uint64_t cycle) const {
  for (size_t i = of_tables_.size(); i-- > 0;)
    if (of_tables_[i].first <= cycle) return of_tables_[i].second;
  OfTable table;
  table.set.assign(size_t(params_.channels), 0);
  return table;
}

// Direct writes in order, each refused when the filter is busy in the cycle before its last
void Model::of_pass() {
  OfTable table;
  table.set.assign(size_t(params_.channels), 0);
  of_tables_.assign(1, {0, table});
  of_refused.assign(writes.size(), 0);
  for (size_t i = 0; i < writes.size(); i++) {
    const ApbWrite& write = writes[i];
    if (!reg_info(params_, write.address).direct) continue;
    if (write.cycle >= 1 && of_busy(write.cycle - 1)) {
      of_refused[i] = 1;
      continue;
    }
    of_table_write(params_, table, write.address, write.data, write.strobe);
    of_tables_.push_back({write.cycle + 1, table});
  }
}

// A sticky bit of a memory error holds until a STICKY write that clears it ends its access
bool Model::memory_alarm(uint64_t cycle) const {
  for (const auto& [set, bit] : memory_errors) {
    if (set > cycle) continue;
    bool cleared = false;
    for (const ApbWrite& write : writes)
      cleared = cleared || ((write.address & 0xFFFC) == reg::STICKY && (write.strobe & 1) && (write.data >> bit & 1) &&
                            write.cycle >= set && write.cycle < cycle);
    if (!cleared) return true;
  }
  return false;
}

void Model::run() {
  run_record = {crossings.size(), writes.size()};
  timing_pass();
  of_pass();
  selftest.schedule(*this);
  lane_pass();
  selftest.judge(*this);
  build_events();
  trigger_pass();
  for (size_t i = 0; i < events.size() && i < frame_start.size(); i++)
    events[i].selftest = selftest.status_at(frame_start[i]).sticky;
}

// TIMING, TRIGGER AND BUFFER WRITES
void Model::timing_pass() {
  const size_t count = crossings.size();
  const int lanes = params_.lanes();
  std::map<uint32_t, uint32_t> staged;
  active_.assign(1, {0, decode_config(params_, staged)});
  config_of_.assign(count, 0);
  mode.assign(count, MODE_OFF);
  skipped.assign(count, 0);
  tp_active.assign(count, 0);
  decision.assign(count, L1A_NONE);
  bcid.assign(count, 0);
  orbit.assign(count, 0);
  cal_inject.assign(count + 300, 0);
  cal_gate_.assign(count + 300, 0);
  events.clear();
  commits.clear();
  event_count.assign(count, 0);
  back_end.assign(count, 0);
  accept_cycle_.clear();
  of_unlocked_.clear();
  accepted = rejected_mode = rejected_full = rejected_spacing = 0;

  int run_mode = MODE_OFF;
  bool commit_pending = false;
  uint64_t commit_cycle = 0;
  int64_t commit_first = -1;  // crossing F, the first whose period starts at w + 2 or later
  std::map<uint32_t, uint32_t> commit_snapshot;
  size_t next_write = 0;
  commit_waiting_ = false;

  bool cal_pending = false;
  int64_t cal_pulse = 0;
  size_t cal_window_end = 0;
  Config capture_zero;
  bool have_last_accept = false, dropped = false;
  int64_t last_accept = 0;
  std::vector<int64_t> fill(size_t(lanes), 0);
  std::vector<std::vector<uint8_t>> wrote(count, std::vector<uint8_t>(size_t(lanes), 0));
  event_counter = 0;
  bcr_misaligned = 0;

  // A capture less than a period after the previous one is a realigning strobe
  realign_phase.assign(count, -1);
  int64_t fill_from = 0;
  for (size_t n = 1; n < count; n++) {
    const uint64_t gap = crossings[n].capture_cycle - crossings[n - 1].capture_cycle;
    if (gap >= 1 && gap < 11) realign_phase[n] = int(gap) - 1;
  }

  // A commit is unlocked when no strobe came before its cycle: it copies at once
  const uint64_t first_strobe = count > 0 ? crossings[0].capture_cycle : UINT64_MAX;
  auto apply = [&](const ApbWrite& write) {
    const RegInfo info = reg_info(params_, write.address);
    const uint32_t lanes_mask = strobe_lanes(write.strobe);
    const uint32_t address = write.address & 0xFFFC;
    if (address == reg::RUN_MODE) {
      const uint32_t value = ((uint32_t(run_mode) & ~lanes_mask) | (write.data & lanes_mask)) & 3;
      if (value != 3) run_mode = int(value);
    } else if (address == reg::COMMIT) {
      if ((write.strobe & 1) && (write.data & 1)) {
        if (write.cycle <= first_strobe) {
          active_.back().second = decode_config(params_, staged);
          commits.push_back({write.cycle, -1});
          of_unlocked_.push_back({write.cycle + 1, active_.back().second.of_enable});
        } else {
          commit_pending = true;
          commit_cycle = write.cycle;
          commit_first = -1;
          commit_snapshot = staged;
        }
      }
    } else if (info.access == REG_RW && info.staged) {
      const uint32_t old = staged.count(address) ? staged[address] : info.reset;
      staged[address] = ((old & ~lanes_mask) | (write.data & lanes_mask)) & info.mask;
    }
  };

  for (size_t n = 0; n < count; n++) {
    const uint64_t capture = crossings[n].capture_cycle;

    // Register writes seen by this capture. A RUN_MODE write that completes in the capture
    // cycle itself changes the register at the edge before it, so it counts here too.
    while (next_write < writes.size() && writes[next_write].cycle < capture) apply(writes[next_write++]);
    while (next_write < writes.size() && writes[next_write].cycle == capture &&
           (writes[next_write].address & 0xFFFC) == reg::RUN_MODE)
      apply(writes[next_write++]);

    if (n == 0) capture_zero = active_.back().second;

    // A realigning strobe ends P(n - 1) before its phase 10, so word 2 of n - 7 is never
    // written. The fill counts are cleared at the end of the strobe cycle and stay 0 while the
    // lanes write the crossings before n, whose records the cut spoils.
    if (realign_phase[n] >= 0) {
      fill_from = int64_t(n);
      if (n >= 7) std::fill(wrote[n - 7].begin(), wrote[n - 7].end(), 0);
      std::fill(fill.begin(), fill.end(), 0);
    }

    // Crossing counters
    const Config& previous = active_.back().second;
    const CrossingInput& in = crossings[n];
    uint32_t natural_bcid = 0, natural_orbit = 0;
    if (n > 0) {
      natural_bcid = bcid[n - 1] + 1;
      natural_orbit = orbit[n - 1];
      if (int(natural_bcid) >= previous.orbit_len) {
        natural_bcid = 0;
        natural_orbit = (natural_orbit + 1) & 0xFFFFF;
      }
    }
    bcid[n] = natural_bcid;
    orbit[n] = natural_orbit;
    const bool strobe = in.strobe;
    if (strobe && in.resync) {
      bcid[n] = uint32_t(previous.bcid_preset);
      orbit[n] = 0;
      event_counter = 0;
      have_last_accept = false;
    } else if (strobe && in.bcr) {
      if (natural_bcid != uint32_t(previous.bcid_preset)) bcr_misaligned++;
      bcid[n] = uint32_t(previous.bcid_preset);
      orbit[n] = n > 0 ? (orbit[n - 1] + 1) & 0xFFFFF : 0;
    }
    if (strobe && in.ecr) event_counter = 0;

    // A COMMIT write that ends in the first strobe cycle copies at the edge that ends it. The
    // BCID of crossing 0 and its CAL keep the old values, everything else takes the new ones.
    if (n == 0 && next_write < writes.size() && writes[next_write].cycle == capture &&
        (writes[next_write].address & 0xFFFC) == reg::COMMIT)
      apply(writes[next_write++]);

    // Commit at the next BCID 0, or 2 * ORBIT_LEN crossings after F when BCR or RESYNC
    // commands keep the BCID from reaching 0
    if (commit_pending && commit_first < 0 && capture >= commit_cycle + 1) commit_first = int64_t(n);
    const bool search_ended = commit_first >= 0 && int64_t(n) - commit_first >= 2 * int64_t(previous.orbit_len);
    if (commit_pending && commit_first >= 0 && (bcid[n] == 0 || search_ended)) {
      active_.push_back({int64_t(n), decode_config(params_, commit_snapshot)});
      commits.push_back({commit_cycle, int64_t(n)});
      commit_pending = false;
    }
    config_of_[n] = int(active_.size() - 1);
    const Config& config = active_.back().second;
    mode[n] = run_mode;

    // Calibration and the skip, with the settings held in the capture cycle, those of the
    // crossing before. A pulse inside an earlier window starts a window of its own in place of
    // the rest.
    const Config& held = n > 0 ? active_[size_t(config_of_[n - 1])].second : capture_zero;
    const uint32_t decimation = (1u << held.ped_decim) - 1;
    skipped[n] = mode[n] == MODE_PEDESTAL && (bcid[n] & decimation) != 0;
    tp_active[n] = mode[n] == MODE_RUN && held.tp_enable;
    if (strobe && in.cal) {
      cal_pending = true;
      cal_pulse = int64_t(n) + held.cal_delay;
    }
    if (cal_pending && cal_pulse == int64_t(n)) {
      cal_inject[n] = 1;
      for (size_t t = n; t < cal_window_end; t++) cal_gate_[t] = 0;
      for (int i = 0; i < held.cal_gate; i++) cal_gate_[n + size_t(i)] = 1;
      cal_window_end = n + size_t(held.cal_gate);
      cal_pending = false;
    }

    // Level-1 accept
    if (strobe && in.l1a) {
      const uint32_t id = event_counter;
      event_counter = (event_counter + 1) & 0xFFFFFF;
      const int64_t spacing = std::max(config.min_spacing, 1);

      // Counted at phase 1 of P(n): a frame whose last word left by phase 0 no longer counts
      const bool full = outstanding_at(capture + 2) >= 16;
      if (mode[n] != MODE_RUN) {
        rejected_mode++;
        decision[n] = L1A_MODE;
        dropped = true;
      } else if (full) {
        rejected_full++;
        decision[n] = L1A_FULL;
        dropped = true;
      } else if (have_last_accept && int64_t(n) - last_accept < spacing) {
        rejected_spacing++;
        decision[n] = L1A_SPACING;
        dropped = true;
      } else {
        accepted++;
        decision[n] = L1A_ACCEPTED;
        Event event;
        const int latency = std::clamp(config.latency, 16, params_.latency_depth);
        event.id = id;
        event.trigger = int64_t(n);
        event.t0 = int64_t(n) - latency;
        int64_t event_bcid = int64_t(bcid[n]) - latency;
        uint32_t event_orbit = orbit[n];
        if (event_bcid < 0) {
          event_bcid += config.orbit_len;
          event_orbit = (event_orbit - 1) & 0xFFFFF;
        }
        event.bcid = uint32_t(event_bcid) & 0xFFF;
        event.orbit = event_orbit;
        event.window = config.w_minus_1 + 1;
        event.offset = std::min(config.offset, event.window - 1);
        event.keep_all = config.keep_all;
        event.of_enable = config.of_enable;
        event.records_only = config.of_enable && config.of_records_only;
        event.dropped_before = dropped;
        dropped = false;
        have_last_accept = true;
        last_accept = int64_t(n);
        event.lane_writing.assign(size_t(lanes), false);
        event.lane_covered.assign(size_t(lanes), false);
        for (int l = 0; l < lanes; l++) {
          const bool writing = n >= 7 && wrote[n - 7][size_t(l)];
          event.lane_writing[size_t(l)] = writing;
          event.lane_covered[size_t(l)] = writing && fill[size_t(l)] >= latency + event.offset - 6;
        }
        events.push_back(event);
        accept_cycle_.push_back(capture);
      }
    }

    event_count[n] = event_counter;

    // Buffer writes of crossing n - 6, decided in this capture cycle. A frame whose last word
    // leaves in the capture cycle itself still counts as outstanding.
    back_end[n] = mode[n] == MODE_RUN || outstanding_at(capture) > 0;
    if (n >= 6) {
      const size_t t = n - 6;
      const Config& written = active_[size_t(config_of_[t])].second;
      for (int l = 0; l < lanes; l++) {
        bool lane_gated = true;
        for (int s = 0; s < 11; s++) {
          const int slot = s * lanes + l;
          if (params_.index_of_slot(slot) >= 0 && !written.of_slot(params_, slot).mask) lane_gated = false;
        }
        const bool writes_now = mode[t] != MODE_OFF && !skipped[t] && !lane_gated && back_end[n];
        wrote[t][size_t(l)] = writes_now;
        fill[size_t(l)] = writes_now && int64_t(t) >= fill_from ? fill[size_t(l)] + 1 : 0;
      }
    }
  }

  // Writes after the last capture, for the commit state at the end of the record
  while (next_write < writes.size()) apply(writes[next_write++]);
  commit_waiting_ = commit_pending;
  commit_waiting_cycle_ = commit_cycle;
}

// SLOTS IN PEDESTAL RUNS
bool Model::processed(int64_t crossing, int slot) const {
  if (crossing < 0 || size_t(crossing) >= mode.size() || mode[size_t(crossing)] == MODE_OFF) return false;
  const int index = params_.index_of_slot(slot);
  return index >= 0 && !(skipped[size_t(crossing)] && index < 128);
}

bool Model::bypassed(int64_t crossing, int slot) const {
  const int index = params_.index_of_slot(slot);
  return processed(crossing, slot) && index < 128 && mode[size_t(crossing)] == MODE_PEDESTAL;
}

// LANE ARITHMETIC, HIT FINDER AND NEIGHBOUR KEEP
namespace {
enum Acquire { ACQ_NONE, ACQ_WAIT_LOAD, ACQ_FAST, ACQ_RELOAD };

struct SlotState {
  int prev_x = 0, since = 15;
  FilterState filter;
  bool wait_prime = false;
  int64_t last_d = 0;
  int last_tot = 0;
  int64_t last_start = -1;
  std::vector<int64_t> starts;
  size_t next_start = 0;
  Acquire acquire = ACQ_NONE;
  int64_t machine_start = -1;
  bool machine_done = true;
  int fast = 0, over_run = 0;

  // Mode and mask of the slot's previous crossing, which for a physics slot is the previous
  // one not skipped. The return looks back to the previous presented crossing, which also
  // passes over the crossing of a realignment that never presented the slot.
  int prev_mode = MODE_OFF;
  bool prev_masked = false;
  int presented_mode = MODE_OFF;

  // Return to RUN: a prime that waits for a sample that is not dropped, the noise set that
  // waits for an update that is made, and the applied updates left with noise k = 4
  bool return_pending = false, noise_set_pending = false;
  int restart_left = 0;
};

template <typename T>
using Grid = std::vector<std::vector<T>>;
}  // namespace

void Model::lane_pass() {
  const size_t count = crossings.size();
  const int slots = params_.slots();
  const int channels = params_.channels;
  std::vector<SlotState> state(static_cast<size_t>(slots));
  pedestal.assign(size_t(slots), PedestalState());
  hit_count.assign(size_t(slots), 0);
  counted_peaks.assign(size_t(slots), {});
  acquiring_now.assign(size_t(slots), false);
  accumulator_history.assign(size_t(slots), std::vector<int64_t>(count, 0));
  noise_history.assign(size_t(slots), std::vector<int32_t>(count, 0));
  restart_now.assign(size_t(slots), 0);

  auto grid8 = [&] { return Grid<uint8_t>(count, std::vector<uint8_t>(size_t(slots), 0)); };
  Grid<uint16_t> sample(count, std::vector<uint16_t>(size_t(slots), 0));
  Grid<int64_t> d_value(count, std::vector<int64_t>(size_t(slots), 0));
  Grid<int64_t> d_before(count, std::vector<int64_t>(size_t(slots), 0));
  Grid<int64_t> y_scaled(count, std::vector<int64_t>(size_t(slots), 0));
  Grid<uint8_t> sat = grid8(), pileup = grid8(), masked = grid8(), over = grid8(), prime = grid8();
  Grid<uint8_t> tot = grid8(), gate = grid8();
  acquiring = grid8();
  hit = grid8();
  spatial = grid8();
  keep = grid8();
  gated = grid8();
  updated = grid8();
  returned = grid8();
  noise_restart = grid8();
  edge_left_out.assign(count, 0);
  edge_right_out.assign(count, 0);
  edge_left_in.assign(count, 0);
  edge_right_in.assign(count, 0);
  tp_sum.assign(count, {});
  tp_marked.assign(count, {});

  // Realignment at phase p of P(n): crossing n and slots p + 2 to 10 of crossing n - 1 are
  // dropped. H(n - 1) and, in slots p + 2 to 10, H(n - 2) lose their look-ahead; slot p + 1
  // counts its peak of n - 2 but loses the hit bit. The neighbour stages of P(n) lose S(n - 4)
  // in slots p + 1 to 10 and, below phase 5, the edge inputs of n - 3. From phase 5 on, an
  // adjacent chip that realigns with us launches its bits of n - 2 p + d - 5 cycles after the
  // sample of n - 3, which reach our pins b cycles later, so with d + b < 5 - p they are taken
  // for n - 3. At phase 0 of P(B + 2) of a commit B, H(B) goes out with the edge selects of
  // B - 1.
  // The cut also ends the updates prepared from phase p of P(n) on: slots p + 6 to 10 of
  // n - 8 and max(p - 5, 0) to 5 of n - 7. Slots 6 to p + 5 of n - 7 follow an update of n - 8
  // of their slot by p + 1 cycles, too close to apply in sequence. Slots p to 10 of n are never
  // presented, so their pile-up state skips n.
  dropped = grid8();
  Grid<uint8_t> lookahead_lost = grid8(), update_cut = grid8(), update_close = grid8(), unpresented = grid8();
  Grid<uint8_t> hit_cut = grid8(), spatial_cut = grid8();
  std::vector<uint8_t> edges_lost(count, 0), left_early(count, 0), right_early(count, 0);
  for (size_t k = 2; k < count; k++) {
    const int p = realign_phase[k];
    if (p < 0) continue;
    const size_t n = k - 1;
    for (int q = 0; q < slots; q++) {
      const int s = q / params_.lanes();
      dropped[n][size_t(q)] = 1;
      unpresented[n][size_t(q)] = s >= p;
      dropped[n - 1][size_t(q)] = s >= p + 2;
      lookahead_lost[n - 1][size_t(q)] = 1;
      if (n >= 2 && s >= p + 2) lookahead_lost[n - 2][size_t(q)] = 1;
      if (n >= 2 && s == p + 1) hit_cut[n - 2][size_t(q)] = 1;
      if (n >= 4 && s >= p + 1) spatial_cut[n - 4][size_t(q)] = 1;
      if (n >= 8 && s >= p + 6) update_cut[n - 8][size_t(q)] = 1;
      if (n >= 7 && s >= std::max(p - 5, 0) && s <= 5) update_cut[n - 7][size_t(q)] = 1;
      if (n >= 7 && p + 1 < 4 && s >= 6 && s <= p + 5) update_close[n - 7][size_t(q)] = 1;
    }
    if (n >= 3 && p < 5) edges_lost[n - 3] = 1;
    const AdjacentChip& left = crossings[k].left_chip;
    const AdjacentChip& right = crossings[k].right_chip;
    if (n >= 3 && p >= 5 && left.offset + left.delay < 5 - p) left_early[n - 3] = 1;
    if (n >= 3 && p >= 5 && right.offset + right.delay < 5 - p) right_early[n - 3] = 1;
  }
  std::vector<int64_t> select_from(count);
  for (size_t t = 0; t < count; t++) select_from[t] = int64_t(t);
  for (int64_t b : commit_crossings())
    if (b >= 1 && size_t(b) + 3 < count && realign_phase[size_t(b) + 3] == 0) select_from[size_t(b)] = b - 1;

  // Slot values after the update of crossing t, also when it changed nothing
  auto record = [&](size_t t, int q) {
    const SlotState& slot = state[size_t(q)];
    const PedestalState& ped = pedestal[size_t(q)];
    accumulator_history[size_t(q)][t] = ped.accumulator;
    noise_history[size_t(q)][t] = int32_t(ped.noise);
    noise_restart[t][size_t(q)] = slot.noise_set_pending ? RESTART_WAITING : uint8_t(slot.restart_left);
  };

  // Pedestal update of crossing t, in P(t+7)
  auto update = [&](size_t t) {
    const Config config = config_at(int64_t(t));
    for (int q = 0; q < slots; q++) {
      const int index = params_.index_of_slot(q);
      if (index < 0) continue;
      SlotState& slot = state[size_t(q)];
      PedestalState& ped = pedestal[size_t(q)];
      if (mode[t] == MODE_OFF || (skipped[t] && index < 128)) {
        record(t, q);
        continue;
      }

      // An acquisition start ends a noise restart in progress. A return whose update belongs
      // to an acquisition, from its start through a wait for the load to its 64th fast update,
      // restarts nothing, because the load sets the noise.
      if (slot.next_start < slot.starts.size() && slot.starts[slot.next_start] == int64_t(t)) {
        slot.next_start++;
        slot.acquire = ACQ_WAIT_LOAD;
        slot.machine_start = int64_t(t);
        slot.machine_done = false;
        slot.fast = 0;
        slot.over_run = 0;
        slot.noise_set_pending = false;
        slot.restart_left = 0;
      }
      if (returned[t][size_t(q)] && slot.acquire == ACQ_NONE) {
        slot.noise_set_pending = true;
        slot.restart_left = 0;
      }
      const bool clean = !masked[t][size_t(q)] && !sat[t][size_t(q)] && !dropped[t][size_t(q)];
      const int64_t y = y_scaled[t][size_t(q)];

      // An update that is not made changes nothing, unless it was the load of an acquisition:
      // the next clean update that is made then loads, as after 16 over-threshold skips. A
      // noise set that it carried goes to the next update that is made, whatever its sample.
      const bool prime_load = slot.acquire == ACQ_WAIT_LOAD && prime[t][size_t(q)];
      const bool load = prime_load || (slot.acquire == ACQ_RELOAD && clean);
      const bool close = update_close[t][size_t(q)] && t > 0 && updated[t - 1][size_t(q)] && !load;
      if (update_cut[t][size_t(q)] || close) {
        if (prime_load) slot.acquire = ACQ_RELOAD;
        record(t, q);
        continue;
      }
      switch (slot.acquire) {
        case ACQ_WAIT_LOAD:
          if (prime[t][size_t(q)]) {
            pedestal_load(ped, y, config.noise_default);
            updated[t][size_t(q)] = 1;
            slot.acquire = ACQ_FAST;
          }
          break;
        case ACQ_RELOAD:
          if (clean) {
            pedestal_load(ped, y, config.noise_default);
            updated[t][size_t(q)] = 1;
            slot.acquire = ACQ_FAST;
            slot.fast = 0;
            slot.over_run = 0;
          }
          break;
        case ACQ_FAST:
          if (!clean) {
            slot.over_run = 0;
            break;
          }
          if (over[t][size_t(q)]) {
            if (++slot.over_run >= 16) slot.acquire = ACQ_RELOAD;
            break;
          }
          pedestal_update(ped, y, 4);
          updated[t][size_t(q)] = 1;
          slot.over_run = 0;
          if (++slot.fast == 64) {
            slot.acquire = ACQ_NONE;
            slot.machine_done = true;
          }
          break;
        case ACQ_NONE: {
          const int decim = (1 << config.ped_decim) - 1;
          const int k = std::clamp(config.ped_k, 4, 12);
          bool apply = clean && !cal_gate_[t] && (bcid[t] & uint32_t(decim)) == 0;
          if (apply && gate[t][size_t(q)]) {
            gated[t][size_t(q)] = 1;
            apply = false;
          }
          if (apply) {
            pedestal_update(ped, y, k, slot.restart_left > 0 ? 4 : k);
            updated[t][size_t(q)] = 1;
          }

          // The update of the return sets the noise whether it is applied or skipped
          if (slot.noise_set_pending) {
            ped.noise = config.noise_default;
            ped.noise_remainder = 8;
            slot.noise_set_pending = false;
            slot.restart_left = 64;
          } else if (apply && slot.restart_left > 0) {
            slot.restart_left--;
          }
          break;
        }
      }
      record(t, q);
    }
  };

  auto s_at = [&](int64_t t, int q) { return t >= 0 && size_t(t) < count ? spatial[size_t(t)][size_t(q)] : uint8_t(0); };
  auto over_at = [&](int64_t t, int q) { return t >= 0 && size_t(t) < count ? over[size_t(t)][size_t(q)] : uint8_t(0); };

  for (size_t n = 0; n < count + 3; n++) {
    if (n >= 8 && n - 8 < count) update(n - 8);

    // Crossing n: capture, filter, over-threshold
    if (n < count) {
      const Config config = config_at(int64_t(n));
      const bool running = mode[n] != MODE_OFF;
      // Leaving OFF starts no acquisition in a gated lane
      std::vector<uint8_t> lane_gated(size_t(params_.lanes()), 1);
      for (int q = 0; q < slots; q++)
        if (params_.index_of_slot(q) >= 0 && !config.of_slot(params_, q).mask) lane_gated[size_t(q % params_.lanes())] = 0;
      if (realign_phase[n] >= 0)
        for (SlotState& slot : state) slot.last_tot = 0;
      for (int q = 0; q < slots; q++) {
        const int index = params_.index_of_slot(q);
        if (index < 0) {
          masked[n][size_t(q)] = 1;
          continue;
        }
        SlotState& slot = state[size_t(q)];
        const ChannelConfig& ch = config.of_slot(params_, q);
        int x;
        if (index < 128) {
          x = crossings[n].samples[size_t(index)];
        } else {
          x = selftest.stimulus(config, int64_t(n), index - 128);
        }
        sample[n][size_t(q)] = uint16_t(x);
        masked[n][size_t(q)] = ch.mask;

        // A physics slot of a skipped crossing is not presented and forms nothing
        if (skipped[n] && index < 128) {
          acquiring[n][size_t(q)] = slot.last_start >= 0 && (slot.last_start > slot.machine_start || !slot.machine_done);
          continue;
        }
        if (!unpresented[n][size_t(q)]) {
          const bool rise = x - slot.prev_x > config.pileup_step;
          pileup[n][size_t(q)] = rise && slot.since + 1 <= config.pileup_window;
          slot.since = rise ? 0 : std::min(slot.since + 1, 15);
          slot.prev_x = x;
        }
        sat[n][size_t(q)] = x >= config.sat_level;
        const bool presented = !unpresented[n][size_t(q)];
        const int before_mode = slot.prev_mode, before_presented = slot.presented_mode;
        const bool before_masked = slot.prev_masked;
        slot.prev_mode = mode[n];
        slot.prev_masked = ch.mask;
        if (presented) slot.presented_mode = mode[n];

        // A return carried past a dropped sample is taken only by a sample in RUN
        if (presented && mode[n] != MODE_RUN) slot.return_pending = false;
        if (!running) continue;

        // Acquisition start and return against the slot's previous presented crossing
        const bool lane_on = !lane_gated[size_t(q % params_.lanes())];
        const bool leaving_off = before_mode == MODE_OFF && lane_on;
        const bool start = leaving_off || (!ch.mask && before_masked);
        if (start) {
          slot.wait_prime = true;
          slot.last_start = int64_t(n);
          slot.starts.push_back(int64_t(n));
        }
        if (index < 128 && presented && mode[n] == MODE_RUN && before_presented == MODE_PEDESTAL && lane_on)
          slot.return_pending = true;

        // A dropped slot keeps its filter state and any prime it waits for
        if (dropped[n][size_t(q)]) {
          acquiring[n][size_t(q)] = slot.last_start >= 0 && (slot.last_start > slot.machine_start || !slot.machine_done);
          continue;
        }

        // Physics slots bypass the filter in PEDESTAL, and an acquisition prime there leaves
        // the filter state alone. The return primes whatever the mask and saturation.
        const bool bypass = index < 128 && mode[n] == MODE_PEDESTAL;
        const bool acquisition_prime = slot.wait_prime && !ch.mask && !sat[n][size_t(q)];
        int64_t y;
        if (bypass) {
          y = int64_t(x) << 8;
        } else if (acquisition_prime || slot.return_pending) {
          y = int64_t(x) << 8;
          slot.filter.x1 = x;
          slot.filter.y1 = y;
        } else {
          y = filter_step(slot.filter, x, ch.coef_a, ch.coef_b, ch.coef_g);
        }
        if (acquisition_prime) {
          slot.wait_prime = false;
          prime[n][size_t(q)] = 1;
        }
        if (slot.return_pending) {
          slot.return_pending = false;
          returned[n][size_t(q)] = 1;
        }
        const PedestalState& ped = pedestal[size_t(q)];
        y_scaled[n][size_t(q)] = y << 2;
        const int64_t d = (y << 2) - ped.accumulator;
        int64_t threshold = int64_t(ch.thr_counts) << 10;
        if (ch.noise_mode) threshold = (int64_t(ch.thr_mult) * (ped.noise + (ped.noise >> 2))) >> 4;
        over[n][size_t(q)] = d > threshold && !ch.mask;
        tot[n][size_t(q)] = over[n][size_t(q)] ? uint8_t(std::min(slot.last_tot + 1, 15)) : 0;
        d_value[n][size_t(q)] = d;
        d_before[n][size_t(q)] = slot.last_d;
        slot.last_d = d;
        slot.last_tot = tot[n][size_t(q)];
        acquiring[n][size_t(q)] = slot.last_start >= 0 && (slot.last_start > slot.machine_start || !slot.machine_done);
      }

      // Tower sums of crossing n. A slot that a realignment drops counts as masked.
      if (tp_active[n]) {
        std::vector<uint32_t>& sums = tp_sum[n];
        std::vector<uint8_t>& marks = tp_marked[n];
        sums.assign(size_t(params_.towers()), 0);
        marks.assign(size_t(params_.towers()), 0);
        for (int q = 0; q < channels; q++) {
          const ChannelConfig& ch = config.of_slot(params_, q);
          const bool qualified = !ch.mask && ch.tp_enable && !dropped[n][size_t(q)] &&
                                 !tp_slot_lost(int64_t(n), q) && !acquiring[n][size_t(q)];
          if (!qualified) continue;
          const int64_t d = d_value[n][size_t(q)] >> 10;
          if (d >= config.tp_threshold) sums[size_t(q / 4)] += uint32_t(d);
          marks[size_t(q / 4)] |= sat[n][size_t(q)];
        }
      }
    }

    // Crossing n - 1: final hit bits, spatial OR, edge outputs. The look-ahead needs crossing
    // n, so a crossing followed by an OFF crossing never gets final hit bits.
    if (n >= 1 && n - 1 < count && mode[n - 1] != MODE_OFF) {
      const size_t t = n - 1;
      const Config config = config_at(int64_t(t));
      for (int q = 0; q < slots; q++) {
        const bool next_processed = n < count && processed(int64_t(n), q);
        if (params_.index_of_slot(q) < 0 || !over[t][size_t(q)] || !next_processed || lookahead_lost[t][size_t(q)]) continue;
        const int64_t d = d_value[t][size_t(q)];
        const bool next_over = next_processed && over[n][size_t(q)];
        const bool peak = d >= d_before[t][size_t(q)] && d > d_value[n][size_t(q)];
        const int t_tot = tot[t][size_t(q)];
        const bool tot_ok = config.min_tot == 0 || t_tot >= config.min_tot || (next_over && t_tot + 1 >= config.min_tot);
        const bool found = (!config.peak_only || peak) && tot_ok;
        if (acquiring[t][size_t(q)]) continue;
        hit[t][size_t(q)] = found && !hit_cut[t][size_t(q)];
        if (peak) counted_peaks[size_t(q)].push_back(int64_t(t));
      }
      if (!edges_lost[t] && !skipped[t]) {
        edge_left_in[t] = crossings[left_early[t] ? t + 1 : t].edge_left;
        edge_right_in[t] = crossings[right_early[t] ? t + 1 : t].edge_right;
      }
      for (int q = 0; q < slots; q++) {
        const int index = params_.index_of_slot(q);
        if (index < 0 || (skipped[t] && index < 128)) continue;
        uint8_t s = hit[t][size_t(q)];
        const ChannelConfig& ch = config.of_slot(params_, q);
        for (int i = 0; i < params_.neighbors; i++) {
          const int entry = ch.neighbors[i];
          if (index < 128) {
            if (entry < channels) s |= hit[t][size_t(entry)];
            else if (entry >= 0xE0 && entry <= 0xE7) s |= edge_left_in[t] >> (entry - 0xE0) & 1;
            else if (entry >= 0xE8 && entry <= 0xEF) s |= edge_right_in[t] >> (entry - 0xE8) & 1;
          } else if (entry >= 128 && entry < 132) {
            s |= hit[t][size_t(params_.slot_of_index(entry))];
          }
        }
        spatial[t][size_t(q)] = spatial_cut[t][size_t(q)] ? 0 : s;
      }
      const Config selects = config_at(select_from[t]);
      for (int i = 0; i < 8; i++) {
        const int left = selects.edge_left[i], right = selects.edge_right[i];
        if ((left & 0x80) && (left & 0x7F) < channels) edge_left_out[t] |= uint8_t(hit[t][size_t(left & 0x7F)] << i);
        if ((right & 0x80) && (right & 0x7F) < channels) edge_right_out[t] |= uint8_t(hit[t][size_t(right & 0x7F)] << i);
      }
    }

    // Crossing n - 2: keep; crossing n - 3: gate
    if (n >= 2 && n - 2 < count) {
      const size_t t = n - 2;
      const bool keep_all = config_at(int64_t(t)).keep_all;
      for (int q = 0; q < slots; q++) {
        if (params_.index_of_slot(q) < 0 || masked[t][size_t(q)] || dropped[t][size_t(q)] || !processed(int64_t(t), q)) continue;
        keep[t][size_t(q)] = s_at(int64_t(t) - 1, q) | s_at(int64_t(t), q) | s_at(int64_t(t) + 1, q) | keep_all;
      }
    }
    if (n >= 3 && n - 3 < count) {
      const int64_t t = int64_t(n) - 3;
      for (int q = 0; q < slots; q++) {
        uint8_t g = 0;
        for (int64_t u = t - 2; u <= t + 2; u++) g |= s_at(u, q) | over_at(u, q);
        gate[size_t(t)][size_t(q)] = g;
      }
    }
  }

  // The updates of the last crossings come after the end of the record
  for (size_t t = count >= 5 ? count - 5 : 0; t < count; t++)
    for (int q = 0; q < slots; q++)
      if (params_.index_of_slot(q) >= 0) record(t, q);

  for (int q = 0; q < slots; q++) {
    const SlotState& slot = state[size_t(q)];
    hit_count[size_t(q)] = hit_count_at(q, UINT64_MAX);
    acquiring_now[size_t(q)] = slot.last_start >= 0 && (slot.last_start > slot.machine_start || !slot.machine_done);
    restart_now[size_t(q)] = slot.noise_set_pending ? RESTART_WAITING : uint8_t(slot.restart_left);
  }
  samples = std::move(sample);
  saturated = std::move(sat);
  pileups = std::move(pileup);
}

// HIT COUNTERS
uint64_t Model::count_cycle(int slot, int64_t crossing) const {
  const uint64_t period = crossings[size_t(crossing) + 1].capture_cycle + 1;
  return period + uint64_t(slot / params_.lanes()) + 10;
}

// A write clears at the end of cycle c - 2 of its access, and a count at that edge is lost
uint32_t Model::hit_count_at(int slot, uint64_t cycle) const {
  const int index = params_.index_of_slot(slot);
  if (index < 0) return 0;
  const uint32_t address = reg::lane_value(index, reg::CH_HIT_COUNT);
  std::vector<uint64_t> clears;
  for (const ApbWrite& write : writes)
    if ((write.address & 0xFFFC) == address && write.cycle >= 2 && write.cycle - 2 < cycle) clears.push_back(write.cycle - 2);
  std::sort(clears.begin(), clears.end());

  uint32_t value = 0;
  size_t next = 0;
  for (int64_t t : counted_peaks[size_t(slot)]) {
    const uint64_t at = count_cycle(slot, t);
    if (at >= cycle) break;
    bool lost = false;
    for (; next < clears.size() && clears[next] <= at; next++) {
      value = 0;
      lost = clears[next] == at;
    }
    if (!lost && value < 0xFFFF) value++;
  }
  if (next < clears.size()) value = 0;
  return value;
}

// DERANDOMIZER OCCUPANCY
std::vector<int> Model::lane_items() const {
  std::vector<int> items(size_t(params_.lanes()), 0);
  for (const Event& event : events)
    for (const ShippedChannel& ch : event.shipped) items[size_t(ch.channel % params_.lanes())] += event.window;
  return items;
}

// Never above the occupancy from c - 4 on, and from c + 8 on at least the occupancy from c up
// to eight cycles back
std::pair<int, int> Model::high_water_bounds(uint64_t c, uint64_t x, const std::function<int(uint64_t)>& occupancy) {
  int low = 0, high = 0;
  for (uint64_t cycle = c >= 4 ? c - 4 : 0; cycle <= x; cycle++) high = std::max(high, occupancy(cycle));
  for (uint64_t cycle = c; x >= 8 && cycle <= x - 8; cycle++) low = std::max(low, occupancy(cycle));
  return {low, high};
}

// EVENT BUILDING
void Model::build_events() {
  const int lanes = params_.lanes();
  const int64_t count = int64_t(crossings.size());
  for (size_t e = 0; e < events.size(); e++) {
    Event& event = events[e];
    event.shipped.clear();
    event.partial = false;
    for (int l = 0; l < lanes; l++) {
      if (event.lane_writing[size_t(l)] && !event.lane_covered[size_t(l)]) event.partial = true;
      if (!event.lane_covered[size_t(l)]) continue;
      for (int s = 0; s < 11; s++) {
        const int q = s * lanes + l;
        if (q >= params_.channels || event.t0 < 0 || event.t0 >= count || !keep[size_t(event.t0)][size_t(q)]) continue;
        ShippedChannel ch;
        ch.channel = q;
        ch.saturated = false;
        ch.pileup = false;
        for (int i = 0; i < event.window; i++) {
          const int64_t t = event.t0 - event.offset + i;
          if (t < 0 || t >= count) continue;
          ch.samples.push_back(samples[size_t(t)][size_t(q)]);
          ch.saturated = ch.saturated || saturated[size_t(t)][size_t(q)];
          ch.pileup = ch.pileup || pileups[size_t(t)][size_t(q)];
        }
        event.shipped.push_back(ch);
      }
    }
    std::sort(event.shipped.begin(), event.shipped.end(),
              [](const ShippedChannel& a, const ShippedChannel& b) { return a.channel < b.channel; });

    // Records with the direct registers held after the decision cycle, which no write changes
    // until the frame has left. A write that ends in the decision cycle itself is taken.
    if (event.of_enable) {
      const OfTable table = of_table_at(accept_cycle_[e] + 3);
      for (ShippedChannel& ch : event.shipped) ch.record = of_record(table, ch).word;
    }
  }
}

}  // namespace dky
