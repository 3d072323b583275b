// Directed self-test replays with expected results worked out by hand.
#include <cstdio>
#include <string>

#include "Vdky_top.h"
#include "tests.h"

namespace {

using dky::Bench;
namespace reg = dky::reg;

constexpr int ORBIT = 100;
constexpr int START_BCID = 20;
constexpr uint32_t BASELINE = 400;
constexpr uint32_t PEDESTAL = BASELINE << 10;  // settles exactly on a noiseless baseline

// SHAPES
// Shadow j plays shape j. The filter passes x with the reset coefficients, so
// D = SHAPE << 10 and a sample above the 20-count threshold is a hit. Every
// sample off the baseline is a hit, so every update that is not skipped sees
// e = 0, acquisition included, and the accumulator keeps its loaded value.
struct Shape {
  int samples[16];
  uint32_t hit;
  uint32_t keep;
};

const Shape SHAPES[4] = {
    {{0, 0, 0, 0, 100, 60, 30, 0, 0, 0, 0, 0, 0, 0, 0, 0}, 0x0070, 0x00F8},
    {{0}, 0x0000, 0x0000},
    {{0, 200, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 300}, 0x8002, 0xC007},
    {{50, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}, 0x0001, 0x0003},
};

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

void expect_read(Bench& bench, uint32_t address, uint32_t value, const std::string& what) {
  const uint32_t seen = bench.read(address).data;
  dky::expect(bench, seen == value, what + ": " + hex(seen) + ", expected " + hex(value));
}

void run_to(Bench& bench, int64_t crossing) {
  if (bench.captured() < crossing) bench.run_crossings(crossing - bench.captured());
}

}  // namespace

DKY_TEST(selftest_smoke) {
  bench.budget = 400000;
  bench.reset();

  // SETTINGS, committed while unlocked
  bench.orbit_length = ORBIT;
  bench.write(reg::ORBIT_LEN, ORBIT);
  for (int s = 0; s < 4; s++) {
    for (int i = 0; i < 16; i++) bench.write(reg::ST_SHAPE + 4 * (16 * s + i), uint32_t(SHAPES[s].samples[i]));
    bench.write(reg::ST_EXPECT_0 + 4 * s, SHAPES[s].keep << 16 | SHAPES[s].hit);
  }
  bench.write(reg::ST_PED_LOW, PEDESTAL);
  bench.write(reg::ST_PED_HIGH, PEDESTAL);
  bench.write(reg::ST_CTRL, 0xE4000001u | START_BCID << 4);  // period 0, SHAPE_j = j
  bench.commit();

  bench.start_strobes();
  dky::set_mode(bench, dky::MODE_PEDESTAL);

  // Replays start at crossings 20, 120, 220 and 320, each judged at the capture
  // of t0 + 24. The first is suppressed, because the shadows still acquire.
  run_to(bench, 350);
  expect_read(bench, 0x008C, 4u << 16 | 12u, "ST_COUNT after four replays");
  for (int j = 0; j < 4; j++) expect_read(bench, reg::ST_MISMATCH_0 + 4 * j, 0, "ST_MISMATCH without a fault");
  expect_read(bench, reg::STICKY, 0, "STICKY without a fault");
  dky::expect(bench, !bench.top->alarm, "alarm without a fault");

  // A planted difference on shadow 1 takes effect at crossing 400 and counts in
  // the replays of 420 and 520 alone.
  dky::expect(bench, bench.captured() < 390, "commit requested ahead of crossing 400");
  bench.write(reg::ST_EXPECT_0 + 4, 0x00000001);
  bench.commit();
  run_to(bench, 550);
  expect_read(bench, 0x008C, 4u << 16 | 20u, "ST_COUNT after six replays");
  for (int j = 0; j < 4; j++)
    expect_read(bench, reg::ST_MISMATCH_0 + 4 * j, j == 1 ? 2 : 0, "ST_MISMATCH with a planted difference");
  expect_read(bench, reg::STICKY, 0x10, "STICKY with a planted difference");
  dky::expect(bench, bench.top->alarm, "alarm with a planted difference");
}
