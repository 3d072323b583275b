// Test registry, scoreboard and shared steps of the top-level tests.
#pragma once

#include <functional>
#include <map>
#include <string>

#include "harness.h"

namespace dky {

// REGISTRY
using TestBody = std::function<void(Bench&)>;
std::map<std::string, TestBody>& test_registry();

struct RegisterTest {
  RegisterTest(const std::string& name, TestBody body) { test_registry()[name] = std::move(body); }
};

#define DKY_TEST(name)                                          \
  static void test_##name(dky::Bench& bench);                   \
  static dky::RegisterTest register_##name(#name, test_##name); \
  static void test_##name(dky::Bench& bench)

// SCOREBOARD
struct ScoreboardResult {
  int frames_checked = 0, truncated = 0, partial = 0, kept_set_checked = 0;
  double kept_fraction = 0, model_kept_fraction = 0;
};

ScoreboardResult check_against_model(Bench& bench);
void check_counters(Bench& bench);
void check_lane_values(Bench& bench);
void check_readback(Bench& bench);

// COMMON SETUP
struct RunSetup {
  bool tower_map = true;
  bool edges = true;
  bool short_filter = true;
  bool peak_only = true;
  int latency = -1;  // register value, -1 keeps the reset value
  int window = -1;   // WINDOW register value
  int pileup = -1;   // PILEUP register value
  int orbit_length = 3564;
  int min_spacing = 1;
  int pedestal_crossings = 150;
};

void configure(Bench& bench, const RunSetup& setup);
void set_mode(Bench& bench, int mode);
void drain_and_stop(Bench& bench, int latency);
void expect(Bench& bench, bool condition, const std::string& message);

}  // namespace dky
