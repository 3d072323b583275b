// Clock, stimulus sources and monitors of the top-level testbench.
#include "harness.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <utility>

#include "Vdky_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace dky {

// BUILD PARAMETERS
// Taken from -DDKY_NUM_CHANNELS and friends when given, else from the sample port width,
// which tells the default and minimum builds apart.
Params build_params() {
  Params params;
  constexpr int sample_bits = int(sizeof(std::declval<Vdky_top&>().adc_sample)) * 8;
#ifdef DKY_NUM_CHANNELS
  params.channels = DKY_NUM_CHANNELS;
#else
  params.channels = sample_bits / 14;
#endif
  const bool reduced = params.channels <= 32;
#ifdef DKY_NUM_NEIGHBORS
  params.neighbors = DKY_NUM_NEIGHBORS;
#else
  params.neighbors = reduced ? 4 : 8;
#endif
#ifdef DKY_LATENCY_DEPTH
  params.latency_depth = DKY_LATENCY_DEPTH;
#else
  params.latency_depth = reduced ? 128 : 512;
#endif
  if ((params.channels * 14 + 31) / 32 * 32 != sample_bits)
    throw Failure("build parameters disagree with the width of adc_sample");
  return params;
}

// TOWER MAP
TowerMap::TowerMap(const Params& params) {
  rows = params.channels >= 64 ? 8 : 4;
  // A channel count that does not fill the map leaves the end of the last row empty
  columns = (params.channels + rows - 1) / rows;
  entries.assign(size_t(params.channels), std::vector<uint8_t>(8, 0xFF));
  physics_neighbors.assign(size_t(params.channels), {});
  for (int channel = 0; channel < params.channels; channel++) {
    const int row = channel / columns, column = channel % columns;
    int used = 0;
    for (int dr = -1; dr <= 1; dr++) {
      for (int dc = -1; dc <= 1; dc++) {
        if ((dr == 0 && dc == 0) || (params.neighbors == 4 && dr != 0 && dc != 0)) continue;
        const int r = row + dr, c = column + dc;
        if (r < 0 || r >= rows) continue;
        uint8_t entry;
        if (c >= 0 && c < columns && r * columns + c >= params.channels) continue;
        if (c < 0) {
          entry = uint8_t(0xE0 + r);
        } else if (c >= columns) {
          entry = uint8_t(0xE8 + r);
        } else {
          entry = uint8_t(r * columns + c);
          physics_neighbors[size_t(channel)].push_back(r * columns + c);
        }
        entries[size_t(channel)][size_t(used++)] = entry;
      }
    }
  }
}

uint32_t neighbor_entries_word(const std::vector<uint8_t>& entries, int word) {
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) value |= uint32_t(entries[size_t(4 * word + i)]) << (8 * i);
  return value;
}

uint32_t TowerMap::neighbor_word(int channel, int word) const {
  return neighbor_entries_word(entries[size_t(channel)], word);
}

// Entry i of EDGE_LEFT names row i of the first column, EDGE_RIGHT row i of the last
uint32_t TowerMap::edge_word(bool left, int word) const {
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) {
    const int row = 4 * word + i;
    if (row >= rows) continue;
    const int channel = row * columns + (left ? 0 : columns - 1);
    if (channel >= int(entries.size())) continue;
    value |= (0x80u | uint32_t(channel)) << (8 * i);
  }
  return value;
}

// ADC BANK
AdcBank::AdcBank(const Params& params, const TowerMap& map, Random& random)
    : params_(params), map_(map), random_(random) {
  for (int c = 0; c < params.channels; c++) baseline.push_back(300 + random.range(0, 200) + random.uniform());
  pulses.assign(size_t(params.channels), {});
  seeds.assign(size_t(params.channels), {});
}

// Two-sample rise, then an exponential tail that the pole-zero filter cancels
double AdcBank::shape(int64_t index) const {
  if (index < 0) return 0;
  if (index == 0) return 0.55;
  return std::pow(tail, double(index - 1));
}

double AdcBank::true_baseline(int channel, int64_t crossing) const {
  const double phase = 2 * M_PI * double(crossing) / drift_period + double(channel);
  return baseline[size_t(channel)] + drift_amplitude * std::sin(phase) + drift_slope * double(crossing);
}

void AdcBank::add_pulse(int channel, int64_t crossing, double amplitude) {
  pulses[size_t(channel)].push_back({crossing, amplitude});
}

std::vector<uint16_t> AdcBank::sample(int64_t crossing) {
  const int channels = params_.channels;
  if (seed_probability > 0) {
    for (int c = 0; c < channels; c++) {
      if (!random_.chance(seed_probability)) continue;
      const double amplitude = seed_low + (seed_high - seed_low) * random_.uniform();
      add_pulse(c, crossing, amplitude);
      seeds[size_t(c)].push_back(crossing);
      for (int n : map_.physics_neighbors[size_t(c)]) add_pulse(n, crossing, share * amplitude);
    }
  }
  if (pileup_probability > 0)
    for (int c = 0; c < channels; c++)
      if (random_.chance(pileup_probability))
        add_pulse(c, crossing, random_.chance(0.2) ? 20000 : 2000 + 3000 * random_.uniform());

  std::vector<uint16_t> out(static_cast<size_t>(channels));
  for (int c = 0; c < channels; c++) {
    double value = true_baseline(c, crossing) + random_.gaussian(noise_rms);
    auto& list = pulses[size_t(c)];
    for (size_t i = 0; i < list.size();) {
      const int64_t age = crossing - list[i].start;
      if (age > 200) {
        list.erase(list.begin() + long(i));
        continue;
      }
      value += list[i].amplitude * shape(age);
      i++;
    }
    out[size_t(c)] = uint16_t(std::clamp(std::lround(value), 0L, 16383L));
    auto found = forced.find({c, crossing});
    if (found != forced.end()) out[size_t(c)] = found->second;
  }
  return out;
}

// BENCH
Bench::Bench(VerilatedContext* context, const Params& build, uint64_t seed)
    : params(build), seed(seed), random(seed), map(build), adc(params, map, random), model(build), context_(context) {
  top = new Vdky_top(context, "top");
  stop_on_error = context->commandArgsPlusMatch("stop_on_error")[0] != '\0';
  top->clk = 0;
  top->rst_n = 0;
  top->test_mode = 0;
  top->adc_strobe = 0;
  top->fcmd_bcr = top->fcmd_ecr = top->fcmd_resync = top->fcmd_cal = top->fcmd_l1a = 0;
  top->apb_psel = top->apb_penable = top->apb_pwrite = 0;
  top->apb_paddr = 0;
  top->apb_pwdata = 0;
  top->apb_pstrb = 0;
  top->apb_pprot = 0;
  top->link_ready = 0;
  top->edge_left_in = top->edge_right_in = 0;
  for (int w = 0; w < int(sizeof(top->adc_sample) / 4); w++) top->adc_sample[w] = 0;

  // A falling edge on rst_n, so that the asynchronous reset takes effect before the first clock.
  // Test mode passes the pin to the synchronised reset, whose random start value may already
  // be low and would then give the flops behind it no edge.
  top->test_mode = 1;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();
  top->test_mode = 0;
  top->eval();
}

Bench::~Bench() {
  top->final();
#if VM_COVERAGE
  // Written before the model is deleted, because the counters live in it
  context_->coveragep()->write(context_->coverageFilename());
#endif
  delete top;
}

void Bench::error(const std::string& message) {
  errors++;
  if (errors <= 30) std::printf("error: cycle %llu: %s\n", (unsigned long long)cycle, message.c_str());
  if (stop_on_error) throw Failure("stopped at the first error");
}

// STIMULUS PER CROSSING
void Bench::generate(int64_t crossing) {
  if (int64_t(model.crossings.size()) > crossing) return;

  // A check that cuts the record back to the captured crossings drops the next one, whose
  // samples may already be on the port, so its input is put back rather than drawn again
  if (crossing == ahead_crossing_ && int64_t(model.crossings.size()) == crossing) {
    model.crossings.push_back(ahead_);
    return;
  }
  CrossingInput input;
  input.capture_cycle = strobing_ ? capture_cycle(crossing) : 0;
  input.samples = adc.sample(crossing);
  for (int i = 0; i < 8; i++) {
    if (i < map.rows && random.chance(edge_probability)) input.edge_left |= uint8_t(1 << i);
    if (i < map.rows && random.chance(edge_probability)) input.edge_right |= uint8_t(1 << i);
  }
  auto edges = scripted_edges.find(crossing);
  if (edges != scripted_edges.end()) {
    input.edge_left = edges->second.first;
    input.edge_right = edges->second.second;
  }
  if (adjacent_quiet && adjacent_quiet(crossing)) input.edge_left = input.edge_right = 0;
  ahead_ = input;
  ahead_crossing_ = crossing;
  model.crossings.push_back(input);
}

void Bench::drive_samples(int64_t crossing) {
  generate(crossing);
  const auto& samples = model.crossings[size_t(crossing)].samples;
  const int words = int(sizeof(top->adc_sample) / 4);
  for (int w = 0; w < words; w++) top->adc_sample[w] = 0;
  for (int c = 0; c < params.channels; c++) {
    const uint32_t value = samples[size_t(c)] & 0x3FFF;
    const int bit = 14 * c;
    top->adc_sample[bit / 32] |= value << (bit % 32);
    if (bit % 32 > 18) top->adc_sample[bit / 32 + 1] |= value >> (32 - bit % 32);
  }
}

void Bench::decide_commands(CrossingInput& input, int64_t crossing) {
  auto found = scripted.find(crossing);
  if (found != scripted.end()) {
    input.bcr = found->second.bcr;
    input.ecr = found->second.ecr;
    input.resync = found->second.resync;
    input.cal = found->second.cal;
    input.l1a = found->second.l1a;
  }
  if (bcr_at_orbit_wrap && crossing > 0 && bcid_ == 0) input.bcr = true;
  if (l1a_rate > 0 && crossing - last_l1a_ >= l1a_min_spacing && random.chance(l1a_rate)) input.l1a = true;
  if (input.resync) bcid_ = 0;
  if (input.l1a) {
    last_l1a_ = crossing;
    l1a_crossings.push_back(crossing);
  }
  bcid_ = bcid_ + 1 >= orbit_length ? 0 : bcid_ + 1;
}

void Bench::start_strobes() {
  strobing_ = true;
  rebase_pending_ = false;
  silent_crossings.clear();
  first_strobe_ = cycle + STROBE_LEAD;
  if (first_strobe_ < model.reset_release_cycle + STROBE_LEAD)
    throw Failure("first strobe at the pins before the first cycle after reset");
  adjacent_.lock(first_strobe_);
  model.crossings.clear();
  ahead_crossing_ = -1;
  drive_samples(0);
  model.crossings[0].capture_cycle = first_strobe_;
}

// CLOCK
bool Bench::ready_now() {
  switch (ready_pattern) {
    case READY_ALWAYS: return true;
    case READY_EIGHT_OF_ELEVEN: return cycle % 11 < 8;
    case READY_RANDOM: return random.chance(ready_probability);
    case READY_STALLED: return false;
  }
  return true;
}

void Bench::step() {
  if (cycle >= budget) throw Failure("watchdog: cycle budget of " + std::to_string(budget) + " cycles spent");
  if (context_->gotError()) throw Failure("assertion failed in the design");

  // Captures and samples
  if (rebase_pending_ && cycle == rebase_cycle_) {
    first_strobe_ = rebase_first_;
    rebase_pending_ = false;
    drive_samples(last_capture_ + 1);
  }
  if (strobing_ && cycle >= first_strobe_) {
    const uint64_t since = cycle - first_strobe_;
    const AdjacentChip left{left_offset, left_delay}, right{right_offset, right_delay};
    if (!AdjacentChips::tolerated(left) || !AdjacentChips::tolerated(right))
      throw Failure("adjacent chips outside the strobe offset and board delay that the specification tolerates");
    if (since % 11 == 0) {
      const int64_t crossing = int64_t(since / 11);
      generate(crossing);
      last_capture_ = crossing;
      model.crossings[size_t(crossing)].left_chip = left;
      model.crossings[size_t(crossing)].right_chip = right;
    } else if (since % 11 == 1) {
      drive_samples(last_capture_ + 1);
    }
    adjacent_.drive(cycle, left, right, model.crossings, top->edge_left_in, top->edge_right_in);
  }
  drive_strobe();

  // APB and link inputs
  top->apb_psel = apb_sel_;
  top->apb_penable = apb_enable_;
  top->apb_pwrite = apb_write_;
  top->apb_paddr = uint16_t(apb_address_);
  top->apb_pwdata = apb_data_;
  top->apb_pstrb = uint8_t(apb_strobe_);
  top->apb_pprot = 0;
  top->link_ready = ready_now();
  for (auto& hook : cycle_hooks) hook(*this);

  top->eval();
  monitor();

  top->clk = 1;
  top->eval();
  context_->timeInc(1);
  top->clk = 0;
  top->eval();
  context_->timeInc(1);
  cycle++;
}

// Strobe and fast commands at the pins for the cycle in which the block sees them
void Bench::drive_strobe() {
  top->adc_strobe = 0;
  top->fcmd_bcr = top->fcmd_ecr = top->fcmd_resync = top->fcmd_cal = top->fcmd_l1a = 0;
  if (!strobing_) return;
  if (cycle >= first_strobe_ && stray_strobes.count(cycle) && stray_driven_ != cycle)
    throw Failure("stray strobe of cycle " + std::to_string(cycle) + " placed after its cycle at the pins");
  const uint64_t seen = cycle + STROBE_LEAD;
  const uint64_t first = rebase_pending_ && seen >= rebase_cycle_ ? rebase_first_ : first_strobe_;
  if (seen < first) return;
  if (stray_strobes.count(seen)) {
    top->adc_strobe = 1;
    stray_driven_ = seen;
  }
  const uint64_t since = seen - first;
  if (since % 11) return;

  const int64_t crossing = int64_t(since / 11);
  generate(crossing);
  CrossingInput& input = model.crossings[size_t(crossing)];
  input.capture_cycle = seen;
  if (silent_crossings.count(crossing)) {
    input.strobe = false;
    bcid_ = bcid_ + 1 >= orbit_length ? 0 : bcid_ + 1;
  } else {
    decide_commands(input, crossing);
    top->adc_strobe = 1;
    top->fcmd_bcr = input.bcr;
    top->fcmd_ecr = input.ecr;
    top->fcmd_resync = input.resync;
    top->fcmd_cal = input.cal;
    top->fcmd_l1a = input.l1a;
    if (input.bcr || input.resync) bcid_set_since_commit = true;
  }

  // A cut of the record before the capture puts this input back
  if (crossing == ahead_crossing_) ahead_ = input;
}

void Bench::steps(uint64_t count) {
  for (uint64_t i = 0; i < count; i++) step();
}

// MONITORS
void Bench::monitor() {
  pready_ = top->apb_pready;
  pslverr_ = top->apb_pslverr;
  prdata_ = top->apb_prdata;

  // Trigger-primitive port, every cycle
  const bool tp_valid = top->tp_valid, tp_first = top->tp_first;
  const uint32_t tp_data = top->tp_data;
  if (tp_valid || tp_first || tp_data) tp_seen_.push_back({cycle, tp_valid, tp_first, tp_data});
  if (tp_valid) tp_words_.push_back({cycle, period_phase(), tp_data, tp_first});

  // A reset that reset() did not drive leaves the record behind: from there on only zeros are
  // expected until the next reset()
  if (!top->rst_n && !resetting_ && tp_record_valid_) {
    check_trigger_primitives();
    tp_record_valid_ = false;
  }

  // Link protocol and frame assembly
  if (!top->rst_n) {
    link_waiting_ = false;
    return;
  }
  const bool valid = top->link_valid, ready = top->link_ready, last = top->link_last;
  const uint32_t data = top->link_data;
  if (link_waiting_ && (!valid || data != link_data_held_ || last != link_last_held_)) {
    protocol_errors++;
    error("link: valid, data or last changed before the word was taken");
  }
  if (valid && ready) {
    if (link_words_.empty()) link_first_cycle_ = cycle;
    link_words_.push_back(data);
    if (last) {
      Frame frame;
      frame.words = std::move(link_words_);
      frame.done_cycle = cycle;
      frame.valid = decode_frame(params, frame.words, frame.decoded, frame.error);
      if (!frame.valid) error("frame " + std::to_string(frames.size()) + ": " + frame.error);
      model.frame_done.push_back(cycle);
      model.frame_start.push_back(link_first_cycle_);
      frames.push_back(std::move(frame));
      link_words_.clear();
    }
  }
  link_waiting_ = valid && !ready;
  link_data_held_ = data;
  link_last_held_ = last;

  // Edge outputs and calibration pulse, one value per period
  if (strobing_ && cycle > first_strobe_) {
    const uint64_t since = cycle - first_strobe_ - 1;
    const int64_t period = int64_t(since / 11);
    const int phase = cycle == cut_start_cycle_ ? 0 : int(since % 11);
    const uint8_t left = top->edge_left_out, right = top->edge_right_out, cal = top->cal_inject;
    if (phase == 0) {
      period_left_ = left;
      period_right_ = right;
      period_cal_ = cal;
      if (period >= 3) {
        edge_left_seen[period - 3] = left;
        edge_right_seen[period - 3] = right;
      }
      cal_seen[period] = cal;
    } else if (left != period_left_ || right != period_right_ || cal != period_cal_) {
      if (++period_changes <= 5) error("edge output or cal_inject changed inside a period");
    }
  }
}

// RESET
void Bench::assert_reset_outputs() {
  if (top->apb_pready || top->apb_prdata || top->apb_pslverr) error("APB response not idle in reset");
  if (top->link_valid || top->link_last || top->link_data) error("link not idle in reset");
  if (top->edge_left_out || top->edge_right_out || top->cal_inject || top->alarm)
    error("edge, cal_inject or alarm not zero in reset");
  if (top->tp_valid || top->tp_first || top->tp_data) error("trigger-primitive port not idle in reset");
}

// The block unlocks, so the record of the model starts again after a reset
void Bench::reset(int cycles, bool access_in_reset) {
  check_trigger_primitives();
  resetting_ = true;
  strobing_ = false;
  rebase_pending_ = false;
  adjacent_.unlock();
  silent_crossings.clear();
  last_capture_ = -1;
  last_l1a_ = -1000000;
  bcid_ = 0;
  commit_written = false;
  bcid_set_since_commit = false;
  model.crossings.clear();
  ahead_crossing_ = -1;
  model.writes.clear();
  model.frame_done.clear();
  model.frame_start.clear();
  frames.clear();
  link_words_.clear();
  link_waiting_ = false;
  l1a_crossings.clear();
  scripted.clear();
  scripted_edges.clear();
  edge_left_seen.clear();
  edge_right_seen.clear();
  cal_seen.clear();
  top->rst_n = 0;
  if (!apb_held_) {
    apb_sel_ = apb_enable_ = access_in_reset;
    apb_write_ = false;
    apb_address_ = reg::ID;
  }
  for (int i = 0; i < cycles; i++) {
    step();
    top->eval();
    assert_reset_outputs();
  }
  top->rst_n = 1;
  model.reset_release_cycle = cycle + 2;
  if (!apb_held_) apb_sel_ = apb_enable_ = false;
  for (int i = 0; i < 2; i++) {
    top->eval();
    assert_reset_outputs();
    step();
  }
  resetting_ = false;
  tp_record_valid_ = true;
}

// TRIGGER-PRIMITIVE CHECK
int Bench::period_phase() const {
  if (!strobing_ || last_capture_ < 0 || size_t(last_capture_) >= model.crossings.size()) return -1;
  int64_t n = last_capture_;
  if (model.crossings[size_t(n)].capture_cycle >= cycle) n--;
  if (n < 0) return -1;
  return int(cycle - model.crossings[size_t(n)].capture_cycle - 1);
}

// Compares the cycles monitored since the last check, those below the current cycle, with the
// words that the model predicts from the record. The model runs only when some write set
// TP_CTRL.ENABLE, and not again on a record that the test already ran it on.
void Bench::check_trigger_primitives() {
  const uint64_t from = tp_checked_until_, end = cycle;
  if (end <= from) return;
  tp_checked_until_ = end;
  if (tp_failed_) {
    tp_seen_.clear();
    tp_seen_next_ = 0;
    return;
  }

  static const std::vector<Model::TpDue> none;
  const std::vector<Model::TpDue>* due = &none;
  if (tp_record_valid_ && strobing_ && last_capture_ >= 0 && model.tp_possible()) {
    const size_t keep = std::min(model.crossings.size(), size_t(last_capture_ + 1));
    if (model.run_record != std::make_pair(keep, model.writes.size()) || model.crossings.size() != keep) {
      std::vector<CrossingInput> ahead(model.crossings.begin() + long(keep), model.crossings.end());
      model.crossings.resize(keep);
      model.run();
      model.crossings.insert(model.crossings.end(), ahead.begin(), ahead.end());
    }
    if (model.tp_crc_disagreements)
      error("model: serial and bytewise CRC-8 differ in " + std::to_string(model.tp_crc_disagreements) + " frames");
    due = &model.tp_schedule;
  }

  auto first_due = std::lower_bound(due->begin(), due->end(), from,
                                    [](const Model::TpDue& word, uint64_t at) { return word.cycle < at; });
  size_t d = size_t(first_due - due->begin());
  while (tp_seen_next_ < tp_seen_.size() && tp_seen_[tp_seen_next_].cycle < from) tp_seen_next_++;
  auto word_text = [](bool valid, bool first, uint32_t data) {
    char text[48];
    std::snprintf(text, sizeof text, "valid %d first %d data 0x%08X", int(valid), int(first), data);
    return std::string(text);
  };

  for (;;) {
    const bool have_due = d < due->size() && (*due)[d].cycle < end;
    const bool have_seen = tp_seen_next_ < tp_seen_.size() && tp_seen_[tp_seen_next_].cycle < end;
    if (!have_due && !have_seen) break;
    const uint64_t at = !have_due ? tp_seen_[tp_seen_next_].cycle
                        : !have_seen ? (*due)[d].cycle
                                     : std::min((*due)[d].cycle, tp_seen_[tp_seen_next_].cycle);
    const Model::TpDue* want = have_due && (*due)[d].cycle == at ? &(*due)[d] : nullptr;
    const TpSeen* seen = have_seen && tp_seen_[tp_seen_next_].cycle == at ? &tp_seen_[tp_seen_next_] : nullptr;
    const bool want_valid = want != nullptr, want_first = want && want->word == 0;
    const uint32_t want_data = want ? want->data : 0;
    const bool seen_valid = seen && seen->valid, seen_first = seen && seen->first;
    const uint32_t seen_data = seen ? seen->data : 0;
    if (want_valid != seen_valid || want_first != seen_first || want_data != seen_data) {
      const std::string where = want ? "crossing " + std::to_string(want->crossing) + " word " + std::to_string(want->word)
                                     : std::string("no frame due");
      error("trigger primitives: cycle " + std::to_string(at) + " " + where + ": expected " +
            word_text(want_valid, want_first, want_data) + ", seen " + word_text(seen_valid, seen_first, seen_data));

      // The period's words in full, for the report
      if (want) {
        const uint64_t start = at - uint64_t(want->word);
        std::printf("trigger primitives: period from cycle %llu, expected", (unsigned long long)start);
        for (const Model::TpDue& word : *due)
          if (word.crossing == want->crossing) std::printf(" %08X", word.data);
        std::printf(", seen");
        for (const TpSeen& word : tp_seen_)
          if (word.cycle >= start && word.cycle < start + 11) std::printf(" %08X", word.data);
        std::printf("\n");
      }
      tp_failed_ = true;
      return;
    }
    if (want && (d + 1 == due->size() || (*due)[d + 1].crossing != want->crossing)) tp_frames_checked_++;
    if (want) d++;
    if (seen) tp_seen_next_++;
  }
  tp_seen_.erase(tp_seen_.begin(), tp_seen_.begin() + long(tp_seen_next_));
  tp_seen_next_ = 0;
}

void Bench::finish() { check_trigger_primitives(); }

// CROSSING HELPERS
void Bench::run_crossings(int64_t count) { steps(uint64_t(count) * 11); }

void Bench::wait_phase(int phase) {
  if (!strobing_) return;
  while ((cycle - first_strobe_ + 10) % 11 != uint64_t(phase)) step();
}

int64_t Bench::realign(int phase) {
  if (!strobing_ || phase < 0 || phase > 9) throw Failure("realignment needs strobes and a phase of 0 to 9");
  const int64_t n = last_capture_ + 3;
  const uint64_t cut = capture_cycle(n) + 1 + uint64_t(phase);
  stray_strobes.insert(cut - 22);
  stray_strobes.insert(cut - 11);
  silent_crossings.insert(n - 1);
  silent_crossings.insert(n);
  rebase_pending_ = true;
  rebase_cycle_ = cut;
  rebase_first_ = cut - 11 * uint64_t(n + 1);
  adjacent_.realign(n + 1, cut);
  if (phase == 0) cut_start_cycle_ = cut;
  return n + 1;
}

// APB MASTER
// B comes at most 2 * ORBIT_LEN crossings after F, and within an orbit of F when no BCR or
// RESYNC falls between the COMMIT write and B
int Bench::commit_bound() const {
  return bcid_set_since_commit ? 11 * (2 * orbit_length + 10) + 8 : 11 * (orbit_length + 9) + 8;
}

int Bench::wait_bound(uint32_t address, bool write) const {
  address &= 0xFFFC;
  const RegInfo info = reg_info(params, address);
  const bool staged = info.staged || address == reg::COMMIT;
  if (write && staged && commit_written && strobing_ &&
      cycle - commit_cycle < uint64_t(11 * (2 * orbit_length + 10) + 8 + 22))
    return commit_bound();
  if (address < 0x200 || (address >= reg::OF_COEF && address < reg::OF_SET + 0x20)) return 2;
  return 6;
}

static std::string access_name(bool write, uint32_t address) {
  char text[32];
  std::snprintf(text, sizeof text, "APB %s of 0x%04X", write ? "write" : "read", address);
  return text;
}

// A read leaves apb_pwdata to the master, which may change it in any cycle
static uint32_t moving_data(const Bench& bench, uint32_t previous) {
  uint64_t x = bench.seed * 0x9E3779B97F4A7C15ull + bench.cycle;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  const uint32_t next = uint32_t(x ^ (x >> 31));
  return next != previous ? next : ~next;
}

static ApbResult transfer(Bench& bench, bool write, uint32_t address, uint32_t data, uint32_t strobe,
                          bool& sel, bool& enable, bool& write_flag, uint32_t& address_out,
                          uint32_t& data_out, uint32_t& strobe_out, const bool& ready,
                          const bool& slverr, const uint32_t& rdata) {
  ApbResult result;
  int bound = bench.wait_bound(address, write);
  const bool moving = !write && bench.read_data_moves;
  sel = true;
  enable = false;
  write_flag = write;
  address_out = address;
  data_out = write ? data : moving ? moving_data(bench, data_out) : 0;
  strobe_out = write ? strobe : 0;
  bench.step();
  enable = true;
  for (;;) {
    if (moving) data_out = moving_data(bench, data_out);
    bench.step();
    if (ready) break;

    // A BCR or RESYNC during the wait widens the bound of a staged write
    if (bound > 6) bound = std::max(bound, bench.commit_bound());
    if (++result.waits > bound) {
      sel = enable = false;
      throw Failure(access_name(write, address) + " exceeded " + std::to_string(bound) + " wait states");
    }
  }
  result.data = rdata;
  result.error = slverr;
  sel = enable = false;
  return result;
}

void Bench::record_write(uint32_t address, uint32_t data, uint32_t strobe) {
  model.writes.push_back({cycle - 1, address, data, strobe});
  if ((address & 0xFFFC) == reg::COMMIT && (data & 1) && (strobe & 1)) {
    commit_written = true;
    commit_cycle = cycle - 1;
    bcid_set_since_commit = false;
  }
}

ApbResult Bench::write(uint32_t address, uint32_t data, uint32_t strobe) {
  ApbResult result = transfer(*this, true, address, data, strobe, apb_sel_, apb_enable_, apb_write_,
                              apb_address_, apb_data_, apb_strobe_, pready_, pslverr_, prdata_);
  record_write(address, data, strobe);
  return result;
}

ApbResult Bench::read(uint32_t address) {
  return transfer(*this, false, address, 0, 0, apb_sel_, apb_enable_, apb_write_, apb_address_,
                  apb_data_, apb_strobe_, pready_, pslverr_, prdata_);
}

ApbResult Bench::held_through_reset(bool write, uint32_t address, uint32_t data, uint32_t strobe, int before,
                                     int cycles) {
  apb_sel_ = true;
  apb_enable_ = false;
  apb_write_ = write;
  apb_address_ = address;
  apb_data_ = write ? data : 0;
  apb_strobe_ = write ? strobe : 0;
  step();
  apb_enable_ = true;
  for (int i = 0; i < before; i++) {
    step();
    if (pready_) {
      apb_sel_ = apb_enable_ = false;
      throw Failure(access_name(write, address) + " ended before the reset");
    }
  }
  apb_held_ = true;
  reset(cycles);
  apb_held_ = false;

  // Setup phase, where PREADY would end the access with no access phase
  ApbResult result;
  step();
  if (pready_) error(access_name(write, address) + " held through reset: PREADY in the first cycle after reset");

  const int bound = wait_bound(address, write);
  while (!pready_) {
    step();
    if (!pready_ && ++result.waits > bound) {
      apb_sel_ = apb_enable_ = false;
      throw Failure(access_name(write, address) + " held through reset exceeded " + std::to_string(bound) +
                    " wait states after the first cycle after reset");
    }
  }
  result.data = prdata_;
  result.error = pslverr_;
  apb_sel_ = apb_enable_ = false;
  if (write) record_write(address, data, strobe);
  return result;
}

void Bench::commit() {
  write(reg::COMMIT, 1);
  const uint64_t limit = cycle + uint64_t(11 * (2 * orbit_length + 10) + 8 + 200);
  while (read(reg::COMMIT).data & 1) {
    if (cycle > limit) throw Failure("commit still pending past its bound");
    steps(10);
  }
}

}  // namespace dky

// OPTIMAL FILTER
namespace dky {

static void of_direct_write(Bench& bench, uint32_t address, uint32_t data) {
  const ApbResult result = bench.write(address, data);
  if (result.error) {
    char text[96];
    std::snprintf(text, sizeof text, "direct OF write of 0x%08X to 0x%04X refused", data, address);
    bench.error(text);
  }
}

void Bench::of_write_coefficients(int set, const int16_t a[8], const int16_t b[8]) {
  for (int i = 0; i < 8; i++) {
    of_direct_write(*this, reg::of_coef_a(set, i), uint16_t(a[i]));
    of_direct_write(*this, reg::of_coef_b(set, i), uint16_t(b[i]));
    of_table.a[set][i] = a[i];
    of_table.b[set][i] = b[i];
  }
}

void Bench::of_write_set_indices(const std::vector<uint8_t>& set_of_channel) {
  of_table.set.assign(size_t(params.channels), 0);
  for (int c = 0; c < params.channels && size_t(c) < set_of_channel.size(); c++)
    of_table.set[size_t(c)] = set_of_channel[size_t(c)] & 3;
  for (int word = 0; word < (params.channels + 15) / 16; word++) {
    uint32_t value = 0;
    for (int j = 0; j < 16 && 16 * word + j < params.channels; j++)
      value |= uint32_t(of_table.set[size_t(16 * word + j)]) << (2 * j);
    of_direct_write(*this, reg::of_set(word), value);
  }
}

void Bench::of_write_time_min(uint32_t value) {
  of_direct_write(*this, reg::OF_TIME_MIN, value);
  of_table.time_min = int(value & 0x1FFFF);
}

void Bench::of_write_table(const OfTable& table) {
  for (int s = 0; s < 4; s++) of_write_coefficients(s, table.a[s], table.b[s]);
  of_write_set_indices(table.set);
  of_write_time_min(uint32_t(table.time_min));
}

void Bench::of_control(bool enable, bool records_only) {
  write(reg::OF_CTRL, uint32_t(enable) | uint32_t(records_only) << 1);
  commit();
}

bool Bench::of_busy() { return read(reg::STATUS).data >> 9 & 1; }

void Bench::of_wait_idle(uint64_t limit) {
  const uint64_t end = cycle + limit;
  while (of_busy()) {
    if (cycle > end) throw Failure("STATUS[9] still 1 past the wait limit");
    steps(10);
  }
}

// RANDOM OF TABLES
static int16_t random_coefficient(Random& random, bool positive) {
  if (positive) return int16_t(random.range(0, 0x2000));
  const double pick = random.uniform();
  if (pick < 0.1) return int16_t(-0x8000);
  if (pick < 0.2) return 0x7FFF;
  if (pick < 0.5) return int16_t(random.range(-0x8000, 0x7FFF));
  return int16_t(random.range(-0x1800, 0x1800));
}

// Baseline-free over the W taps in use: the last of them is minus the sum of the others, drawn
// again until that fits in 16 bits. At W = 1 that leaves the tap 0. A set of positive taps
// gives energies of the baseline, so most of its records have a time.
static void draw_taps(Random& random, int16_t* taps, int window, bool baseline_free, bool positive) {
  for (;;) {
    int64_t sum = 0;
    for (int i = 0; i < 8; i++) {
      taps[i] = random_coefficient(random, positive);
      if (i < window - 1) sum += taps[i];
    }
    if (!baseline_free) return;
    if (-sum >= -0x8000 && -sum <= 0x7FFF) {
      taps[window - 1] = int16_t(-sum);
      return;
    }
  }
}

OfTable random_of_table(Random& random, const Params& params, int window) {
  OfTable table;
  for (int s = 0; s < 4; s++) {
    const bool baseline_free = random.chance(0.5);
    const bool positive = !baseline_free && random.chance(0.5);
    draw_taps(random, table.a[s], window, baseline_free, positive);
    draw_taps(random, table.b[s], window, baseline_free, false);
  }
  table.set.assign(size_t(params.channels), 0);
  const int common = random.range(0, 3);
  for (auto& set : table.set) set = uint8_t(random.chance(0.5) ? common : random.range(0, 3));
  const double pick = random.uniform();
  table.time_min = pick < 0.2 ? 400 : pick < 0.5 ? 0 : pick < 0.8 ? random.range(1, 400)
                 : pick < 0.9 ? random.range(0, 0x1FFFF) : 0x1FFFF;
  return table;
}

void Bench::of_program(const OfTable& table, bool enable, bool records_only) {
  if (of_busy()) {
    of_control(false, false);
    of_wait_idle();
  }
  of_write_table(table);
  of_control(enable, records_only);
}

}  // namespace dky
