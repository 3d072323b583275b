// Transaction-level reference model of the zero-suppression block.
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "selftest.h"

namespace dky {

// BUILD
struct Params {
  int channels = 128;
  int neighbors = 8;
  int latency_depth = 512;
  int lanes() const { return (channels + 4 + 10) / 11; }
  int slots() const { return 11 * lanes(); }
  int bitmap_words() const { return (channels + 31) / 32; }
  int buffer_crossings() const { return latency_depth + 160; }
  int towers() const { return (channels + 3) / 4; }
  int tp_words() const { return (7 * towers() + 31) / 32; }
  int slot_of_index(int index) const;  // channel index to global slot, -1 when absent
  int index_of_slot(int slot) const;   // global slot to channel index, -1 when unused
};

enum RunMode { MODE_OFF = 0, MODE_PEDESTAL = 1, MODE_RUN = 2 };
enum Decision { L1A_NONE, L1A_ACCEPTED, L1A_MODE, L1A_FULL, L1A_SPACING };

// REGISTER MAP
enum RegAccess { REG_NONE, REG_RO, REG_RW, REG_W1C, REG_WO };

struct RegInfo {
  RegAccess access = REG_NONE;
  bool staged = false;
  uint32_t mask = 0;   // defined bits
  uint32_t reset = 0;  // reset value of the defined bits
  bool direct = false; // direct OF register, refused while the optimal filter is busy
  int channel = -1;    // channel index of a per-channel register
  uint32_t offset = 0; // offset inside the channel block
};

RegInfo reg_info(const Params& params, uint32_t address);
uint32_t strobe_lanes(uint32_t strobe);  // bits of the byte lanes that a write's strobes enable

namespace reg {
constexpr uint32_t ID = 0x0000, BUILD = 0x0004, RUN_MODE = 0x0008, COMMIT = 0x000C;
constexpr uint32_t STATUS = 0x0010, STICKY = 0x0014, COUNTER_CLEAR = 0x0018;
constexpr uint32_t ORBIT_LEN = 0x0040, BCID_PRESET = 0x0044, LATENCY = 0x0048;
constexpr uint32_t WINDOW = 0x004C, TRIGGER = 0x0050, CAL = 0x0054, SAT_LEVEL = 0x0058;
constexpr uint32_t PILEUP = 0x005C, HIT_OPTIONS = 0x0060, PEDESTAL = 0x0064;
constexpr uint32_t NOISE_DEFAULT = 0x0068, SHADOW_BASELINE = 0x006C;
constexpr uint32_t EDGE_LEFT_0 = 0x0070, EDGE_RIGHT_0 = 0x0078;
constexpr uint32_t ST_CTRL = 0x0080, ST_PED_LOW = 0x0084, ST_PED_HIGH = 0x0088, ST_COUNT = 0x008C;
constexpr uint32_t ST_EXPECT_0 = 0x0090, ST_MISMATCH_0 = 0x00A0, ST_SHAPE = 0x0400;
constexpr uint32_t TP_CTRL = 0x00C0, TP_THRESHOLD = 0x00C4;
constexpr uint32_t OF_CTRL = 0x00C8, OF_TIME_MIN = 0x00CC, OF_COEF = 0x0500, OF_SET = 0x0600;
constexpr uint32_t ACCEPTED = 0x0100, REJECTED_MODE = 0x0104, REJECTED_FULL = 0x0108;
constexpr uint32_t REJECTED_SPACING = 0x010C, TRUNCATED_EVENTS = 0x0110;
constexpr uint32_t DR_HIGH_WATER = 0x0134, BCID = 0x0138, ORBIT = 0x013C;
constexpr uint32_t EVENT_COUNT = 0x0140, OUTSTANDING = 0x0144;
constexpr uint32_t CH_BASE = 0x1000, CH_STRIDE = 0x20, LANE_BASE = 0x3000, LANE_STRIDE = 0x10;
constexpr uint32_t CH_CTRL = 0x00, CH_THRESHOLD = 0x04, CH_COEF_A = 0x08, CH_COEF_B = 0x0C;
constexpr uint32_t CH_COEF_G = 0x10, CH_NEIGHBORS_0 = 0x14, CH_NEIGHBORS_1 = 0x18;
constexpr uint32_t CH_PEDESTAL = 0x0, CH_NOISE = 0x4, CH_HIT_COUNT = 0x8, CH_STATUS = 0xC;
inline uint32_t channel(int index, uint32_t offset) { return CH_BASE + CH_STRIDE * index + offset; }
inline uint32_t lane_value(int index, uint32_t offset) { return LANE_BASE + LANE_STRIDE * index + offset; }
constexpr uint32_t of_coef_a(int set, int tap) { return OF_COEF + 0x40 * uint32_t(set) + 4 * uint32_t(tap); }
constexpr uint32_t of_coef_b(int set, int tap) { return OF_COEF + 0x20 + 0x40 * uint32_t(set) + 4 * uint32_t(tap); }
constexpr uint32_t of_set(int word) { return OF_SET + 4 * uint32_t(word); }  // channels 16 word to 16 word + 15
}  // namespace reg

// CONFIGURATION
struct ChannelConfig {
  bool mask = false;
  bool noise_mode = false;
  bool tp_enable = true;
  int thr_counts = 20;
  int thr_mult = 0x50;
  int coef_a = 0, coef_b = 0, coef_g = 0x400;
  uint8_t neighbors[8] = {0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF};
};

struct Config {
  int orbit_len = 3564, bcid_preset = 0, latency = 512;
  int w_minus_1 = 4, offset = 2;
  bool keep_all = false;
  int min_spacing = 1, cal_delay = 0, cal_gate = 4, sat_level = 16383;
  int pileup_step = 1000, pileup_window = 0;
  bool peak_only = false;
  int min_tot = 0, ped_k = 8, ped_decim = 0, noise_default = 1024, shadow_baseline = 400;
  uint8_t edge_left[8] = {0}, edge_right[8] = {0};
  bool st_enable = false;
  int st_start_bcid = 0, st_period = 0, st_shape_sel[4] = {0, 0, 0, 0};
  int st_shape[4][16] = {};
  uint32_t st_expect[4] = {};
  int64_t st_ped_low = 0, st_ped_high = 0xFFFFFF;
  bool tp_enable = false;
  int tp_shift = 0, tp_threshold = 4;
  bool of_enable = false, of_records_only = false;
  std::vector<ChannelConfig> channel;  // by channel index: physics then shadow 0..3

  ChannelConfig& of_index(const Params& params, int index);
  const ChannelConfig& of_slot(const Params& params, int slot) const;
};

Config decode_config(const Params& params, const std::map<uint32_t, uint32_t>& registers);

// RECORDED STIMULUS
// Strobe offset of an adjacent chip against ours (negative when it leads) and board delay from
// it to our pins, in cycles
struct AdjacentChip {
  int offset = 0;
  int delay = 0;
};

// adc_strobe and the fast commands are registered at the block boundary, so the pins carry a
// strobe this many cycles before the block sees it in the capture cycle of its crossing. The
// samples are not registered and are taken from the pins in the capture cycle itself. Every
// cycle of the record and of the model counts inside the block.
constexpr uint64_t STROBE_LEAD = 1;

struct CrossingInput {
  uint64_t capture_cycle = 0;  // the cycle after the one in which the pins carry its strobe
  std::vector<uint16_t> samples;  // physics channels
  bool strobe = true;             // fast commands only count with a strobe
  bool bcr = false, ecr = false, resync = false, cal = false, l1a = false;
  uint8_t edge_left = 0, edge_right = 0;  // adjacent chips' bits for this crossing
  AdjacentChip left_chip, right_chip;     // timing of the adjacent chips at its capture
};

struct ApbWrite {
  uint64_t cycle;  // cycle in which the transfer completed
  uint32_t address, data, strobe;
};

// PREDICTIONS
struct ShippedChannel {
  int channel;
  bool saturated, pileup;
  std::vector<uint16_t> samples;  // empty when decoded from a records-only frame
  uint32_t record = 0;            // OF record word of an event with OF
};

struct Event {
  uint32_t id = 0;
  int64_t trigger = 0, t0 = 0;
  uint32_t bcid = 0, orbit = 0;
  int window = 5, offset = 2;
  bool keep_all = false, dropped_before = false, partial = false, truncated = false;
  bool ecc_uncorrectable = false, selftest = false, ecc_corrected = false;
  bool of_enable = false, records_only = false;  // as active for the trigger crossing
  std::vector<ShippedChannel> shipped;
  std::vector<bool> lane_writing, lane_covered;
};

std::vector<uint32_t> encode_frame(const Params& params, const Event& event);
bool decode_frame(const Params& params, const std::vector<uint32_t>& words, Event& event,
                  std::string& error);
uint32_t crc32(const std::vector<uint32_t>& words, size_t count);

// OPTIMAL FILTER
// Direct OF registers as held in one cycle: coefficients as raw S3.12 values, the set index of
// every physics channel and OF_TIME_MIN
struct OfTable {
  int16_t a[4][8] = {}, b[4][8] = {};
  std::vector<uint8_t> set;  // by physics channel, empty reads as set 0
  int time_min = 400;
  int set_of(int channel) const { return size_t(channel) < set.size() ? set[size_t(channel)] : 0; }
};

struct OfRecord {
  int64_t sum_a = 0, sum_f = 0;  // S_A and S_F
  int energy = 0, tau = 0;       // E and tau, as signed values
  bool time_invalid = true, saturated = false;
  uint32_t word = 0;
};

// Record of one channel from its window samples in time order, a set's W used taps and its flag
OfRecord of_record(const std::vector<uint16_t>& samples, const int16_t* a, const int16_t* b, bool saturated,
                   int time_min);
OfRecord of_record(const OfTable& table, const ShippedChannel& channel);
uint32_t of_table_read(const Params& params, const OfTable& table, uint32_t address);  // direct register value
void of_table_write(const Params& params, OfTable& table, uint32_t address, uint32_t data, uint32_t strobe);

// TRIGGER PRIMITIVES
constexpr uint32_t TP_MARKER = 0xB5;
uint8_t tower_code(uint32_t sum, bool marked, int shift);
std::vector<uint32_t> tower_words(const Params& params, const std::vector<uint8_t>& codes);
uint8_t crc8_serial(uint32_t header, const std::vector<uint32_t>& words);
uint8_t crc8_bytes(const std::vector<uint8_t>& bytes);

// LANE ARITHMETIC
struct FilterState {
  int64_t x1 = 0, y1 = 0;
};
int64_t filter_step(FilterState& state, int x, int a, int b, int g);

struct PedestalState {
  int64_t accumulator = 0, remainder = 0, noise = 0, noise_remainder = 0;
};
void pedestal_update(PedestalState& state, int64_t y_scaled, int k);
void pedestal_update(PedestalState& state, int64_t y_scaled, int k, int noise_k);
void pedestal_load(PedestalState& state, int64_t y_scaled, int noise_default);

// Double-precision filter and pedestal for bounding the fixed-point error
struct FloatLane {
  double x1 = 0, y1 = 0, accumulator = 0;
  double filter(double x, double a, double b, double g);
  double track(double y, int k);
};

// MODEL
class Model {
 public:
  explicit Model(const Params& params);

  // Recorded simulation
  std::vector<CrossingInput> crossings;
  std::vector<ApbWrite> writes;
  std::vector<uint64_t> frame_done;  // cycle of each frame's last word, in order
  std::vector<uint64_t> frame_start; // cycle of each frame's H0 word, in order
  uint64_t reset_release_cycle = 0;  // first cycle out of reset, the earliest with a strobe at the pins

  // Uncorrectable memory errors, which the record does not show: the cycle from which the
  // sticky bit is set at the latest, and the bit (2 for the latency buffer, 3 for the
  // derandomizer). A test that injects one gives the bound from the frame that reports it.
  std::vector<std::pair<uint64_t, int>> memory_errors;
  bool memory_alarm(uint64_t cycle) const;

  void run();
  std::pair<size_t, size_t> run_record{SIZE_MAX, SIZE_MAX};  // crossings and writes of the last run

  // Results per crossing
  std::vector<int> mode;
  std::vector<uint32_t> bcid, orbit;
  std::vector<uint8_t> edge_left_out, edge_right_out, cal_inject;
  std::vector<uint8_t> edge_left_in, edge_right_in;  // adjacent chips' bits taken for the crossing
  std::vector<Event> events;                 // accepted, in order
  std::vector<uint8_t> decision;             // [crossing] outcome of its L1A, a Decision
  std::vector<std::vector<uint8_t>> hit;     // [crossing][slot] final hit H
  std::vector<std::vector<uint8_t>> keep;    // [crossing][slot]
  std::vector<std::vector<uint8_t>> spatial; // [crossing][slot] S
  std::vector<std::vector<uint8_t>> gated;   // [crossing][slot] pedestal update skipped while tracking
  std::vector<std::vector<uint8_t>> updated; // [crossing][slot] pedestal updated or loaded
  std::vector<std::vector<uint16_t>> samples; // [crossing][slot] captured sample
  std::vector<std::vector<uint8_t>> saturated, pileups;
  std::vector<std::vector<uint8_t>> acquiring;  // [crossing][slot]
  std::vector<int> realign_phase;  // [crossing] phase of P(n - 1) at which a strobe realigned, else -1
  std::vector<uint8_t> skipped;    // [crossing] PEDESTAL with BCID off the DECIM of its capture cycle
  std::vector<std::vector<uint8_t>> dropped;  // [crossing][slot] cut by a realignment
  std::vector<uint32_t> event_count;  // [crossing] event counter after its fast commands
  std::vector<uint8_t> back_end;      // [crossing] back end active
  SelfTestModel selftest;

  // TRIGGER PRIMITIVES
  // A crossing is TP-active with RUN and the ENABLE held in its capture cycle. Its frame is
  // formed with the settings active for it, and each word is due at phase i of P(t + 3) unless
  // a realigning strobe ends that period first.
  struct TpFrame {
    int64_t crossing = 0;
    std::vector<uint32_t> words;  // header first
  };
  struct TpDue {
    uint64_t cycle = 0;
    int64_t crossing = 0;
    int word = 0;
    uint32_t data = 0;
  };
  std::vector<uint8_t> tp_active;               // [crossing]
  std::vector<std::vector<uint32_t>> tp_sum;    // [crossing][tower] E, empty when not TP-active
  std::vector<std::vector<uint8_t>> tp_marked;  // [crossing][tower] M
  std::vector<TpFrame> tp_frames;               // every TP-active crossing, in order
  std::vector<TpDue> tp_schedule;               // every word sent, in cycle order
  int tp_crc_disagreements = 0;                 // frames whose two CRC-8 computations differ
  bool tp_lost(int64_t crossing) const;
  bool tp_slot_lost(int64_t crossing, int slot) const;
  bool tp_possible() const;  // some write sets TP_CTRL.ENABLE

  uint32_t accepted = 0, rejected_mode = 0, rejected_full = 0, rejected_spacing = 0;
  uint32_t bcr_misaligned = 0, event_counter = 0;

  // Slot values after every update, and the hit counters at the end of the record
  std::vector<PedestalState> pedestal;
  std::vector<uint32_t> hit_count;
  std::vector<std::vector<int64_t>> counted_peaks;  // [slot] crossings whose peak counts
  uint64_t count_cycle(int slot, int64_t crossing) const;  // the count lands at the end of it
  uint32_t hit_count_at(int slot, uint64_t cycle) const;   // as held in that cycle
  std::vector<bool> acquiring_now;
  std::vector<std::vector<int64_t>> accumulator_history;  // [slot] value after update of each crossing

  // PEDESTAL RUNS AND THE RETURN TO RUN
  // A physics slot of a skipped crossing is not presented: it has no record, no bits and no
  // update. returned marks the sample that primes the filter at a slot's return to RUN, that
  // of the return crossing or, when a realignment drops it, of the slot's next presented
  // crossing, and the noise restart starts with the update of the same crossing.
  // noise_restart holds, after the update of a crossing, the applied updates that still take N
  // with k = 4: 64 right after the update that sets NOISE_DEFAULT, 0 outside a restart, and
  // RESTART_WAITING while the noise set waits for an update that is made.
  static constexpr uint8_t RESTART_WAITING = 65;
  std::vector<std::vector<uint8_t>> returned;       // [crossing][slot]
  std::vector<std::vector<uint8_t>> noise_restart;  // [crossing][slot]
  std::vector<std::vector<int32_t>> noise_history;  // [slot] N after the update of each crossing
  std::vector<uint8_t> restart_now;                 // [slot] noise_restart after the last update
  bool processed(int64_t crossing, int slot) const;  // run mode not OFF and not skipped
  bool bypassed(int64_t crossing, int slot) const;   // physics slot in a processed PEDESTAL crossing

  // Items of the accepted events per lane, and the range of DR_HIGH_WATER in cycle x after a
  // COUNTER_CLEAR that ends in cycle c. The largest lane occupancy of each cycle comes from the
  // caller, because the record does not show when a part completes or an item is prefetched.
  std::vector<int> lane_items() const;
  static std::pair<int, int> high_water_bounds(uint64_t c, uint64_t x, const std::function<int(uint64_t)>& occupancy);

  Config config_at(int64_t crossing) const;
  int64_t outstanding_at(uint64_t cycle) const;

  // OPTIMAL FILTER
  // STATUS[9] in a cycle: the busy copy of ENABLE, which a commit loads at the edge that ends
  // phase 0 of P(B) (before lock, at the edge that ends the unlocked commit), or an event with
  // OF outstanding, from the cycle after its decision cycle through the cycle in which the link
  // takes its last word. A write to a direct OF register that ends in cycle c is refused when
  // the filter is busy in c - 1. of_refused holds, for every recorded write, whether it is
  // refused.
  bool of_busy(uint64_t cycle) const;
  std::vector<uint8_t> of_refused;  // [write]
  OfTable of_table_at(uint64_t cycle) const;  // direct OF registers as held in a cycle
  bool refused(size_t write) const { return write < of_refused.size() && of_refused[write]; }

  std::vector<int64_t> commit_crossings() const;  // crossing B of every commit while locked

  // Commits in write order. An unlocked commit has no crossing B and completes in its own cycle.
  struct Commit {
    uint64_t written = 0;
    int64_t crossing = -1;
  };
  std::vector<Commit> commits;
  uint64_t commit_done(const Commit& commit) const;  // last cycle with the commit pending

  // Global registers whose changes the specification times: BCID, ORBIT, EVENT_COUNT,
  // OUTSTANDING, COMMIT and STATUS. The value held in a cycle, and the value that a read whose
  // access ends in cycle c returns.
  static uint64_t sampled_cycle(uint32_t address, uint64_t last);
  uint32_t register_in(uint32_t address, uint64_t cycle) const;
  uint32_t read_value(uint32_t address, uint64_t c) const { return register_in(address, sampled_cycle(address, c)); }
  const Params& params() const { return params_; }

 private:
  Params params_;
  std::vector<std::pair<int64_t, Config>> active_;  // first crossing and configuration
  std::vector<int> config_of_;                       // index into active_ per crossing
  std::vector<uint8_t> cal_gate_;
  void timing_pass();
  void lane_pass();
  void build_events();
  void trigger_pass();
  uint64_t capture_of(int64_t crossing) const;
  bool commit_waiting_ = false;  // a commit whose crossing B had not come by the last crossing
  uint64_t commit_waiting_cycle_ = 0;
  std::vector<uint64_t> accept_cycle_;
  std::vector<std::pair<uint64_t, bool>> of_unlocked_;  // first cycle and ENABLE of each unlocked commit
  std::vector<std::pair<uint64_t, OfTable>> of_tables_;  // first cycle of each direct-register state
  void of_pass();
};

}  // namespace dky
