// Clocked testbench around dky_top with its stimulus sources and monitors.
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "adjacent.h"
#include "model.h"

class Vdky_top;
class VerilatedContext;

namespace dky {

struct Failure : std::runtime_error {
  explicit Failure(const std::string& what) : std::runtime_error(what) {}
};

Params build_params();

// RANDOM SOURCE
class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_); }
  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(engine_); }
  double gaussian(double sigma) { return std::normal_distribution<double>(0.0, sigma)(engine_); }
  bool chance(double p) { return uniform() < p; }
  std::mt19937_64& engine() { return engine_; }

 private:
  std::mt19937_64 engine_;
};

// TOWER MAP
// Word 0 or 1 of CH_NEIGHBORS from a channel's eight entries, entry 4 * word in its low byte
uint32_t neighbor_entries_word(const std::vector<uint8_t>& entries, int word);

class TowerMap {
 public:
  explicit TowerMap(const Params& params);
  int rows, columns;
  std::vector<std::vector<uint8_t>> entries;  // per physics channel, padded with 0xFF
  std::vector<std::vector<int>> physics_neighbors;
  uint32_t neighbor_word(int channel, int word) const;
  uint32_t edge_word(bool left, int word) const;
};

// ADC BANK
struct Pulse {
  int64_t start;
  double amplitude;
};

class AdcBank {
 public:
  AdcBank(const Params& params, const TowerMap& map, Random& random);
  double noise_rms = 1.2;
  double drift_amplitude = 1.5;  // counts
  double drift_period = 20000;   // crossings
  double drift_slope = 0;        // counts per crossing
  double tail = 0.875;           // ratio of successive tail samples
  double seed_probability = 0;   // per channel per crossing
  double seed_low = 40, seed_high = 200, share = 0.1;
  double pileup_probability = 0;  // large pulses, a fifth of them saturating
  std::vector<double> baseline;
  std::vector<std::vector<Pulse>> pulses;
  std::vector<std::vector<int64_t>> seeds;  // crossings of injected seeds per channel
  std::map<std::pair<int, int64_t>, uint16_t> forced;  // sample by channel and crossing

  void add_pulse(int channel, int64_t crossing, double amplitude);
  std::vector<uint16_t> sample(int64_t crossing);
  double shape(int64_t index) const;
  double true_baseline(int channel, int64_t crossing) const;

 private:
  const Params& params_;
  const TowerMap& map_;
  Random& random_;
};

// LINK SINK
enum ReadyPattern { READY_ALWAYS, READY_EIGHT_OF_ELEVEN, READY_RANDOM, READY_STALLED };

struct Frame {
  std::vector<uint32_t> words;
  uint64_t done_cycle = 0;
  bool valid = false;
  std::string error;
  Event decoded;
};

// TRIGGER-PRIMITIVE PORT
struct TpWord {
  uint64_t cycle;
  int phase;  // phase of the period, -1 while unlocked
  uint32_t data;
  bool first;
};

// BENCH
struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  int waits = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const Params& params, uint64_t seed);
  ~Bench();

  Params params;
  uint64_t seed;  // of the run, for generators kept apart from random
  Random random;
  TowerMap map;
  AdcBank adc;
  Model model;
  Vdky_top* top;

  uint64_t cycle = 0;
  uint64_t budget = 200000;  // watchdog, in cycles
  int errors = 0;
  bool stop_on_error = false;  // +stop_on_error, for runs that only need a verdict
  void error(const std::string& message);

  // Fault injection and other per-cycle hooks, run before the inputs are evaluated
  std::vector<std::function<void(Bench&)>> cycle_hooks;

  // Clock and reset
  void step();
  void steps(uint64_t count);
  void reset(int cycles = 5, bool access_in_reset = false);
  void assert_reset_outputs();

  // Crossings
  // Cycles, phases and strobes count inside the block, as in the specification. The pins carry
  // each strobe and its fast commands STROBE_LEAD cycles before the block sees them, so the
  // first strobe of start_strobes() is at the pins in the current cycle and crossing 0 is
  // captured in the next. The samples of a crossing are at the pins from the cycle after the
  // capture before it up to its own capture cycle.
  void start_strobes();
  bool locked() const { return strobing_; }
  int64_t captured() const { return last_capture_; }
  uint64_t capture_cycle(int64_t crossing) const { return first_strobe_ + 11 * uint64_t(crossing); }
  void run_crossings(int64_t count);
  void wait_phase(int phase);
  std::set<uint64_t> stray_strobes;  // cycles in which the block sees a stray strobe

  // Moves the strobe for good to phase p of P(n), n three crossings ahead: two ignored strobes
  // at that phase, captures n - 1 and n without a strobe, then the realigning strobe. Returns
  // its crossing n + 1. capture_cycle() then holds from n + 1 on only.
  int64_t realign(int phase);
  std::set<int64_t> silent_crossings;  // captured at phase 10 without a strobe

  // Fast commands
  double l1a_rate = 0;  // per crossing
  int l1a_min_spacing = 1;
  bool bcr_at_orbit_wrap = false;
  int orbit_length = 3564;
  std::map<int64_t, CrossingInput> scripted;  // fast commands by crossing
  std::vector<int64_t> l1a_crossings;

  // Adjacent chips, each keeping its strobe offset and board delay across our realignments
  int left_offset = 0, right_offset = 0;  // strobe offset in cycles
  int left_delay = 0, right_delay = 0;    // board delay in cycles
  double edge_probability = 0;
  std::map<int64_t, std::pair<uint8_t, uint8_t>> scripted_edges;  // left and right bits by crossing

  // Crossings for which both adjacent chips send zeros, such as those that a chip in a
  // decimated pedestal run skips or whose next crossing it skips. Given from the test's own
  // schedule of run modes and BCIDs, and asked once per crossing when its samples are drawn.
  std::function<bool(int64_t)> adjacent_quiet;

  // APB master
  ApbResult write(uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  ApbResult read(uint32_t address);
  bool read_data_moves = false;  // reads put a new word on apb_pwdata in every cycle
  int wait_bound(uint32_t address, bool write) const;
  int commit_bound() const;  // wait states of a staged write behind the last COMMIT write
  uint64_t commit_cycle = 0;
  bool commit_written = false;
  bool bcid_set_since_commit = false;  // a BCR or RESYNC sent since the COMMIT write
  void commit();  // write COMMIT and wait until it reads back zero

  // The master holds the access phase through a reset and on until apb_pready. rst_n goes low
  // after the setup phase and `before` cycles of access phase, for `cycles` cycles. The first
  // cycle after reset is the access's setup phase, so the wait states count from the next one.
  ApbResult held_through_reset(bool write, uint32_t address, uint32_t data, uint32_t strobe, int before, int cycles);

  // Optimal filter. The direct OF registers (coefficients, set indices, OF_TIME_MIN) take a
  // write only while STATUS[9] reads 0, and each helper below that writes them reports a
  // refused write (PSLVERR) as a test error. of_program() is the whole sequence: when the
  // filter is busy it commits ENABLE = 0 and waits for STATUS[9] to read 0, then writes the
  // table, writes OF_CTRL and commits. The model predicts every record from the recorded writes,
  // so a test needs no other call to check the OF sections.
  void of_write_coefficients(int set, const int16_t a[8], const int16_t b[8]);
  void of_write_set_indices(const std::vector<uint8_t>& set_of_channel);  // every word the build has
  void of_write_time_min(uint32_t value);
  void of_write_table(const OfTable& table);  // the three above, every set
  void of_control(bool enable, bool records_only);  // OF_CTRL and a commit
  bool of_busy();                                   // STATUS[9] read over APB
  void of_wait_idle(uint64_t limit = 100000);       // fails when STATUS[9] stays 1 past the limit
  void of_program(const OfTable& table, bool enable, bool records_only);
  OfTable of_table;  // last table written through these helpers
  uint64_t of_random_seed() const { return seed * 0x9E3779B97F4A7C15ull + 0x4F46; }  // for OF draws apart from random

  // Link sink
  ReadyPattern ready_pattern = READY_ALWAYS;
  double ready_probability = 0.6;
  std::vector<Frame> frames;
  int protocol_errors = 0;

  // Observed edge outputs and calibration pulses, by crossing
  std::map<int64_t, uint8_t> edge_left_seen, edge_right_seen, cal_seen;
  int period_changes = 0;

  std::vector<CrossingInput>& recorded() { return model.crossings; }

  // Trigger primitives. Every cycle of tp_valid, tp_first and tp_data is compared with the
  // model at each reset and at the end of the test, and the first difference fails the test.
  const std::vector<TpWord>& tp_words() const { return tp_words_; }
  uint64_t tp_frames_checked() const { return tp_frames_checked_; }
  void check_trigger_primitives();
  void finish();  // end of the test body
  int period_phase() const;

 private:
  VerilatedContext* context_;
  bool strobing_ = false;
  uint64_t first_strobe_ = 0;  // capture cycle of crossing 0
  int64_t last_capture_ = -1;
  int64_t last_l1a_ = -1000000;
  int64_t bcid_ = 0;
  bool rebase_pending_ = false;
  uint64_t rebase_cycle_ = 0, rebase_first_ = 0;
  uint64_t cut_start_cycle_ = 0;  // a realigning strobe at phase 0 is the whole cut period
  uint64_t stray_driven_ = 0;     // latest stray strobe put on the pins, in the cycle the block sees it
  CrossingInput ahead_;           // input of the latest crossing drawn
  int64_t ahead_crossing_ = -1;
  AdjacentChips adjacent_;

  bool apb_sel_ = false, apb_enable_ = false, apb_write_ = false;
  bool apb_held_ = false;  // reset() leaves the APB inputs as they are
  uint32_t apb_address_ = 0, apb_data_ = 0, apb_strobe_ = 0;
  bool pready_ = false, pslverr_ = false;
  uint32_t prdata_ = 0;

  bool link_waiting_ = false, link_last_held_ = false;
  uint32_t link_data_held_ = 0;
  std::vector<uint32_t> link_words_;
  uint64_t link_first_cycle_ = 0;  // cycle in which the link took the H0 word
  uint8_t period_left_ = 0, period_right_ = 0, period_cal_ = 0;

  struct TpSeen {
    uint64_t cycle;
    bool valid, first;
    uint32_t data;
  };
  std::vector<TpSeen> tp_seen_;  // cycles with any of the three outputs nonzero
  size_t tp_seen_next_ = 0;
  std::vector<TpWord> tp_words_;
  uint64_t tp_checked_until_ = 0;  // cycles below it are compared
  uint64_t tp_frames_checked_ = 0;
  bool tp_failed_ = false;
  bool tp_record_valid_ = true;  // cleared by a reset that reset() did not drive
  bool resetting_ = false;

  void generate(int64_t crossing);
  void drive_samples(int64_t crossing);
  void drive_strobe();
  void decide_commands(CrossingInput& input, int64_t crossing);
  bool ready_now();
  void monitor();
  void record_write(uint32_t address, uint32_t data, uint32_t strobe);
};

// Four sets, each baseline-free over the first W taps, of positive taps or arbitrary (0x8000 and
// 0x7FFF among them), random set indices and an OF_TIME_MIN from 0 to 0x1FFFF
OfTable random_of_table(Random& random, const Params& params, int window);

using Harness = Bench;

}  // namespace dky
