// Shared steps of the review, fault and target tests.
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tests.h"

namespace dky {
namespace review {

// COUNTERS NOT NAMED BY THE MODEL
constexpr uint32_t LB_CORRECTED = 0x0114, LB_UNCORRECTABLE = 0x0118, DR_CORRECTED = 0x011C;
constexpr uint32_t DR_UNCORRECTABLE = 0x0120, TMR_CORRECTED = 0x0124, STROBE_PHASE_ERRORS = 0x0128;
constexpr uint32_t PHASE_REALIGNS = 0x012C;

// FLOW
void start(Bench& bench, const RunSetup& setup, bool to_run = true);  // reset, then lock
void lock(Bench& bench, const RunSetup& setup, bool to_run = true);   // configure and acquire pedestals
void drain(Bench& bench);
void finish(Bench& bench, int latency);
void stop_and_check(Bench& bench);  // OFF for 12 crossings, then frames and lane values
int64_t next_crossing(Bench& bench);
void l1a_at(Bench& bench, int64_t crossing);
uint32_t read(Bench& bench, uint32_t address);
void expect_register(Bench& bench, uint32_t address, uint32_t value, const std::string& what);
void commit_value(Bench& bench, uint32_t address, uint32_t value);
std::vector<int> lane_slots(const Params& params, int lane);  // channel indices, shadow included
double pedestal_counts(Bench& bench, int channel);
void set_edges(Bench& bench, int64_t crossing, uint8_t left, uint8_t right);
void run_to(Bench& bench, int64_t crossing);  // until that crossing is captured

// Samples of channel c standing at 300 + 5 * c counts with almost no noise, and six counts
// above that, below threshold, on every channel from crossing from to crossing to
void still_samples(Bench& bench);
void raise_samples(Bench& bench, int64_t from, int64_t to);
Model model_now(Bench& bench);                 // the model run on the record so far
void expect_undrawn(const Bench& bench, int64_t crossing, const std::string& what);  // samples still to come

// COMMITS
// The callers send no BCR or RESYNC, so BCID is the crossing modulo bench.orbit_length.
// Crossing B of a COMMIT write that ended in cycle written, once locked
int64_t commit_crossing(const Bench& bench, uint64_t written);

// Writes COMMIT so that B comes lead or more crossings after the first crossing that the
// commit could take, the first whose period starts two or more cycles after the write ends,
// and returns B. A nearer B fails the test.
int64_t commit_ahead(Bench& bench, int lead);

// Fails the test when the last commit is still pending past the longest wait of a staged write
void wait_commit(Bench& bench);

// Completes an access in the given cycle and fails the test when it lands elsewhere. Without
// known wait states, two probes of the same access placed 112 and 55 cycles ahead give them,
// and a write probe writes probe_data.
constexpr uint64_t PLACE_AHEAD = 112;
ApbResult access_in_cycle(Bench& bench, uint64_t last, uint32_t address, bool write, uint32_t data = 0,
                          uint32_t probe_data = 0, int known_waits = -1);

// FRAMES
// Seed probability per channel and crossing for a kept fraction, from the keep footprint of a
// seed: itself and its neighbours over three crossings
double seed_probability(const Params& params, double kept);
double kept_fraction(const Bench& bench, size_t first);  // frames from first on, whole ones only
// Compares frames with the model, leaving the status bits of injected faults to the caller
int compare_data(Bench& bench, const std::vector<size_t>& skipped);
std::string hex(uint32_t value);

// PUBLIC SIGNAL ACCESS
// Needs a build with public signal access, and a test that uses it fails without one
struct Signal {
  void* handle = nullptr;
  std::string name;
  int width = 0;
};

struct Instance {
  void* handle = nullptr;
  std::string name;
};

bool public_access();
std::vector<Instance> instances(const std::string& module);
Signal signal(const Instance& instance, const std::string& name);
std::vector<uint32_t> get(const Signal& signal, int index = -1);  // index selects a memory word
void put(const Signal& signal, const std::vector<uint32_t>& value, int index = -1);
void flip(const Signal& signal, int bit, int index = -1);

}  // namespace review
}  // namespace dky
